rtl/mel_pkg.sv
dv/tb/stub/mel_top_stub.sv
-f dv/tb/tb_sources.f
