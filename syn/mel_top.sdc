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

# The rst_n of mel_top feeds only the reset synchronizer and is asynchronous, so it is not timed.
# The synchronizer's output then resets the logic with a release timed from its register. A unit
# synthesized alone gets that synchronized reset at its rst_n, which keeps its input delays.
set reset_port [get_ports -quiet rst_n]
if {[get_name [current_design]] eq "mel_top" && [llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
