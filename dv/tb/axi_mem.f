dv/tb/mel_axi_mem.sv
dv/tb/tb_axi_mem.sv
