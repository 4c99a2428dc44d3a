-f rtl/mel_p16.f
-f dv/tb/tb_sources.f
dv/tb/mel_pass_mon.sv
