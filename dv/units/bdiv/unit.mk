# ============================================================================
# unit.mk : divide engine chain testbench
# ============================================================================
UNIT_TOP   := rdq_bdiv_chain
UNIT_SRCS  := $(CURDIR)/dv/units/bdiv/rdq_bdiv_chain.v rtl/checkers/rdq_bdiv_chk.sv \
              rtl/rdq_unp.v rtl/rdq_dpd_dec.v \
              rtl/rdq_div.v rtl/rdq_div_ec.v rtl/rdq_bdiv.v rtl/rdq_bdiv_step.v rtl/rdq_bdiv_sel.v rtl/rdq_bdiv_res.v \
              $(sort $(wildcard rtl/rdq_ddiv*.v)) rtl/rdq_res.v rtl/rdq_res_mul.v \
              rtl/rdq_add.v rtl/rdq_add_e4.v rtl/rdq_add_e5.v rtl/rdq_add_lza.v rtl/rdq_pfx.v rtl/rdq_add_res.v \
              rtl/rdq_rnd.v rtl/rdq_rnd_e6.v rtl/rdq_rnd_e7.v rtl/rdq_rnd_dec.v rtl/rdq_rnd_inc.v \
              rtl/rdq_lzc.v rtl/rdq_pak.v rtl/rdq_dpd_enc.v
UNIT_TESTS := test_bdiv test_div_ec test_div_fault

# The fault injection run leaves out the datapath assertions
$(BUILD)/units/bdiv/test_div_fault/results.xml: bdiv_SRCS = $(call sim_define,RDQ_FAULT_RUN) $(BDIV_SRCS)
BDIV_SRCS := $(UNIT_SRCS)
