-f rtl/mel_asap7.f
-f rtl/asap7/asap7.f
