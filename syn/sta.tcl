# Timing of a synthesized configuration at one corner, in OpenROAD (OpenSTA inside it).
# Environment: ALB_BLOCK, ALB_CFG, ALB_LIB, ALB_NETLIST, ALB_REPORT, ALB_PLATFORM (sky130hd
# platform folder). The top is alb_<block>_<cfg>, its constraints syn/<block>/alb_<block>.sdc.
set block $::env(ALB_BLOCK)
set cfg $::env(ALB_CFG)
read_lef $::env(ALB_PLATFORM)/lef/sky130_fd_sc_hd.tlef
read_lef $::env(ALB_PLATFORM)/lef/sky130_fd_sc_hd_merged.lef
read_liberty $::env(ALB_LIB)
read_verilog $::env(ALB_NETLIST)
link_design alb_${block}_$cfg
read_sdc syn/$block/alb_$block.sdc
set report $::env(ALB_REPORT)
# Sections of the report, each under a "== title" line, for syn/sta_check.py.
proc section {report title} {
  set out [open $report a]
  puts $out "== $title"
  close $out
}
close [open $report w]
# Constraints as the SDC alone sets them (ports without delays, unclocked or unconstrained
# endpoints, loops), before the synthesis-only false path below.
section $report "check_setup"
check_setup -verbose >> $report
# Before placement the rst_n tree is one unbuffered net of a few thousand loads; place and route
# buffers and times it. Here only data paths are timed.
set_false_path -from [get_ports rst_n]
# Buffer high-fanout nets as the place-and-route resizer would (no placement: wire load models).
set_max_fanout 20 [current_design]
repair_design
section $report "paths"
report_checks -path_delay max -group_path_count 3 -fields {slew cap fanout} >> $report
report_checks -path_delay min -group_path_count 3 >> $report
report_checks -path_delay max -format summary >> $report
report_tns >> $report
report_wns >> $report
report_worst_slack -max >> $report
report_worst_slack -min >> $report
# MBIST: hold on the SRAM ports, one section per kind of path, on the SDC's port sets.
if {$block eq "mbist"} {
  set reg_clk [all_registers -clock_pins]
  set reg_data [all_registers -data_pins]
  foreach {kind from to} [list \
      "system request to SRAM" $sys_req $sram_req \
      "collar register to SRAM" $reg_clk $sram_req \
      "SRAM read data to read register" $sram_rdata $reg_data \
      "SRAM read data to system" $sram_rdata $sys_rdata \
      "collar register to system read data" $reg_clk $sys_rdata] {
    section $report "SRAM port hold: $kind"
    report_checks -path_delay min -from $from -to $to >> $report
  }
}
