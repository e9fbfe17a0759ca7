source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# RESET RELEASE
# The block SDC leaves rst_n undriven, so its release is timed as through an
# ideal reset tree. A unit's rst_n keeps the driving cell that layout needs,
# and before placement that one cell drives every flop, so the unit run
# leaves its release to make sta and make pnr.
if {[info exists ::env(CLW_UNIT)] && $::env(CLW_UNIT) ne ""} {
  set_false_path -from [get_ports rst_n]
  sta::set_recovery_removal_checks_enabled 0
} else {
  sta::set_recovery_removal_checks_enabled 1
}

# SUMMARY
set report [open $::env(REPORTS_DIR)/synth_timing.txt w]
puts $report "clock_period [get_property [get_clocks core_clock] period]"
puts $report "wns [format %.1f [worst_slack -max]]"
puts $report "tns [format %.1f [total_negative_slack -max]]"
puts $report "hold_wns [format %.1f [worst_slack -min]]"

# WORST ENDPOINTS
# One path per endpoint, enough of them to rank the unit pairs. The pin
# list of a path runs from its endpoint back to the clock port, so a path
# launched by a flop starts at the pin before the port.
set path_ends [find_timing_paths -path_delay max -group_path_count 5000 \
  -endpoint_path_count 1 -sort_by_slack]
foreach path_end $path_ends {
  set pins [[$path_end path] pins]
  set start [lindex $pins end]
  if {[get_full_name $start] eq "clk" && [llength $pins] > 1} {
    set start [lindex $pins end-1]
  }
  puts $report [format "path %.1f %s %s" [sta::time_sta_ui [$path_end slack]] \
    [get_full_name $start] [get_full_name [lindex $pins 0]]]
}
puts $report "end"
close $report

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/synth_worst_paths.txt
