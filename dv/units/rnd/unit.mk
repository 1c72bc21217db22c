# ============================================================================
# unit.mk : adder and rounder chain testbench
# ============================================================================
UNIT_TOP   := rdq_rnd_chain
UNIT_SRCS  := $(CURDIR)/dv/units/rnd/rdq_rnd_chain.v \
              rtl/rdq_add.v rtl/rdq_add_e4.v rtl/rdq_add_e5.v rtl/rdq_add_lza.v rtl/rdq_pfx.v rtl/rdq_add_res.v rtl/rdq_res.v \
              rtl/rdq_rnd.v rtl/rdq_rnd_e6.v rtl/rdq_rnd_e7.v rtl/rdq_rnd_dec.v rtl/rdq_rnd_inc.v \
              rtl/rdq_lzc.v
UNIT_TESTS := test_rnd
