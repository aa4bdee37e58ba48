# Ouidah-RX timing constraints, units ps

# Take the top from the flow, because every unit is laid out as its own top
if { [info exists ::env(DESIGN_NAME)] } {
  current_design $::env(DESIGN_NAME)
} else {
  current_design oui_rx
}

set clk_name core_clk
set clk_port_name i_clk
set clk_period 2500

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# Time the ports against a virtual clock that arrives with the clock tree of a
# neighbouring unit, because an ideal port clock fails every input hold check
# once the tree is built. The 70 ps is the fast-corner insertion delay of the
# oui_cfo layout. The core clock carries it as ideal latency until its own
# tree is built.
set io_clk_name core_io_clk
set tree_latency 70
create_clock -name $io_clk_name -period $clk_period
set_clock_latency -source $tree_latency [get_clocks $io_clk_name]
set_clock_latency $tree_latency [get_clocks $clk_name]

# Budget a fifth of the period for logic outside the block
set io_max_delay [expr {0.2 * $clk_period}]
# The negative minimum output delay stands for a 50 ps hold time in the
# receiving flops.
set in_min_delay 50
set out_min_delay -50

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Drive inputs and load outputs like neighbouring standard cells
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs

# Input and output delays
set_input_delay -clock $io_clk_name -max $io_max_delay $data_inputs
set_input_delay -clock $io_clk_name -min $in_min_delay $data_inputs
set_output_delay -clock $io_clk_name -max $io_max_delay $data_outputs
set_output_delay -clock $io_clk_name -min $out_min_delay $data_outputs
