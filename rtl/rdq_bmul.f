// ============================================================================
// rdq_bmul.f : RTL of rdq_bmul for unit synthesis
// ============================================================================
+incdir+rtl/include
rtl/rdq_bmul.v
rtl/rdq_bmul_arr.v
rtl/rdq_bmul_csa.v
rtl/rdq_bmul_fma.v
rtl/rdq_bmul_lza.v
rtl/rdq_bmul_fres.v
rtl/rdq_bmul_cvt.v
rtl/rdq_bmul_cres.v
rtl/rdq_bmul_xtab.v
rtl/rdq_bmul_xd2b.v
rtl/rdq_bmul_xb2d.v
rtl/rdq_bmul_xsm.v
rtl/rdq_bmul_xcv.v
rtl/rdq_bmul_xcv_prod.v
rtl/rdq_bmul_xcv_dec.v
rtl/rdq_bmul_xres.v
rtl/rdq_bmul_xcres.v
rtl/rdq_lzc.v
rtl/rdq_bmul_res.v
rtl/rdq_res.v
rtl/rdq_res_mul.v
