`verilator_config

// The FP primitives are counted in the fp unit build only. Every array cell holds its own
// copy of them, and per-instance points of 256 cells would multiply the build many times.
coverage_off -file "*mel_fp_*.sv"
