# ============================================================================
# unit.mk : sign operations and illegal conversions through rdq_top
# ============================================================================
UNIT_TOP   := rdq_top
UNIT_SRCS  := -f rtl/rdq_top.f -f rtl/rdq_chk.f
UNIT_TESTS := test_iss_pass
