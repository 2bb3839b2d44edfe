# A laid-out block is one fixed cell, and the netlist reader of the layout
# refuses parameters on an instance, so its instances lose the parameters the
# RTL gives them. Each instance must first have the values the block was laid
# out with (its params.txt), or the unit would place the wrong layout.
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

foreach cell $::env(SM_HARD_CELLS) file $::env(SM_HARD_PARAM_FILES) {
  set channel [open $file]
  set expected [string trim [read $channel]]
  close $channel

  set text [tee -q -s result.string dump t:$cell]
  set names {}
  set instance {}
  foreach line [split $text "\n"] {
    if { [regexp "^\\s*cell \\\\$cell (\\S+)" $line match name] } {
      set instance $name
      set values [dict create]
    } elseif { $instance ne {} && [regexp {^\s*parameter \\(\S+) (\S+)} $line match name value] } {
      lappend names $name
      dict set values $name [rtlil_value $value]
    } elseif { $instance ne {} && [regexp {^\s*end\s*$} $line] } {
      dict for {name value} $expected {
        if { ![dict exists $values $name] || [dict get $values $name] != $value } {
          error "instance $instance of $cell does not have $name = $value of its layout"
        }
      }
      set instance {}
    }
  }
  foreach name [lsort -unique $names] {
    setparam -unset $name t:$cell
  }
}
