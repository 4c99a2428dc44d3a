rtl/mel_pkg.sv
rtl/mel_fifo.sv
rtl/mel_csr_fetch.sv
rtl/mel_csr_cq.sv
rtl/mel_csr.sv
dv/unit/csr/tb_csr.sv
