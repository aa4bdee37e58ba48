# QR store block constraints, units ps

source [file join [file dirname $::env(SDC_FILE)] .. constraint.sdc]

# Launch the inputs with the insertion delay of the macro clock pins instead of the
# 70 ps of a neighbouring unit. Inside oui_sqrd they come from flops on the same tree
# as the 32 register-file macros, and the first layout of this block reached the macro
# clock pins after about 440 ps at WC (350 ps at BC), so the shared latency failed
# every write-data hold check by about 300 ps.
set macro_latency 440
set launch_shift [expr {$macro_latency - $tree_latency}]
set_input_delay -clock $io_clk_name -max [expr {$io_max_delay + $launch_shift}] $data_inputs
set_input_delay -clock $io_clk_name -min [expr {$in_min_delay + $launch_shift}] $data_inputs
