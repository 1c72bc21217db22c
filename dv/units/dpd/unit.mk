# ============================================================================
# unit.mk : declet codec unit testbench
# ============================================================================
# The run folder links only rtl/, so the wrapper is named from the root.
UNIT_TOP   := rdq_dpd_tb_top
UNIT_SRCS  := rtl/rdq_dpd_dec.v rtl/rdq_dpd_enc.v $(CURDIR)/dv/units/dpd/rdq_dpd_tb_top.v
UNIT_TESTS := test_dpd
