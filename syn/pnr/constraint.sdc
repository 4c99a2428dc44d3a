set clk_period 3000
set input_max 600
set output_max 600

# The ports of a unit laid out alone are timed from a virtual clock whose source latency is the
# insertion delay of the mel_top clock tree, so that a port path is timed as one between two
# registers on the same tree. The figure is the longest tree that a unit laid out alone has needed
# (500 ps at WC), which the tree of mel_top, spanning those units, cannot undercut. The latency
# must carry -source, because a virtual clock's network latency is dropped once the tree is built.
set tree_latency 500

# The logic on the other side of a port is taken to give at least 50 ps, about a register's
# clock-to-output and wire at BC. At BC the tree reaches the registers at about half its WC
# latency (246 ps in mel_fp_add), while the virtual clock keeps one latency for both corners.
# The output min delay therefore also carries that gap of 0.52 of the latency, or outputs would be
# padded for a skew that mel_top does not have. At WC an output driven by a register meets hold
# by its clock-to-output alone.
set input_min 50
set output_min [expr {50 + 0.52 * $tree_latency}]

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name port_clk -period $clk_period
set_clock_latency -source $tree_latency [get_clocks port_clk]
set_clock_uncertainty 50 [all_clocks]

# Data ports and the unit reset. In mel_top every unit's rst_n comes from the register of the
# reset synchronizer, so its release is timed like any other input, and the recovery and removal
# checks of the unit's reset tree are reported at both corners.
set data_inputs [all_inputs]
foreach port [get_ports -quiet {clk rst_n_in}] {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $port]
}
set_input_delay -clock port_clk -max $input_max $data_inputs
set_input_delay -clock port_clk -min $input_min $data_inputs
set_output_delay -clock port_clk -max $output_max [all_outputs]
set_output_delay -clock port_clk -min $output_min [all_outputs]

# The input of the reset synchronizer is asynchronous to the clock and is not timed. Only the
# synchronizer's own two registers see it.
set async_reset [get_ports -quiet rst_n_in]
if {[llength $async_reset] > 0} {
  set_false_path -from $async_reset
}
