-f rtl/mel_c256.f
-f dv/tb/tb_sources.f
dv/tb/mel_pass_mon.sv
