# Design clean-up between elaboration and synthesis (SYNTH_CANONICALIZE_TCL)

# layout under another cell name (run_pnr.sh -n)
# The wrapper of that name holds one instance of the module. We drop the
# wrapper and give the elaborated module its name, so that the netlist,
# abstract and GDS of the layout all carry the cell name and the ports stay
# those of the module.
set cell $::env(DESIGN_NAME)
if { $cell ne $::env(SM_TOP) } {
  select -assert-count 1 $cell/c:*
  set inner [string trim [tee -q -s result.string select -list-mod $cell/c:* %M]]
  if { [llength $inner] != 1 } {
    error "wrapper $cell does not hold exactly one module: $inner"
  }
  delete $cell
  yosys rename $inner $cell
  hierarchy -check -top $cell
}

# laid-out blocks
if { [string trim $::env(SM_HARD_CELLS)] ne {} } {
  source [file join [file dirname [info script]] strip_params.tcl]
}
