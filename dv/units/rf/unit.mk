# ============================================================================
# unit.mk : load and store queue testbench
# ============================================================================
# The bound checker is compiled in, so its assertions run in every test.
UNIT_TOP   := rdq_rf
UNIT_SRCS  := rtl/rdq_rf.v rtl/rdq_rf_mem.v rtl/rdq_rf_lq.v rtl/rdq_rf_sq.v \
              rtl/checkers/rdq_rf_chk.sv
UNIT_TESTS := test_rf_random test_rf_directed
