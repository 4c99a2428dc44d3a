-f rtl/mel_asap7.f
dv/gate/tb_gate_reset.sv
