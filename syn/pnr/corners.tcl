# Sign-off figures of the routed design for make pnr (POST_FINAL_REPORT_TCL), in 6_corners.rpt:
# <corner> <setup|hold> <worst slack ns> <total negative slack ns>, on the flow's extraction,
# unrouted <n> of <nets> (signal nets with two or more pins and no wire), and cells <n> area
# <um2> of the netlist's cells (fill, tap and other physical-only cells left out).
set corner_report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [worst_slack -corner $corner $min_max]
    set total [total_negative_slack -corner $corner $min_max]
    puts $corner_report [format "%s %s %.3f %.3f" $corner $check $worst $total]
  }
}
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $corner_report "unrouted $unrouted of $nets"
set physical_only [find_physical_only_masters]
set block [ord::get_db_block]
set cells 0
set area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getName] ni $physical_only } {
    incr cells
    set area [expr { $area + [$master getWidth] * [$master getHeight] }]
  }
}
set dbu [$block getDefUnits]
puts $corner_report [format "cells %d area %.1f" $cells [expr { $area / double($dbu * $dbu) }]]
close $corner_report
