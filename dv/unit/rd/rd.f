rtl/mel_pkg.sv
rtl/mel_fifo.sv
rtl/mel_burst_split.sv
rtl/mel_rd.sv
dv/unit/rd/tb_rd.sv
