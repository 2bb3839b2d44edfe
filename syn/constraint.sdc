# Sulmona-FHE timing constraints. ASAP7 times are in ps, loads in fF.

# ORFS reads the period for ABC from the clk_period line
set clk_period 2780
create_clock -name clk -period $clk_period [get_ports clk]

# The neighbouring blocks launch and capture every port from flops on clk, so
# we give each side 30% of the cycle and keep the hold margins explicit.
set input_max [expr {0.30 * $clk_period}]
set input_min 40
set output_max [expr {0.30 * $clk_period}]
set receiver_hold 20

# Every port faces a sibling unit or the host on the same clock tree, so the
# port delays count from the clock at one of our own flops, not from the
# clock port. With an ideal clock (before placement) that changes nothing.
# After clock tree synthesis the neighbour launches and captures with about
# our own insertion delay, and the 40 ps and 20 ps hold margins stay.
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
set_input_delay -clock clk -min $input_min {*}$reference_args $data_inputs
set_output_delay -clock clk -max $output_max {*}$reference_args [all_outputs]
set_output_delay -clock clk -min [expr {-$receiver_hold}] {*}$reference_args [all_outputs]

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
