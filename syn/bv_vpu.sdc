# Core clock at 400 MHz, ASAP7 times in picoseconds
create_clock -name clk -period 2500 [get_ports clk_i]

# Ports are registered in the core and the interconnect on the far side
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 750 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 750 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# The reset tree is built at placement, so reset timing is left to the layout run
set_false_path -from [get_ports rst_ni]
if {[llength [get_cells -quiet u_rst_sync/*]] > 0} {
  set_false_path -from [get_cells u_rst_sync/*]
}
