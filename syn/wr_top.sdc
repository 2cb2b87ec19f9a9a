# Wallowa-RX timing constraints

# Clock
set clock_period 12.5
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]

# Board timing of every port except the clock
set input_max 3.0
set input_min 1.0
set output_max 3.0
set output_min -0.5

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Drive and load at the ports
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# Leave the reset untimed until placement has buffered its tree.
# The layout removes this exception before clock tree synthesis (syn/pre_cts.tcl).
set_false_path -from [get_ports rst_n]
