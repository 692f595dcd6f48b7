# Timing constraints of alb_mbist_<cfg>: clk 50 MHz, tck 20 MHz, asynchronous to each other, and
# the collars' functional path checked port to port against the specification's 1.0 ns.
create_clock -name clk -period 20.0 [get_ports clk]
create_clock -name tck -period 50.0 [get_ports tck]
# Setup: clock skew before the tree is built, jitter and margin.
set_clock_uncertainty -setup 0.5 [all_clocks]
# Hold: after clock tree synthesis the skew is computed, so only jitter and margin remain.
set_clock_uncertainty -hold 0.1 [all_clocks]

# Asynchronous clocks: every path between the domains is a held bundle, a Gray code or a
# synchronizer input, so each is bounded to one period of the capturing clock, latency ignored.
set_max_delay -ignore_clock_latency -from [get_clocks tck] -to [get_clocks clk] 20.0
set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks tck] 50.0

# Ports: 30% of the period outside the block.
set_input_delay 6.0 -clock clk [get_ports {rst_n por_n bisr_start s_fuse_valid s_fuse_data*}]
set_output_delay 6.0 -clock clk [get_ports {mbist_active bisr_done bisr_pass s_fuse_ready \
  fuse_err m_ram*_rep_*}]
set_input_delay 15.0 -clock tck [get_ports {tms tdi}]
set_output_delay 15.0 -clock tck [get_ports {tdo tdo_en}]
# TRST* asserts asynchronously and is released through alb_rst_sync.
set_input_delay 15.0 -clock tck [get_ports trst_n]
set_false_path -from [get_ports trst_n]

# Collar functional path: system request to SRAM and SRAM read data back, a mux only. The
# specification bounds it port to port: a pure data path delay, without the clock's edges,
# latency or uncertainty. syn/sta.tcl reports hold on these four port sets.
set sys_req [get_ports {s_ram*_ce s_ram*_we s_ram*_addr* s_ram*_wdata* s_ram*_wmask*}]
set sram_req [get_ports {m_ram*_ce m_ram*_we m_ram*_addr* m_ram*_wdata* m_ram*_wmask*}]
set sram_rdata [get_ports m_ram*_rdata*]
set sys_rdata [get_ports s_ram*_rdata*]
set_max_delay -ignore_clock_latency 1.0 -from $sys_req -to $sram_req
set_max_delay -ignore_clock_latency 1.0 -from $sram_rdata -to $sys_rdata
group_path -name functional -from [concat $sys_req $sram_rdata] -to [concat $sram_req $sys_rdata]
# Their register paths (test op register and test-mode flop out, read data into the read
# register) get the 30% outside the block as the other clk ports, as max delays: 20 - 6 = 14.
set_max_delay 14.0 -from [get_clocks clk] -to [concat $sram_req $sys_rdata]
set_max_delay 14.0 -from $sram_rdata -to [get_clocks clk]
# Hold. The wrapper registers its inputs at the rising edge and holds read data until the next
# read, and the system side is on clk too; no side promises a hold time or a minimum
# clock-to-output, so each may sample or change at the edge itself: min delays 0. The OpenRAM
# 512 x 32 macro (typical Liberty) lies inside: hold -0.056 ns, read data only after the
# falling edge. The max value 0 adds nothing: the max delays above carry the outside time.
set_input_delay 0.0 -clock clk [concat $sys_req $sram_rdata]
set_output_delay 0.0 -clock clk [concat $sram_req $sys_rdata]

set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 [all_inputs]
set_load 0.02 [all_outputs]
