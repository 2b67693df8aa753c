# Place-and-route figures of one unit

source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(ALY_PNR_STAGE)] ? $::env(ALY_PNR_STAGE) : "route"}]
if {$stage eq "place"} {
  load_design 3_place.odb 3_place.sdc
} else {
  load_design 5_route.odb 5_route.sdc
}

set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set report [open $::env(ALY_PNR_REPORT) w]

# count cells and area, without fillers and tap cells
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP CORE_SPACER}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $microns / $microns}]
puts $report [format "cells %d" $cells]
puts $report [format "macros %d" $macros]
puts $report [format "area_um2 %.0f" $area]
puts $report [format "core_um2 %.0f" $core_area]
puts $report [format "utilization_pct %.1f" [expr {100.0 * $area / $core_area}]]

# Placement stops before CTS, so its unit is timed with ideal clocks on
# wires estimated from the placement.
if {$stage eq "place"} {
  estimate_parasitics -placement
} else {
  # count signal nets with two or more pins, and those without wires
  set nets 0
  set routed 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr nets
    if {[$net getWire] != "NULL"} {
      incr routed
    }
  }
  puts $report [format "nets %d" $nets]
  puts $report [format "routed_nets %d" $routed]
  puts $report [format "unrouted_nets %d" [expr {$nets - $routed}]]

  # extract the routed wires, and propagate the clocks
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $::env(RESULTS_DIR)/5_route.spef
  read_spef $::env(RESULTS_DIR)/5_route.spef
  set_propagated_clock [all_clocks]
}

# time both corners
# The scene queries return seconds, so slack is scaled to picoseconds.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check minmax} {setup max hold min} {
    set wns [expr {[sta::worst_slack_scene $scene $minmax] * 1e12}]
    set tns [expr {[sta::total_negative_slack_scene_cmd $scene $minmax] * 1e12}]
    puts $report [format "%s_%s_wns_ps %.1f" $corner $check $wns]
    puts $report [format "%s_%s_tns_ps %.1f" $corner $check $tns]
  }
}
close $report

# worst paths of each corner for the log
foreach corner $::env(CORNERS) {
  puts "pnr: worst setup and hold paths at $corner"
  report_checks -scenes $corner -path_delay max -format full_clock -digits 1
  report_checks -scenes $corner -path_delay min -format full_clock -digits 1
}
