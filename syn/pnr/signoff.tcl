# Sign-off figures of the routed design, per corner, for syn/pnr/check.py.
# ORFS sources this after its own final report, with parasitics loaded.

source [file join [file dirname [info script]] corner_slack.tcl]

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

# ports and timing checks
# The arguments of sta::check_timing_cmd are flags in a fixed order, the same
# as the options of check_setup. A problem is a message followed by the
# objects it names.
proc timing_problems { check } {
  set checks {no_input_delay no_output_delay multiple_clock no_clock
    unconstrained_endpoints loops generated_clocks}
  set flags {}
  foreach name $checks {
    lappend flags [expr { $name eq $check }]
  }
  set count 0
  foreach problem [sta::check_timing_cmd {*}$flags] {
    incr count [expr { max(1, [llength $problem] - 1) }]
  }
  return $count
}
puts $out "data_inputs [llength [all_inputs -no_clocks]]"
puts $out "outputs [llength [all_outputs]]"
puts $out "inputs_without_delay [timing_problems no_input_delay]"
puts $out "outputs_without_delay [timing_problems no_output_delay]"
puts $out "unclocked_registers [timing_problems no_clock]"
puts $out "unconstrained_endpoints [timing_problems unconstrained_endpoints]"
puts $out "combinational_loops [timing_problems loops]"

write_corner_slack $out $::env(CORNERS)
close $out
