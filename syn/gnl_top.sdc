# Timing constraints for gnl_top (times in ps, the ASAP7 library unit)

set core_period 2036
set sample_period 24438

create_clock -name core_clk -period $core_period [get_ports i_core_clk]
create_clock -name sample_clk -period $sample_period [get_ports i_sample_clk]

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

# Hold launches and captures on one edge, so jitter does not reach it and it keeps a smaller margin
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -setup 100 [get_clocks sample_clk]
set_clock_uncertainty -hold 20 [get_clocks {core_clk sample_clk}]

# Core-domain ports: AXI and the two outputs, 30% of the period outside the block
set core_in [get_ports {i_s_axil_* i_m_axi_*}]
set core_out [get_ports {o_s_axil_* o_m_axi_* o_irq o_pps}]
set_input_delay -clock core_clk -max [expr 0.3 * $core_period] $core_in
set_input_delay -clock core_clk -min 20 $core_in
set_output_delay -clock core_clk -max [expr 0.3 * $core_period] $core_out
set_output_delay -clock core_clk -min -20 $core_out

# Sample-domain ports: ADC data, time mark and the AGC words
set sample_in [get_ports {i_l1_i* i_l1_q* i_l5_i* i_l5_q* i_time_mark}]
set sample_out [get_ports {o_agc_l1* o_agc_l5*}]
set_input_delay -clock sample_clk -max [expr 0.3 * $sample_period] $sample_in
set_input_delay -clock sample_clk -min 200 $sample_in
set_output_delay -clock sample_clk -max [expr 0.3 * $sample_period] $sample_out
set_output_delay -clock sample_clk -min -200 $sample_out

# Each reset feeds only the two flops of its synchronizer, so it is timed like any input
set_input_delay -clock core_clk -max [expr 0.3 * $core_period] [get_ports i_core_rst_n]
set_input_delay -clock core_clk -min 20 [get_ports i_core_rst_n]
set_input_delay -clock sample_clk -max [expr 0.3 * $sample_period] [get_ports i_sample_rst_n]
set_input_delay -clock sample_clk -min 200 [get_ports i_sample_rst_n]

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
