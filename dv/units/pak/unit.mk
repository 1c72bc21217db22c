# ============================================================================
# unit.mk : pack unit testbench
# ============================================================================
UNIT_TOP   := rdq_pak
UNIT_SRCS  := rtl/rdq_pak.v rtl/rdq_dpd_enc.v
UNIT_TESTS := test_pak
