rtl/mel_fifo.sv
rtl/mel_ram_1r1w.sv
rtl/mel_ram_1p.sv
rtl/mel_rst_sync.sv
dv/unit/common/tb_common_pkg.sv
dv/unit/common/tb_mel_fifo.sv
dv/unit/common/tb_mel_ram_1r1w.sv
dv/unit/common/tb_mel_ram_1p.sv
dv/unit/common/tb_mel_rst_sync.sv
