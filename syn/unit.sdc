# CLOCK
set clock_period 2600
create_clock -name core_clock -period $clock_period [get_ports clk]

# PORT CLOCK
# In layout the flops of a unit see its own clock tree, and so do the
# neighbours that drive and capture its ports inside clw_ifu. make pnr then
# names the expected insertion delay, and ports are timed against a virtual
# clock with that source latency, which stays when clocks are propagated.
set port_clock core_clock
if {[info exists ::env(CLW_PORT_LATENCY)] && $::env(CLW_PORT_LATENCY) ne ""} {
  create_clock -name port_clock -period $clock_period
  set_clock_latency -source $::env(CLW_PORT_LATENCY) [get_clocks port_clock]
  set port_clock port_clock
}

# PORTS
# A unit alone gets a fifth of the cycle on each side of every port, so a
# path that crosses into a neighbour still has to fit the clock with room.
set unit_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 520 -clock $port_clock $unit_inputs
set_input_delay -min 40 -clock $port_clock $unit_inputs
set_output_delay -max 520 -clock $port_clock [all_outputs]
set_output_delay -min -20 -clock $port_clock [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
