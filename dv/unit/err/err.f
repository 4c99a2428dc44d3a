rtl/mel_pkg.sv
rtl/mel_fifo.sv
rtl/mel_err.sv
dv/unit/err/tb_err.sv
