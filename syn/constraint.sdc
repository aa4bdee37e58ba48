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
set_input_delay -clock $clk_name -max $io_max_delay $data_inputs
set_input_delay -clock $clk_name -min $in_min_delay $data_inputs
set_output_delay -clock $clk_name -max $io_max_delay $data_outputs
set_output_delay -clock $clk_name -min $out_min_delay $data_outputs
