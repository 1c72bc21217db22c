# ============================================================================
# rdq_bmul.sdc : binary multiplier between the E2 and E4 flops
# ============================================================================

# Core clock, 425 MHz, in picoseconds as the ASAP7 libraries are
set clock_period 2353
create_clock -name core_clk -period $clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks core_clk]

# Port budgets
# The control line and the unpack bundles come from flops. 150 ps is the
# slow-corner clock-to-output time of DFFHQNx1 driving about 12 fF. The
# trap flush is decided late in the cycle in issue, so it keeps the block
# budget of 40 percent. Outputs are flops of this unit.
set input_max  150
set input_min  0
set flush_max  [expr {0.40 * $clock_period}]
set output_max [expr {0.40 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n iss_flush}]]
set_input_delay  -max $input_max  -clock core_clk $data_inputs
set_input_delay  -min $input_min  -clock core_clk $data_inputs
set_input_delay  -max $flush_max  -clock core_clk [get_ports iss_flush]
set_input_delay  -min $input_min  -clock core_clk [get_ports iss_flush]
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

# Reset comes from the synchronizer and is not timed before the reset tree
set_false_path -from [get_ports rst_n]

set_load 2.0 [all_outputs]
