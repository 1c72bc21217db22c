# ============================================================================
# unit.mk : residue generator testbench
# ============================================================================
# The run folder links only rtl/, so the wrapper is named from the root.
UNIT_TOP   := rdq_res_tb_top
UNIT_SRCS  := rtl/rdq_res.v rtl/rdq_res_mul.v $(CURDIR)/dv/units/res/rdq_res_tb_top.v
UNIT_TESTS := test_res
