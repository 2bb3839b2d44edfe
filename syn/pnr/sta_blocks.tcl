# Timing of a routed layout with its blocks' own netlists and parasitics,
# read down to the innermost blocks. The block models carry one
# clock-to-output delay per pin, the longest, so only this run times the
# shortest paths out of a block for hold.

source [file join [file dirname [info script]] corner_slack.tcl]

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(SM_STA_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}

# layout files
# A results folder is <build>/results/asap7/<layout>_pnr/base, and the build
# folders of all layouts sit side by side.
proc build_folder { results } {
  return [file dirname [file dirname [file dirname [file dirname $results]]]]
}

proc read_text { path } {
  if { ![file isfile $path] } {
    error "missing $path"
  }
  set file [open $path]
  set text [string trim [read $file]]
  close $file
  return $text
}

# setting.txt reads "macro <0|1> blocks <layouts|none>", then any settings
proc setting_blocks { build } {
  set words [read_text $build/setting.txt]
  if { [lindex $words 0] ne "macro" || [lindex $words 2] ne "blocks" } {
    error "cannot read $build/setting.txt"
  }
  set end [lsearch -exact $words settings]
  if { $end < 0 } {
    set end [llength $words]
  }
  set blocks [lrange $words 3 [expr { $end - 1 }]]
  if { $blocks eq "none" } {
    return {}
  }
  if { [llength $blocks] == 0 } {
    error "cannot read $build/setting.txt"
  }
  return $blocks
}

# block tree
# Every layout is taken once, with the cell its module.txt names. A layout
# writes module.txt only when it passes.
set layouts {}
set pending {}
foreach cell $::env(SM_HARD_CELLS) results $::env(SM_HARD_RESULTS) {
  set build [build_folder $results]
  lappend pending [list [regsub {_pnr$} [file tail $build] {}] $build $cell]
}
while { [llength $pending] > 0 } {
  set next {}
  foreach entry $pending {
    lassign $entry name build cell
    if { [dict exists $layouts $name] } {
      continue
    }
    set module [read_text $build/module.txt]
    if { $cell ne "" && $cell ne $module } {
      error "block $name was placed as $cell, and its module.txt names $module"
    }
    set results $build/results/asap7/${name}_pnr/base
    dict for {other layout} $layouts {
      if { [dict get $layout cell] eq $module } {
        error "blocks $other and $name are both laid out as $module"
      }
    }
    foreach file {6_final.v 6_final.spef} {
      if { ![file isfile $results/$file] } {
        error "block $name has no $results/$file"
      }
    }
    dict set layouts $name [dict create cell $module results $results]
    foreach block [setting_blocks $build] {
      lappend next [list $block [file join [file dirname $build] ${block}_pnr] ""]
    }
  }
  set pending $next
}

# netlists
# Without -no_black_boxes a block with no netlist would link as an empty box
# and the paths through it would go untimed without an error.
set results $::env(SM_STA_RESULTS)
read_verilog $results/6_final.v
dict for {name layout} $layouts {
  read_verilog [dict get $layout results]/6_final.v
}
if { ![link_design -no_black_boxes $::env(SM_STA_TOP)] } {
  error "$::env(SM_STA_TOP) does not link with its blocks"
}
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]

# parasitics
# A block's SPEF joins the nets of the level above at the block's pins. The
# layout's own SPEF must be read first, because it starts each of its nets
# afresh and would drop what a block had added.
read_spef $results/6_final.spef
dict for {name layout} $layouts {
  set cell [dict get $layout cell]
  set instances [get_cells -hierarchical -filter "ref_name == $cell"]
  if { [llength $instances] == 0 } {
    error "no instance of block $name ($cell)"
  }
  puts "block $name ($cell): [llength $instances] instances"
  foreach instance $instances {
    read_spef -path [get_full_name $instance] [dict get $layout results]/6_final.spef
  }
}

# A read_spef that matches no net gives no error, so every driver must now
# reach all its loads through extracted wire. Clock tree synthesis leaves its
# dummy loads (clkload*) with open outputs, and a driver without a load is
# let through. OpenSTA also leaves loads out where a nested block's pin is
# wired straight to a port of its unit, which the port buffers of ORFS
# normally prevent, and we fail on that too.
proc has_loads { name } {
  set pin [sta::find_pin $name]
  # a name we cannot look up counts as loaded
  if { $pin eq "NULL" } {
    return 1
  }
  set loads 0
  set connected [$pin connected_pin_iterator]
  while { [$connected has_next] } {
    set other [$connected next]
    if { [$other is_load] && ([$other is_leaf] || [$other is_top_level_port]) } {
      incr loads
    }
  }
  $connected finish
  return [expr { $loads > 0 }]
}

sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set annotation [sta::redirect_string_end]
if { ![regexp {Found (\d+) unannotated drivers\.\n(.*)Found (\d+) partially unannotated drivers} \
  $annotation -> count listed partial] } {
  error "cannot read the parasitic annotation report:\n$annotation"
}
set unannotated {}
set open 0
foreach name [split [string trim $listed] "\n"] {
  set name [string trim $name]
  if { [has_loads $name] } {
    lappend unannotated $name
  } else {
    incr open
  }
}
if { [llength $unannotated] != $count - $open } {
  error "cannot read the parasitic annotation report:\n$annotation"
}
puts "$count drivers without parasitics, $open of them without a load"
if { [llength $unannotated] || $partial } {
  puts $annotation
  error "[llength $unannotated] drivers without parasitics and $partial with loads left out"
}

# slack per corner and the worst paths
set out [open $::env(SM_STA_REPORT) w]
write_corner_slack $out {WC BC}
close $out
report_checks -path_delay max -group_path_count 1
report_checks -path_delay min -group_path_count 1
