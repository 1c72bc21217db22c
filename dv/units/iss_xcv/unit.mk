# ============================================================================
# unit.mk : radix conversions through the issue unit alone
# ============================================================================
UNIT_TOP   := rdq_iss
UNIT_SRCS  := -f rtl/rdq_top.f -f rtl/rdq_chk.f
UNIT_TESTS := test_iss_xcv
