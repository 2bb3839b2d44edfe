# Sign-off figures of the routed design, per corner, for syn/pnr/check.py.
# ORFS sources this after its own final report, with parasitics loaded.

set out [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# cell count without fill, tap and decap cells
set physical_only [find_physical_only_masters]
set cells 0
set instances 0
foreach inst [[ord::get_db_block] getInsts] {
  incr instances
  if { [lsearch -exact $physical_only [[$inst getMaster] getName]] < 0 } {
    incr cells
  }
}
puts $out "instances $instances"
puts $out "cells $cells"
puts $out [format "area_um2 %.1f" [expr { [rsz::design_area] * 1e12 }]]

# A signal net with two or more pins must carry routed wire.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set figures {}
  foreach check {setup hold} min_max {max min} {
    set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
    lappend figures [format "%s_ws %.1f %s_tns %.1f" $check $worst $check $total]
  }
  puts $out "corner $corner [join $figures { }]"
}
close $out
