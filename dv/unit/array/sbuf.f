rtl/mel_pkg.sv
rtl/mel_fifo.sv
rtl/mel_ram_1r1w.sv
rtl/mel_sbuf.sv
dv/unit/array/tb_sbuf.sv
