# Timing of a routed unit with each of its blocks in place as its own routed
# netlist and parasitics, in place of the blocks' timing models. The models
# carry one clock-to-output delay per pin, the longest, so only this run
# times the shortest paths out of a block for hold.

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(SM_STA_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}

set results $::env(SM_STA_RESULTS)
read_verilog $results/6_final.v
foreach block_results $::env(SM_HARD_RESULTS) {
  read_verilog $block_results/6_final.v
}
link_design $::env(SM_STA_TOP)
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]

read_spef $results/6_final.spef
foreach cell $::env(SM_HARD_CELLS) block_results $::env(SM_HARD_RESULTS) {
  set instances [get_cells -hierarchical -filter "ref_name == $cell"]
  if { [llength $instances] == 0 } {
    error "no instance of block $cell"
  }
  foreach instance $instances {
    read_spef -path [get_full_name $instance] $block_results/6_final.spef
  }
}

set out [open $::env(SM_STA_REPORT) w]
foreach corner {WC BC} {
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
report_checks -path_delay max -group_path_count 1
report_checks -path_delay min -group_path_count 1
