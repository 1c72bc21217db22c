// ============================================================================
// rdq_unp.f : E1 operand unpack
// ============================================================================
+incdir+rtl/include
rtl/rdq_unp.v
rtl/rdq_dpd_dec.v
rtl/rdq_lzc.v
