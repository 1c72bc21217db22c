# ============================================================================
# unit.mk : swap and align unit testbench
# ============================================================================
UNIT_TOP   := rdq_aln
UNIT_SRCS  := -f rtl/rdq_aln.f
UNIT_TESTS := test_aln
