# ============================================================================
# rdq_pak.sdc : E8 pack, combinational into the forwarding path
# ============================================================================

# Core clock, 425 MHz, in picoseconds as the ASAP7 libraries are. The unit
# has no clock port, so the clock is virtual.
set clock_period 2353
create_clock -name core_clk -period $clock_period
set_clock_uncertainty 60 [get_clocks core_clk]

# Port budgets
# Inputs come from the E7 flops and the issue control flops. 150 ps is the
# slow-corner clock-to-output time of DFFHQNx1 driving about 12 fF.
# Outputs pass the E8 result select, the word parity and the operand
# forwarding of rdq_iss before its E1 operand and completion buffer flops.
# 650 ps of that logic with setup and 50 ps of wire are kept for it, as in
# rdq_unit.sdc, so that the outputs reach rdq_iss by the 1650 ps that its
# input budget assumes.
set input_max  150
set input_min  0
set output_max 700
set output_min 0

set_input_delay  -max $input_max  -clock core_clk [all_inputs]
set_input_delay  -min $input_min  -clock core_clk [all_inputs]
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

set_load 2.0 [all_outputs]
