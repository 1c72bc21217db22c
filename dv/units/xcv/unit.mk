# ============================================================================
# unit.mk : radix conversion chain testbench
# ============================================================================
# The conversions run through the chain harness of the multiplier bench, with
# the RTL that bench lists, so both benches build the same chain.
include dv/units/bmul/unit.mk

UNIT_TESTS := test_xcv_tables test_xcv_cases test_xcv_lengths test_xcv_random test_xcv_res
