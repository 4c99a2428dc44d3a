-f rtl/mel.f
-f dv/tb/tb_sources.f
