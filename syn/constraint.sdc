set clock_period 2222.0
set input_delay_max 555.0
set input_delay_min 50.0
set output_delay_max 555.0
set output_delay_min 0.0
set reset_port_names {rst_n presetn}

create_clock -name clk -period $clock_period [get_ports clk]

# boundary delays
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk $data_outputs
set_output_delay -min $output_delay_min -clock clk $data_outputs

# boundary loads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs

# The synchronous resets reach every register through one unbuffered net
# until placement, so their paths are excluded here. post_floorplan.tcl
# removes this exception before placement, and from then on the resets are
# timed like data.
set reset_ports [get_ports -quiet $reset_port_names]
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}
