-f rtl/mel_asap7.f
-f dv/models/asap7/asap7.f
-f dv/tb/tb_sources.f
