# Unit-level timing for the core-clock units (times in ps)

set core_period 2036
create_clock -name core_clk -period $core_period [get_ports i_clk]
# Hold launches and captures on one edge, so jitter does not reach it and it keeps a smaller margin
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 20 [get_clocks core_clk]

# Unit ports meet registers of the neighbouring unit, so each side gets 40% of the period
set unit_in [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay -clock core_clk -max [expr 0.4 * $core_period] $unit_in
set_input_delay -clock core_clk -min 20 $unit_in
set_output_delay -clock core_clk -max [expr 0.4 * $core_period] [all_outputs]
set_output_delay -clock core_clk -min -20 [all_outputs]

# The synchronized reset is timed like data, from a register of the top
set_input_delay -clock core_clk -max [expr 0.2 * $core_period] [get_ports i_rst_n]
set_input_delay -clock core_clk -min 20 [get_ports i_rst_n]
