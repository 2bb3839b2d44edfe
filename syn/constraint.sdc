# Sulmona-FHE timing constraints. ASAP7 times are in ps, loads in fF.

# ORFS reads the period for ABC from the clk_period line
set clk_period 2780
create_clock -name clk -period $clk_period [get_ports clk]

# The neighbouring blocks launch and capture every port from flops on clk, so
# we give each side 30% of the cycle. One hold figure serves both sides: an
# output must not change before port_hold after the clock, and an input is
# assumed to change no earlier than that, so the hold of a wire between two
# blocks is checked by both runs.
set input_max [expr {0.30 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set port_hold 20

# Every port faces a sibling unit or the host on the same clock tree, so the
# port delays count from the clock at one of our own flops, not from the
# clock port. With an ideal clock (before placement) that changes nothing.
# After clock tree synthesis the neighbour launches and captures with about
# our own insertion delay, and the port_hold margin stays.
set clock_reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { [string match DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
    set clock_reference $pin
    break
  }
}
set reference_args {}
if { $clock_reference ne {} } {
  set reference_args [list -reference_pin $clock_reference]
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max {*}$reference_args $data_inputs
set_input_delay -clock clk -min $port_hold {*}$reference_args $data_inputs
set_output_delay -clock clk -max $output_max {*}$reference_args [all_outputs]
set_output_delay -clock clk -min [expr {-$port_hold}] {*}$reference_args [all_outputs]

# port drive and load
set driven_inputs $data_inputs

# Before placement the reset net has no buffer tree, and a single buffer
# driving every flop of the block would swamp the report. The whole-block
# timing of syn/sta.tcl sets sm_ideal_reset, which drives rst_n with a zero
# transition so that the logic behind it is still timed. The layout buffers
# the net and drives the port like any other.
if { [info exists ::sm_ideal_reset] } {
  set reset_ports [get_ports -quiet rst_n]
  if { [llength $reset_ports] > 0 } {
    set driven_inputs {}
    foreach port $data_inputs {
      if { [get_full_name $port] ne "rst_n" } {
        lappend driven_inputs $port
      }
    }
    set_input_transition 0 $reset_ports
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs
set_load 4.0 [all_outputs]
