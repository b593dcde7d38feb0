# Timing of gnl_fe on its own, with both clocks (times in ps)

set core_period 2036
set sample_period 24438

create_clock -name core_clk -period $core_period [get_ports i_clk]
create_clock -name sample_clk -period $sample_period [get_ports i_sample_clk]
# Hold launches and captures on one edge, so jitter does not reach it and it keeps a smaller margin
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -setup 100 [get_clocks sample_clk]
set_clock_uncertainty -hold 20 [get_clocks {core_clk sample_clk}]

# The two clocks have no phase relation. Every crossing is a Gray pointer of
# the sample FIFO, a synchronizer input, or data that a pointer or request
# announces, and each is safe only while its paths are shorter than one core
# period. The sample word read into smp_r must settle before the write pointer
# that announces it, and a pointer must not reach the other side with more skew
# than that, between its bits or against the request level ahead of it.
# The bound ignores clock latency and skew, and the reset handshake relies on a
# change resolving at most one capture edge late. So every path between the
# clocks is held to half a core period, and the other half is left for the skew
# that the bound does not see.
set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks sample_clk] [expr $core_period / 2]
set_max_delay -ignore_clock_latency -from [get_clocks sample_clk] -to [get_clocks core_clk] [expr $core_period / 2]

# No edge of one clock has a fixed place against the other, so hold is not checked between them
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks sample_clk]
set_false_path -hold -from [get_clocks sample_clk] -to [get_clocks core_clk]

# Core-domain ports meet registers of the neighbouring unit, 40% of the period each side
set core_in [get_ports {i_cfg* i_blank*}]
set core_out [get_ports {o_status* o_evt* o_smp_* o_sc*}]
set_input_delay -clock core_clk -max [expr 0.4 * $core_period] $core_in
set_input_delay -clock core_clk -min 20 $core_in
set_output_delay -clock core_clk -max [expr 0.4 * $core_period] $core_out
set_output_delay -clock core_clk -min -20 $core_out

# Sample-domain ports: the ADC codes, the time mark and the AGC words
set sample_in [get_ports {i_l1* i_l5* i_time_mark}]
set sample_out [get_ports {o_agc_l1* o_agc_l5*}]
set_input_delay -clock sample_clk -max [expr 0.3 * $sample_period] $sample_in
set_input_delay -clock sample_clk -min 200 $sample_in
set_output_delay -clock sample_clk -max [expr 0.3 * $sample_period] $sample_out
set_output_delay -clock sample_clk -min -200 $sample_out

# Both resets come from synchronizers of the top, so they are timed like data
set_input_delay -clock core_clk -max [expr 0.2 * $core_period] [get_ports i_rst_n]
set_input_delay -clock core_clk -min 20 [get_ports i_rst_n]
set_input_delay -clock sample_clk -max [expr 0.2 * $sample_period] [get_ports i_sample_rst_n]
set_input_delay -clock sample_clk -min 200 [get_ports i_sample_rst_n]
