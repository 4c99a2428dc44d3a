-f rtl/mel_j32.f
-f dv/tb/tb_sources.f
