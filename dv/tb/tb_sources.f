dv/tb/mel_model_dpi.sv
dv/tb/mel_tb_pkg.sv
dv/tb/mel_axi_mem.sv
dv/tb/mel_axi_mon.sv
dv/tb/mel_fetch_mon.sv
dv/tb/mel_axil_drv.sv
dv/tb/mel_host.sv
dv/tb/mel_tests.sv
dv/tb/mel_tests_err.sv
dv/tb/mel_tests_target.sv
dv/tb/mel_tests_cmd.sv
dv/tb/mel_tests_mig.sv
dv/tb/mel_scoreboard.sv
dv/tb/mel_tests_stress.sv
dv/tb/mel_tests_cache.sv
dv/tb/tb_top.sv
dv/tb/mel_tests_case.sv
dv/tb/mel_spill_check.sv
dv/tb/mel_tests_ring.sv
dv/tb/mel_tests_fp8.sv
