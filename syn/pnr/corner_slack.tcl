# Slack lines per corner, as syn/pnr/check.py reads them
proc write_corner_slack { out corners } {
  foreach corner $corners {
    set scene [sta::find_scene $corner]
    set figures {}
    foreach check {setup hold} min_max {max min} {
      set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
      set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
      lappend figures [format "%s_ws %.1f %s_tns %.1f" $check $worst $check $total]
    }
    puts $out "corner $corner [join $figures { }]"
  }
}
