rtl/mel_pkg.sv
rtl/mel_fifo.sv
rtl/mel_burst_split.sv
rtl/mel_wr.sv
dv/unit/wr/tb_wr.sv
