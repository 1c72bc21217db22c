# ============================================================================
# unit.mk : decimal divide chain testbench
# ============================================================================
UNIT_TOP   := rdq_ddiv_chain
UNIT_SRCS  := $(CURDIR)/dv/units/ddiv/rdq_ddiv_chain.v rtl/rdq_unp.v rtl/rdq_dpd_dec.v \
              rtl/rdq_ddiv.v rtl/rdq_ddiv_iter.v rtl/rdq_ddiv_mult.v rtl/rdq_ddiv_cpa.v rtl/rdq_ddiv_root.v \
              rtl/rdq_ddiv_res.v rtl/rdq_res.v rtl/rdq_res_mul.v \
              rtl/rdq_add.v rtl/rdq_add_e4.v rtl/rdq_add_e5.v rtl/rdq_add_lza.v rtl/rdq_pfx.v rtl/rdq_add_res.v \
              rtl/rdq_rnd.v rtl/rdq_rnd_e6.v rtl/rdq_rnd_e7.v rtl/rdq_rnd_dec.v rtl/rdq_rnd_inc.v \
              rtl/rdq_pak.v rtl/rdq_dpd_enc.v rtl/rdq_lzc.v
UNIT_TESTS := test_ddiv
