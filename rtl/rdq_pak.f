// ============================================================================
// rdq_pak.f : E8 result pack
// ============================================================================
+incdir+rtl/include
rtl/rdq_pak.v
rtl/rdq_dpd_enc.v
