# Slow-corner timing of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Read the cell count from the Yosys statistics
set stat_file $::env(REPORTS_DIR)/synth_stat.txt
set stat [open $stat_file r]
set stat_text [read $stat]
close $stat
if { ![regexp -line {^\s*(\d+)\s+[0-9.eE+-]+\s+cells$} $stat_text -> cell_count] } {
  error "no cell count in $stat_file"
}
set macros [get_cells -filter "ref_name =~ fakeregfile_*" *]
set macro_count [llength $macros]

# Leave the reset port out, because before placement its net is one
# unbuffered wire to every flop and would hide the data paths.
set_false_path -from [get_ports i_rst_n]

# Report the worst setup paths
puts "== worst setup paths, slow corner"
report_checks -scenes WC -path_delay max -group_path_count 20 -format summary
report_checks -scenes WC -path_delay max -group_path_count 3 -fields {fanout} -digits 1

# Report the worst register-file read
if { $macro_count > 0 } {
  puts "== worst register-file read, slow corner"
  report_checks -scenes WC -path_delay max -from $macros -format summary
}

# Summarise
set wns [worst_slack -max -scene WC]
set violators [sta::endpoint_violation_count max]
puts "== summary, slow corner, reset port excluded"
puts [format "cells            %d (%d register-file macros)" $cell_count $macro_count]
puts [format "worst slack      %.1f ps" $wns]
puts [format "failing ends     %d" $violators]
report_tns -max -digits 1
