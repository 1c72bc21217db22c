# ============================================================================
# unit.mk : control line of the issue unit
# ============================================================================
UNIT_TOP   := rdq_iss_ctl
UNIT_SRCS  := rtl/rdq_iss_ctl.v
UNIT_TESTS := test_iss_ctl
