# Slow-corner timing of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Leave the reset port out, because before placement its net is one
# unbuffered wire to every flop and would hide the data paths.
set_false_path -from [get_ports i_rst_n]

# Count cells, macros and area from the database
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_count 0
set macro_count 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if { [string match fakeregfile_* [$master getName]] } {
    incr macro_count
  } else {
    incr cell_count
  }
}

# Report the worst setup paths in full
puts "== worst setup paths, slow corner"
report_checks -scenes WC -path_delay max -group_path_count 3 -fields {fanout} -digits 1

# List the worst paths with their logic depth
puts "== path list, slow corner"
set path_ends [find_timing_paths -scenes WC -path_delay max -group_path_count 10 \
  -endpoint_path_count 1 -sort_by_slack]
foreach path_end $path_ends {
  set depth 0
  foreach point [lrange [get_property $path_end points] 1 end] {
    if { [get_property [get_property $point pin] direction] == "output" } {
      incr depth
    }
  }
  puts [format "path %.1f %d %s %s" [get_property $path_end slack] $depth \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# Group register inputs by top-level instance and time each group, so the
# whole receiver gives every unit's slack in context
puts "== worst slack per top-level instance, slow corner"
set groups [dict create]
foreach pin [all_registers -data_pins] {
  set path [file split [get_full_name $pin]]
  if { [llength $path] > 2 } {
    dict lappend groups [lindex $path 0] $pin
  } else {
    dict lappend groups top $pin
  }
}
foreach instance [lsort [dict keys $groups]] {
  set path_ends [find_timing_paths -to [dict get $groups $instance] -scenes WC \
    -path_delay max -group_path_count 1 -endpoint_path_count 1]
  if { [llength $path_ends] == 0 } {
    puts "instance $instance unconstrained"
  } else {
    puts [format "instance %s %.1f" $instance [get_property [lindex $path_ends 0] slack]]
  }
}

# Summarise
set wns [worst_slack -max -scene WC]
set violators [sta::endpoint_violation_count max]
puts "== summary, slow corner, reset port excluded"
puts "design $::env(DESIGN_NAME)"
puts "cells $cell_count"
puts [format "area %.1f" $area]
puts "macros $macro_count"
puts [format "worst_slack %.1f" $wns]
puts "failing_ends $violators"
puts "== end"
