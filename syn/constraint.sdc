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

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min [expr {-$receiver_hold}] [all_outputs]

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
