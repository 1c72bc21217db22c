# ============================================================================
# unit.mk : register file, load and store queue testbench
# ============================================================================
# The bound checker is compiled in, so its assertions run in every test.
UNIT_TOP   := rdq_rf
UNIT_SRCS  := rtl/rdq_rf.v rtl/rdq_rf_mem.v rtl/rdq_rf_lq.v rtl/rdq_rf_sq.v \
              rtl/checkers/rdq_rf_chk.sv
UNIT_TESTS := test_rf_random test_rf_directed test_rf_parity test_rf_fault

# Fault injection
# The injection tests leave out the assertions that an injected fault fires.
$(BUILD)/units/rf/test_rf_fault/results.xml: rf_SRCS += $(call sim_define,RDQ_FAULT_RUN)
