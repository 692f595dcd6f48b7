# OpenSTA timing of a synthesized configuration at one corner: sta syn/sta.tcl
# Environment: ALB_CFG, ALB_LIB, ALB_NETLIST, ALB_REPORT.
set cfg $::env(ALB_CFG)
read_liberty $::env(ALB_LIB)
read_verilog $::env(ALB_NETLIST)
link_design alb_lbist_$cfg
read_sdc syn/alb_lbist.sdc
# Before placement the rst_n tree is one unbuffered net of a few thousand loads; place and route
# buffers and times it. Here only data paths are timed.
set_false_path -from [get_ports rst_n]
set report $::env(ALB_REPORT)
report_checks -path_delay max -group_path_count 3 -fields {slew cap fanout} > $report
report_checks -path_delay min -group_path_count 3 >> $report
report_tns >> $report
report_wns >> $report
report_worst_slack -max >> $report
report_worst_slack -min >> $report
