# Setup and hold paths at each corner
# The report script takes the least slack over the path groups and sums the
# negative slacks of the violator list.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set base [file join $::env(REPORTS_DIR) 6_${corner}_${check}]
    report_checks -path_delay $delay -corner $corner -format end -no_line_splits \
      -group_path_count 1 -digits 2 > ${base}_worst.rpt
    report_checks -path_delay $delay -corner $corner -format end -no_line_splits \
      -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 -digits 2 \
      > ${base}_violators.rpt
  }
}

# Cells, area and routing
set physical_only [find_physical_only_masters]
set logic_cells 0
set unrouted_nets 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[lsearch -exact $physical_only [[$inst getMaster] getName]] < 0} {
    incr logic_cells
  }
}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
set summary [open [file join $::env(REPORTS_DIR) 6_summary.rpt] w]
puts $summary "cells $logic_cells"
puts $summary "unrouted_nets $unrouted_nets"
close $summary
report_design_area >> [file join $::env(REPORTS_DIR) 6_summary.rpt]
