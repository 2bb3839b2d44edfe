# A laid-out block is one fixed cell, and the netlist reader of the layout
# refuses parameters on an instance, so its instances lose the parameters the
# RTL gives them. The cell was laid out with those same values (run_pnr.sh).
foreach cell $::env(SM_HARD_CELLS) {
  set text [tee -q -s result.string dump t:$cell]
  set names {}
  foreach {match name} [regexp -all -inline -line {^\s*parameter \\(\S+)} $text] {
    lappend names $name
  }
  foreach name [lsort -unique $names] {
    setparam -unset $name t:$cell
  }
}
