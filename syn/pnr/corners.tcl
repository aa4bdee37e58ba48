# Unit layout timing at both corners

source $::env(SCRIPTS_DIR)/load.tcl

# OUI_STAGE is final (routed design, extracted parasitics) or grt (global route only)
set stage [expr {[info exists ::env(OUI_STAGE)] ? $::env(OUI_STAGE) : "final"}]
if { $stage == "final" } {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]

  # Use the parasitics extracted by the final report
  set spef $::env(RESULTS_DIR)/6_final.spef
  if { ![file exists $spef] } {
    error "no extracted parasitics in $spef"
  }
  read_spef $spef
  set out_file $::env(REPORTS_DIR)/7_corners.rpt
} elseif { $stage == "grt" } {
  load_design 5_1_grt.odb 5_1_grt.sdc
  set_propagated_clock [all_clocks]

  # Estimate the wires from the global routing guides
  set guides $::env(RESULTS_DIR)/route.guide
  if { ![file exists $guides] } {
    error "no global routing guides in $guides"
  }
  read_guides $guides
  estimate_parasitics -global_routing
  set out_file $::env(REPORTS_DIR)/7_corners_grt.rpt
} else {
  error "unknown OUI_STAGE $stage"
}

set block [ord::get_db_block]
set out [open $out_file w]

# Count the cells and macros
set cell_count 0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] == "CORE_WELLTAP" || [$master getType] == "CORE_SPACER" } {
    continue
  }
  incr cell_count
  if { [$master isBlock] } {
    incr macro_count
  }
}

# Count signal nets with more than one pin and no wire (routed design only)
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $stage == "final" && $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}

set die [$block getDieArea]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set inst_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] } {
    continue
  }
  set inst_area [expr {$inst_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

puts $out [format "cells %d" $cell_count]
puts $out [format "macros %d" $macro_count]
puts $out [format "core_area_um2 %.1f" $core_area]
puts $out [format "utilization_pct %.1f" [expr {100.0 * $inst_area / $core_area}]]
if { $stage == "final" } {
  puts $out [format "unrouted_nets %d" $unrouted]
}

# Report the worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -scene $corner]
  set hold [worst_slack -min -scene $corner]
  puts $out [format "%s_setup_wns_ps %.1f" $corner $setup]
  puts $out [format "%s_hold_wns_ps %.1f" $corner $hold]
  puts "== $corner worst setup path"
  report_checks -scenes $corner -path_delay max -format full_clock -digits 1
  puts "== $corner worst hold path"
  report_checks -scenes $corner -path_delay min -format full_clock -digits 1
}

# List the ports, whose delays the report script checks against the SDC
foreach port [all_inputs -no_clocks] {
  puts $out "input [get_full_name $port]"
}
foreach port [all_outputs] {
  puts $out "output [get_full_name $port]"
}
puts $out "clocks [llength [all_clocks]]"
close $out
puts "wrote $out_file"
