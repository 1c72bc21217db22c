# ============================================================================
# rdq_top.sdc : core clock and port budgets
# ============================================================================

# Core clock, 425 MHz, in picoseconds as the ASAP7 libraries are
set clock_period 2353
create_clock -name core_clk -period $clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks core_clk]

# Port budgets
# Inputs arrive after 40 percent of the cycle at most and hold for 5 percent;
# outputs leave 40 percent of the cycle to the core at most.
set input_max  [expr {0.40 * $clock_period}]
set input_min  [expr {0.05 * $clock_period}]
set output_max [expr {0.40 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -max $input_max  -clock core_clk $data_inputs
set_input_delay  -min $input_min  -clock core_clk $data_inputs
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

# Reset enters a two-flop synchronizer, so its arrival is not timed
set_false_path -from [get_ports rst_n]

set_load 2.0 [all_outputs]
