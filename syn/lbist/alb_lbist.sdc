# Timing constraints of alb_lbist_<cfg>: clk 50 MHz, tck 20 MHz, asynchronous to each other.
create_clock -name clk -period 20.0 [get_ports clk]
create_clock -name tck -period 50.0 [get_ports tck]
# Setup: clock skew before the tree is built, jitter and margin.
set_clock_uncertainty -setup 0.5 [all_clocks]
# Hold: after clock tree synthesis the skew is computed, so only jitter and margin remain.
set_clock_uncertainty -hold 0.1 [all_clocks]

# Asynchronous clocks: instead of a clock group (a false path would hide them), every path
# between the domains is a held bundle, a Gray code or a synchronizer input, so each is bounded
# to one period of the capturing clock with its clock latency ignored.
set_max_delay -ignore_clock_latency -from [get_clocks tck] -to [get_clocks clk] 20.0
set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks tck] 50.0

# Ports: 30% of the period outside the block.
set_input_delay 6.0 -clock clk [get_ports {rst_n chain_so*}]
set_output_delay 6.0 -clock clk [get_ports {scan_en clk_en* chain_si* lbist_active}]
set_input_delay 15.0 -clock tck [get_ports {tms tdi}]
set_output_delay 15.0 -clock tck [get_ports {tdo tdo_en}]
# TRST* asserts asynchronously and is released through alb_rst_sync.
set_input_delay 15.0 -clock tck [get_ports trst_n]
set_false_path -from [get_ports trst_n]
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 [all_inputs]
set_load 0.02 [all_outputs]
