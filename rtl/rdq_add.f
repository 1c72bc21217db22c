// ============================================================================
// rdq_add.f : compound adder unit and the cells it instantiates
// ============================================================================
+incdir+rtl/include
rtl/rdq_add.v
rtl/rdq_add_e4.v
rtl/rdq_add_e5.v
rtl/rdq_add_lza.v
rtl/rdq_pfx.v
rtl/rdq_lzc.v
rtl/rdq_add_res.v
rtl/rdq_res.v
rtl/rdq_res_mul.v
