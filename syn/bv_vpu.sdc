# Core clock at 400 MHz, ASAP7 times in picoseconds
create_clock -name clk -period 2500 [get_ports clk_i]

# Every input but the clock comes from a register in the core, the TLB or the interconnect, and
# every output goes to one. The far side takes 750 ps (30 percent of the cycle), the split that
# the layout SDC also uses between units.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 750 $data_inputs
set_output_delay -clock clk -max 750 [all_outputs]

# The fastest launch on the far side is a register's clock-to-Q at the fast corner (34 ps for
# DFFHQNx1) and a short wire, so inputs change no earlier than 50 ps after the edge. Outputs
# must hold for 50 ps after the edge to cover the far register's hold time and the clock skew.
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -min -50 [all_outputs]

# A port is driven by and loads a small buffer on the far side
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# rst_ni is asynchronous. It clears the synchronizer's stages, and every unit through the gate at
# the synchronizer's output, whose other input is still low when rst_ni rises. So no rise of
# rst_ni reaches a timed pin except through the two stages, and no path from the port is timed.
set_false_path -from [get_ports rst_ni]

# The synchronized reset reaches only asynchronous set and clear pins (RESETN and SETN of
# DFFASRHQNx1, the one such register of the ASAP7 library), which make elab checks. Before
# placement its net is unbuffered and loads every one of them, so recovery and removal are not
# timed here. A run on the placed design, with the reset net buffered, must drop this exception.
# Every data path is timed, the synchronizer's second stage included.
set_false_path -to [all_registers -async_pins]
