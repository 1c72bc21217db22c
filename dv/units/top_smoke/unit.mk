# ============================================================================
# unit.mk : smoke test of the top level with its checkers
# ============================================================================
UNIT_TOP   := rdq_top
UNIT_SRCS  := -f rtl/rdq_top.f -f rtl/rdq_chk.f
UNIT_TESTS := test_top_smoke
