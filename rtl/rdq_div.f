// ============================================================================
// rdq_div.f : divide engine, decimal and binary
// ============================================================================
+incdir+rtl/include
rtl/rdq_div.v
rtl/rdq_div_ec.v
rtl/rdq_ddiv.v
rtl/rdq_ddiv_iter.v
rtl/rdq_ddiv_mult.v
rtl/rdq_ddiv_cpa.v
rtl/rdq_ddiv_root.v
rtl/rdq_ddiv_res.v
rtl/rdq_lzc.v
rtl/rdq_bdiv.v
rtl/rdq_bdiv_step.v
rtl/rdq_bdiv_sel.v
rtl/rdq_bdiv_res.v
rtl/rdq_res.v
rtl/rdq_res_mul.v
