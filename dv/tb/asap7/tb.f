-f rtl/mel_asap7_sim.f
-f dv/tb/tb_sources.f
