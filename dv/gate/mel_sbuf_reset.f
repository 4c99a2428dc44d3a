-f rtl/mel_asap7.f
dv/gate/tb_mel_sbuf_reset.sv
