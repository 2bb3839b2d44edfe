# Parameters of the laid-out blocks' instances, checked and then removed

proc rtlil_value { text } {
  if { [regexp {^[0-9]+'([01]+)$} $text match bits] } {
    set value 0
    foreach bit [split $bits ""] {
      set value [expr { 2 * $value + $bit }]
    }
    return $value
  }
  return $text
}

foreach cell $::env(SM_HARD_CELLS) module $::env(SM_HARD_MODULES) \
  file $::env(SM_HARD_PARAM_FILES) {
  set channel [open $file]
  set expected [string trim [read $channel]]
  close $channel

  # Every instance must have the values the block was laid out with (its
  # params.txt), or the unit would place the wrong layout.
  set text [tee -q -s result.string dump t:$module]
  set names {}
  set instance {}
  set instances 0
  foreach line [split $text "\n"] {
    if { [regexp "^\\s*cell \\\\$module (\\S+)" $line match name] } {
      set instance $name
      incr instances
      set values [dict create]
    } elseif { $instance ne {} && [regexp {^\s*parameter \\(\S+) (\S+)} $line match name value] } {
      lappend names $name
      dict set values $name [rtlil_value $value]
    } elseif { $instance ne {} && [regexp {^\s*end\s*$} $line] } {
      dict for {name value} $expected {
        if { ![dict exists $values $name] || [dict get $values $name] != $value } {
          error "instance $instance of $module does not have $name = $value of its layout $cell"
        }
      }
      set instance {}
    }
  }
  if { $instances == 0 } {
    error "no instance of $module for its layout $cell in $::env(DESIGN_NAME)"
  }

  # A laid-out block is one fixed cell, and the netlist reader of the layout
  # refuses parameters on an instance, so we drop them once checked.
  foreach name [lsort -unique $names] {
    setparam -unset $name t:$module
  }

  # A block laid out under another cell name (run_pnr.sh -n) is black-boxed
  # under its module name, because that is what the RTL instantiates, and its
  # instances are retyped to the cell here. The black box has the ports of the
  # first instance, and run_pnr.sh takes one layout of a module per unit, so
  # a copy of it under the cell name has the ports of this layout.
  if { $cell ne $module } {
    yosys copy $module $cell
    chtype -set $cell t:$module
  }
}
