// ============================================================================
// rdq_dmul.f : RTL of rdq_dmul for unit synthesis
// ============================================================================
+incdir+rtl/include
rtl/rdq_dmul.v
rtl/rdq_dmul_mult.v
rtl/rdq_dmul_sums.v
rtl/rdq_dmul_dbl.v
rtl/rdq_dmul_cpa.v
rtl/rdq_dmul_win.v
rtl/rdq_dmul_fma.v
rtl/rdq_dmul_fold.v
rtl/rdq_dmul_res.v
rtl/rdq_res.v
rtl/rdq_res_mul.v
rtl/rdq_pfx.v
rtl/rdq_lzc.v
