set clk_period 3000
set input_max 600
set input_min 50
set output_max 600
set output_min 50

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# data ports
set data_inputs [all_inputs]
foreach port [get_ports -quiet {clk rst_n}] {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $port]
}
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# The reset input gets no delay and is not timed, because it is unbuffered before placement.
# Its release is synchronized inside mel_top.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
