// ============================================================================
// rdq_aln.f : swap and align unit and the cells it instantiates
// ============================================================================
+incdir+rtl/include
rtl/rdq_aln.v
rtl/rdq_aln_e2.v
rtl/rdq_aln_e3.v
rtl/rdq_aln_spec.v
rtl/rdq_aln_shl.v
rtl/rdq_aln_shr.v
rtl/rdq_lzc.v
