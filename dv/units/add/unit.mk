# ============================================================================
# unit.mk : compound adder unit testbench
# ============================================================================
UNIT_TOP   := rdq_add
UNIT_SRCS  := rtl/rdq_add.v rtl/rdq_add_lza.v rtl/rdq_pfx.v rtl/rdq_lzc.v
UNIT_TESTS := test_add
