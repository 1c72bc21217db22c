# ============================================================================
# unit.mk : unpack unit testbench
# ============================================================================
UNIT_TOP   := rdq_unp
UNIT_SRCS  := rtl/rdq_unp.v rtl/rdq_dpd_dec.v rtl/rdq_lzc.v
UNIT_TESTS := test_unp
