# CLOCK
set clock_period 2600
create_clock -name core_clock -period $clock_period [get_ports clk]

# PORTS
# A unit alone gets a fifth of the cycle on each side of every port, so a
# path that crosses into a neighbour still has to fit the clock with room.
set unit_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 520 -clock core_clock $unit_inputs
set_input_delay -min 40 -clock core_clock $unit_inputs
set_output_delay -max 520 -clock core_clock [all_outputs]
set_output_delay -min -20 -clock core_clock [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
