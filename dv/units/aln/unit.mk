# ============================================================================
# unit.mk : swap and align unit testbench
# ============================================================================
UNIT_TOP   := rdq_aln
UNIT_SRCS  := rtl/rdq_aln.v rtl/rdq_aln_spec.v rtl/rdq_aln_shl.v rtl/rdq_aln_shr.v rtl/rdq_lzc.v
UNIT_TESTS := test_aln
