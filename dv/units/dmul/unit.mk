# ============================================================================
# unit.mk : decimal multiplier chain testbench
# ============================================================================
UNIT_TOP   := rdq_dmul_chain
UNIT_SRCS  := $(CURDIR)/dv/units/dmul/rdq_dmul_chain.v rtl/rdq_unp.v rtl/rdq_dpd_dec.v \
              rtl/rdq_dmul.v rtl/rdq_dmul_mult.v rtl/rdq_dmul_sums.v rtl/rdq_dmul_dbl.v \
              rtl/rdq_dmul_cpa.v rtl/rdq_dmul_win.v rtl/rdq_dmul_fma.v rtl/rdq_dmul_fold.v \
              rtl/rdq_dmul_res.v rtl/rdq_res.v rtl/rdq_res_mul.v \
              rtl/rdq_add.v rtl/rdq_add_e4.v rtl/rdq_add_e5.v rtl/rdq_add_lza.v rtl/rdq_pfx.v rtl/rdq_add_res.v \
              rtl/rdq_rnd.v rtl/rdq_rnd_e6.v rtl/rdq_rnd_e7.v rtl/rdq_rnd_dec.v rtl/rdq_rnd_inc.v \
              rtl/rdq_lzc.v rtl/rdq_pak.v \
              rtl/rdq_dpd_enc.v
UNIT_TESTS := test_dmul
