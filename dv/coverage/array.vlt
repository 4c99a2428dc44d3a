`verilator_config

// The array cells and adder trees are counted in the array unit build only.
coverage_off -file "*mel_array_cell.sv"
coverage_off -file "*mel_array_tree.sv"
