current_design clw_ifu

# CLOCK
set clock_period 2600
create_clock -name core_clock -period $clock_period [get_ports clk]

# PORT GROUPS
set reset_input [get_ports rst_n]
set back_end_inputs [get_ports {boot_pc csr_priv csr_satp rename_ready resolve retire flush}]
set memory_inputs [get_ports {axi_arready axi_rvalid axi_rid axi_rdata axi_rresp axi_rlast ptw_req_ready ptw_resp_valid ptw_resp}]
set rename_outputs [get_ports {rename_valid rename_uop}]
set memory_outputs [get_ports {axi_arvalid axi_arid axi_araddr axi_arlen axi_arsize axi_arburst axi_rready ptw_req_valid ptw_req}]
set perf_outputs [get_ports {perf_uopc_hit perf_uopc_miss perf_icache_miss perf_itlb_miss perf_mispredict perf_override perf_early_redirect perf_prefetch_hit}]

# INPUT DELAYS
set_input_delay -max 780 -clock core_clock [concat $reset_input $back_end_inputs]
set_input_delay -min 40 -clock core_clock [concat $reset_input $back_end_inputs]
set_input_delay -max 520 -clock core_clock $memory_inputs
set_input_delay -min 40 -clock core_clock $memory_inputs

# OUTPUT DELAYS
set_output_delay -max 780 -clock core_clock $rename_outputs
set_output_delay -min -20 -clock core_clock $rename_outputs
set_output_delay -max 520 -clock core_clock [concat $memory_outputs $perf_outputs]
set_output_delay -min -20 -clock core_clock [concat $memory_outputs $perf_outputs]

# DRIVERS
# rst_n is an ideal network until layout builds its tree, so it has no
# driving cell and its release is timed from the port with no net delay.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $back_end_inputs $memory_inputs]
