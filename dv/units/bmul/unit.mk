# ============================================================================
# unit.mk : binary multiplier chain testbench
# ============================================================================
UNIT_TOP   := rdq_bmul_chain
UNIT_SRCS  := $(CURDIR)/dv/units/bmul/rdq_bmul_chain.v rtl/rdq_bmul.v rtl/rdq_bmul_arr.v \
              rtl/rdq_bmul_csa.v rtl/rdq_bmul_fma.v rtl/rdq_bmul_lza.v rtl/rdq_bmul_cvt.v rtl/rdq_unp.v rtl/rdq_dpd_dec.v rtl/rdq_lzc.v \
              rtl/rdq_add.v rtl/rdq_add_e4.v rtl/rdq_add_e5.v rtl/rdq_add_lza.v rtl/rdq_pfx.v rtl/rdq_add_res.v rtl/rdq_res.v \
              rtl/rdq_rnd.v rtl/rdq_rnd_e6.v rtl/rdq_rnd_e7.v rtl/rdq_rnd_dec.v rtl/rdq_rnd_inc.v \
              rtl/rdq_pak.v rtl/rdq_dpd_enc.v
UNIT_SRCS  += rtl/rdq_bmul_xtab.v rtl/rdq_bmul_xd2b.v rtl/rdq_bmul_xb2d.v rtl/rdq_bmul_xsm.v \
              rtl/rdq_bmul_xcv.v rtl/rdq_bmul_xcv_prod.v rtl/rdq_bmul_xcv_dec.v
UNIT_SRCS  += rtl/rdq_bmul_res.v rtl/rdq_bmul_xres.v rtl/rdq_bmul_fres.v rtl/rdq_bmul_cres.v rtl/rdq_bmul_xcres.v rtl/rdq_res.v rtl/rdq_res_mul.v
UNIT_TESTS := test_bmul_array test_bmul_chain test_bmul_fma test_bmul_cvt test_bmul_res
