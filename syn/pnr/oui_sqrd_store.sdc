# QR store block constraints, units ps

source [file join [file dirname $::env(SDC_FILE)] .. constraint.sdc]

# Launch the inputs with the insertion delay of the macro clock pins instead of the
# 70 ps of a neighbouring unit. Inside oui_sqrd they come from flops on the same tree
# as the 32 register-file macros, so the shared latency failed every write-data hold
# check by about 300 ps once the tree was built.
# The clock tree step estimates that insertion delay from placement, at 440 ps (WC) in
# the first floorplan and 370 ps in the present one. Global routing puts the macro clock
# pins at 150 to 270 ps, but a latency that small would make the clock tree step repair
# hold violations that routing does not confirm.
set macro_latency 440
set launch_shift [expr {$macro_latency - $tree_latency}]
set_input_delay -clock $io_clk_name -max [expr {$io_max_delay + $launch_shift}] $data_inputs
set_input_delay -clock $io_clk_name -min [expr {$in_min_delay + $launch_shift}] $data_inputs
