# ============================================================================
# unit.mk : compound adder unit testbench
# ============================================================================
UNIT_TOP   := rdq_add
UNIT_SRCS  := -f rtl/rdq_add.f
UNIT_TESTS := test_add
