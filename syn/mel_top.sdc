set clk_period 3000
set input_max 600
set input_min 50
set output_max 600
set output_min 50

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# the slew limit of the ASAP7 cell libraries, which repair after placement keeps, so that
# synthesis builds the buffer trees of wide nets into the netlist it times
set_max_transition 320 [current_design]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# rst_n only feeds the reset synchronizer, whose output resets the logic with a synchronous release
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
