source $::env(SCRIPTS_DIR)/load.tcl

# LAST STAGE REACHED
set stage ""
foreach {odb sdc} {6_final 6_final 5_1_grt 5_1_grt 4_1_cts 4_cts 3_place 3_place} {
  if {[file exists $::env(RESULTS_DIR)/$odb.odb] && [file exists $::env(RESULTS_DIR)/$sdc.sdc]} {
    set stage $odb
    load_design $odb.odb $sdc.sdc
    break
  }
}
if {$stage eq ""} {
  error "no placed design in $::env(RESULTS_DIR)"
}

# PARASITICS
# A finished run is timed on the extracted SPEF of its final report. Earlier
# stages fall back to the flow's own estimates.
if {$stage ne "3_place"} {
  set_propagated_clock [all_clocks]
}
if {$stage eq "6_final"} {
  set parasitics extracted
  read_spef $::env(RESULTS_DIR)/6_final.spef
} elseif {$stage eq "5_1_grt"} {
  set parasitics global_route
  estimate_parasitics -global_routing
} else {
  set parasitics placement
  estimate_parasitics -placement
}

set report [open $::env(REPORTS_DIR)/pnr_timing.txt w]
puts $report "stage $stage"
puts $report "parasitics $parasitics"

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $report "setup $corner [format %.1f [sta::time_sta_ui [sta::worst_slack_scene $scene max]]]"
  puts $report "hold $corner [format %.1f [sta::time_sta_ui [sta::worst_slack_scene $scene min]]]"
}

# PORT CLOCK
# The source latency that the unit constraints gave the port clock, and the
# insertion delay that the clock tree reached, for the table in syn/config.mk.
set port_latency none
if {[info exists ::env(CLW_PORT_LATENCY)] && $::env(CLW_PORT_LATENCY) ne ""} {
  set port_latency $::env(CLW_PORT_LATENCY)
}
puts $report "port_latency $port_latency"
if {$stage ne "3_place"} {
  report_clock_latency -clock core_clock > $::env(REPORTS_DIR)/pnr_clock_latency.txt
}

# CELLS AND AREA
# Taps, fillers and decaps are physical only and count toward neither.
set block [ord::get_db_block]
set dbu [[[ord::get_db] getTech] getDbUnitsPerMicron]
set physical [concat $::env(FILL_CELLS) $::env(TAP_CELL_NAME)]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "area [format %.1f $area]"
puts $report "utilization [format %.1f [expr {100.0 * [rsz::utilization]}]]"

# UNROUTED NETS
if {$stage eq "6_final"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] ni {SIGNAL CLOCK}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $report "unrouted $unrouted"
}
puts $report "end"
close $report

report_checks -path_delay min_max -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/pnr_worst_paths.txt
