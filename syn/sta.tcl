# LIBRARIES
# The macro views have one corner only, so both corners read the same ones.
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

# NETLISTS
foreach netlist $::env(STA_NETLISTS) {
  read_verilog $netlist
}
link_design clw_ifu
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical] && [get_property $cell liberty_cell] eq "NULL"} {
    error "no netlist for [get_full_name $cell]"
  }
}
read_sdc $::env(SDC_FILE)

# RESET RELEASE
# The SDC leaves rst_n undriven, so recovery and removal are timed from the
# port as through an ideal reset tree.
sta::set_recovery_removal_checks_enabled 1

# UNCONSTRAINED PORTS
if {![check_setup -verbose -unconstrained_endpoints]} {
  error "a port or endpoint has no timing constraint"
}

# A unit is the top two levels of the instances above a cell (u_bp.u_tage).
proc unit_of {pin} {
  set names [split [get_full_name $pin] /]
  if {[llength $names] == 1} {
    return port
  } elseif {[llength $names] == 2} {
    return top
  }
  return [join [lrange $names 0 [expr {min(1, [llength $names] - 3)}]] .]
}

# The pin list of a path runs from its endpoint back to the clock port, so a
# path launched by a flop starts at the pin before the port.
proc path_line {corner delay path_end} {
  set pins [lreverse [[$path_end path] pins]]
  if {[get_full_name [lindex $pins 0]] eq "clk" && [llength $pins] > 1} {
    set pins [lrange $pins 1 end]
  }
  set units {}
  foreach pin $pins {
    set unit [unit_of $pin]
    if {$unit ne [lindex $units end]} {
      lappend units $unit
    }
  }
  return [format "path %s %s %.1f %d %s %s %s" $corner $delay \
    [sta::time_sta_ui [$path_end slack]] [expr {[llength $pins] / 2}] \
    [get_full_name [lindex $pins 0]] [get_full_name [lindex $pins end]] [join $units ,]]
}

set report [open $::env(STA_REPORT) w]
puts $report "clock_period [get_property [get_clocks core_clock] period]"

# WORST PATHS
# One path per endpoint, enough of them to rank the unit pairs.
foreach corner {WC BC} {
  foreach delay {max min} {
    set path_ends [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count $::env(STA_PATHS) -endpoint_path_count 1 -sort_by_slack]
    if {[llength $path_ends] == 0} {
      error "no $delay path at corner $corner"
    }
    foreach path_end $path_ends {
      puts $report [path_line $corner $delay $path_end]
    }
  }
}

# UNIT SLACK
# Worst setup slack of the endpoints in each unit, over both corners.
foreach vertex [sta::endpoints] {
  set slack [get_property $vertex slack_max]
  if {$slack eq "INF"} {
    continue
  }
  set unit [lindex [split [unit_of $vertex] .] 0]
  if {![info exists unit_slack($unit)] || $slack < $unit_slack($unit)} {
    set unit_slack($unit) $slack
  }
}
foreach unit [lsort [array names unit_slack]] {
  puts $report [format "unit %s %.1f" $unit $unit_slack($unit)]
}
puts $report "end"
close $report

report_checks -path_delay min_max -scenes WC -group_path_count 5 -format full_clock_expanded \
  > $::env(STA_WORST_PATHS)
