-f rtl/mel_j4.f
-f dv/tb/tb_sources.f
dv/tb/mel_pass_mon.sv
