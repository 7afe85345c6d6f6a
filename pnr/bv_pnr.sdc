# Core clock of one unit at 400 MHz, ASAP7 times in picoseconds
create_clock -name clk -period 2500 [get_ports clk_i]

# Every input but the clock, reset included, comes from a register in the top, a neighbouring
# unit or the core. A path between units leaves 750 ps (30 percent of the cycle) to the far
# side, the split make synth also uses, where those paths are timed whole.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 750 $data_inputs
set_output_delay -clock clk -max 750 [all_outputs]

# The fastest launch on the far side is a register's clock-to-Q at the fast corner (34 ps for
# DFFHQNx1) and a short wire, so inputs change no earlier than 50 ps after the edge. Outputs
# must hold for 50 ps after the edge to cover the far register's hold time and the clock skew
# between units.
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -min -50 [all_outputs]

# A unit pin is driven by and loads a small buffer in the top
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
