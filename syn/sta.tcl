# Setup timing of a synthesized netlist at the slow corner, with OpenSTA.
# Reads its inputs from SM_* environment variables set by run_synth.sh.

set top $::env(SM_TOP)
set report $::env(SM_REPORT)
set summary $::env(SM_SUMMARY)
set path_count $::env(SM_PATHS)

# the Liberty files repeat a harmless warning for every cell
suppress_msg 1212
foreach lib $::env(SM_LIB_FILES) {
  read_liberty $lib
}
foreach netlist $::env(SM_NETLIST) {
  read_verilog $netlist
}
link_design $top

# ideal reset driver before placement, see the SDC
set sm_ideal_reset 1
read_sdc $::env(SM_SDC)

# liberty area per cell type, cached
array set cell_area {}
proc ref_area { ref } {
  global cell_area
  if { ![info exists cell_area($ref)] } {
    set lib_cell [lindex [get_lib_cells -quiet */$ref] 0]
    set cell_area($ref) [expr { $lib_cell eq "" ? 0.0 : [get_property $lib_cell area] }]
  }
  return $cell_area($ref)
}

# first hierarchy level of an instance name, "top" for the top itself
proc unit_of { name } {
  set parts [split $name /]
  if { [llength $parts] < 2 } {
    return top
  }
  return [lindex $parts 0]
}

# instance that owns a pin, empty for a port
proc pin_owner { name } {
  set cut [string last / $name]
  return [expr { $cut < 0 ? "" : [string range $name 0 [expr { $cut - 1 }]] }]
}

# launch point of a path: the input port, or the launching register once the
# ideal clock tree in front of it is skipped
set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}
proc path_start { pins } {
  global clock_sources
  set start [get_full_name [lindex $pins end]]
  set index [expr { [llength $pins] - 1 }]
  while { $index > 0 && [lsearch -exact $clock_sources $start] >= 0 } {
    incr index -1
    set start [get_full_name [lindex $pins $index]]
  }
  return $start
}

# endpoint name with bit indices folded, which names the register and stage
proc endpoint_group { name } {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub {\$_[A-Z0-9_]+_?/} $name {/} name
  return $name
}

# cells, area, flops and macros per unit
array set unit_cells {}
array set unit_area {}
array set unit_flops {}
array set unit_macros {}
set units {}
foreach inst [sta::network_leaf_instances] {
  set unit [unit_of [get_full_name $inst]]
  if { ![info exists unit_cells($unit)] } {
    lappend units $unit
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
    set unit_flops($unit) 0
    set unit_macros($unit) 0
  }
  set ref [get_property $inst ref_name]
  incr unit_cells($unit)
  set unit_area($unit) [expr { $unit_area($unit) + [ref_area $ref] }]
  if { [string match fakeram* $ref] || [string match fakeregfile* $ref] } {
    incr unit_macros($unit)
  } elseif { [string match DFF* $ref] } {
    incr unit_flops($unit)
  }
}
set units [lsort $units]

# worst slack per unit over every endpoint
array set unit_worst {}
array set unit_failing {}
array set unit_tns {}
array set unit_endpoints {}
foreach unit $units {
  set unit_failing($unit) 0
  set unit_tns($unit) 0.0
  set unit_endpoints($unit) 0
}
array set group_slack {}
array set group_pin {}
array set group_count {}
foreach pin [sta::endpoints] {
  set slack [get_property $pin slack_max]
  if { $slack eq "INF" || $slack eq "" } {
    continue
  }
  set pin_name [get_full_name $pin]
  set group [endpoint_group $pin_name]
  if { ![info exists group_count($group)] } {
    set group_count($group) 0
    set group_slack($group) $slack
    set group_pin($group) $pin
  } elseif { $slack < $group_slack($group) } {
    set group_slack($group) $slack
    set group_pin($group) $pin
  }
  incr group_count($group)
  set unit [unit_of [pin_owner $pin_name]]
  if { ![info exists unit_endpoints($unit)] } {
    lappend units $unit
    set unit_failing($unit) 0
    set unit_tns($unit) 0.0
    set unit_endpoints($unit) 0
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
    set unit_flops($unit) 0
    set unit_macros($unit) 0
  }
  incr unit_endpoints($unit)
  if { ![info exists unit_worst($unit)] || $slack < $unit_worst($unit) } {
    set unit_worst($unit) $slack
  }
  if { $slack < 0 } {
    incr unit_failing($unit)
    set unit_tns($unit) [expr { $unit_tns($unit) + $slack }]
  }
}
set units [lsort -unique $units]

# Worst groups first. Only their worst endpoint is traced back to its start,
# because tracing every endpoint of the whole design takes more memory than
# the timing graph itself.
set by_slack {apply {{a b} {
  global group_slack
  expr { $group_slack($a) < $group_slack($b) ? -1 : $group_slack($a) > $group_slack($b) }
}}}
set groups [lsort -command $by_slack [array names group_slack]]
set worst_groups [lrange $groups 0 [expr { $path_count - 1 }]]

# the worst group ending in each unit
array set unit_group {}
foreach group $groups {
  set unit [unit_of [pin_owner [get_full_name $group_pin($group)]]]
  if { ![info exists unit_group($unit)] } {
    set unit_group($unit) $group
  }
}

array set group_start {}
array set group_arrival {}
set traced $worst_groups
foreach unit [array names unit_group] {
  lappend traced $unit_group($unit)
}
foreach group [lsort -unique $traced] {
  set path_end [lindex [find_timing_paths -path_delay max -to $group_pin($group) \
    -group_path_count 1 -endpoint_path_count 1] 0]
  set group_start($group) [endpoint_group [path_start [[$path_end path] pins]]]
  set group_arrival($group) [sta::time_sta_ui [$path_end data_arrival_time]]
}

set out [open $summary w]
puts $out [format "%-12s %9s %11s %7s %6s %10s %8s %10s" unit cells "area um2" flops \
  macros "wns ps" failing "tns ps"]
set total_cells 0
set total_area 0.0
foreach unit $units {
  set worst [expr { [info exists unit_worst($unit)] ? [format %.0f $unit_worst($unit)] : "-" }]
  puts $out [format "%-12s %9d %11.1f %7d %6d %10s %8d %10.0f" $unit $unit_cells($unit) \
    $unit_area($unit) $unit_flops($unit) $unit_macros($unit) $worst $unit_failing($unit) \
    $unit_tns($unit)]
  incr total_cells $unit_cells($unit)
  set total_area [expr { $total_area + $unit_area($unit) }]
}
puts $out [format "%-12s %9d %11.1f" total $total_cells $total_area]
puts $out ""
puts $out "worst setup slack [format %.0f [sta::time_sta_ui [sta::worst_slack_cmd max]]] ps,\
  total negative slack [format %.0f [sta::time_sta_ui [sta::total_negative_slack_cmd max]]] ps,\
  [sta::endpoint_violation_count max] failing endpoints"
puts $out ""
puts $out "worst path into each unit (unit, slack ps, arrival ps, endpoints, start -> end):"
foreach unit [lsort [array names unit_group]] {
  set group $unit_group($unit)
  puts $out [format "%-12s %7.0f %7.0f %5d  %s -> %s" $unit $group_slack($group) \
    $group_arrival($group) $group_count($group) $group_start($group) $group]
}
puts $out ""
puts $out "worst path per register group, [llength $worst_groups] of [llength $groups] groups\
  (slack ps, arrival ps, endpoints, start -> end):"
foreach group $worst_groups {
  puts $out [format "%7.0f %7.0f %5d  %s -> %s" $group_slack($group) $group_arrival($group) \
    $group_count($group) $group_start($group) $group]
}
close $out

# full paths, one per register group and one per unit
set rpt [open $report w]
close $rpt
foreach group [lsort -command $by_slack [lsort -unique $traced]] {
  report_checks -path_delay max -to $group_pin($group) -fields {fanout cap slew} -digits 1 \
    >> $report
}
if { [info exists ::env(SM_STAGES)] } {
  foreach stage $::env(SM_STAGES) {
    lassign [split $stage =] stage_name pattern
    set pins [get_pins -quiet $pattern]
    if { [llength $pins] == 0 } {
      set pins [get_pins -quiet -hierarchical $pattern]
    }
    if { [llength $pins] > 0 } {
      set rpt [open $report a]
      puts $rpt "\nWorst path of stage $stage_name ($pattern)"
      close $rpt
      report_checks -path_delay max -to $pins -group_path_count 1 -fields {fanout cap slew} \
        -digits 1 >> $report
    }
  }
}
