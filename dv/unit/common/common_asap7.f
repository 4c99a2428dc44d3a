+define+MEL_ASAP7_MACROS
-f dv/models/asap7/asap7.f
rtl/mel_fifo.sv
rtl/mel_ram_1r1w.sv
rtl/mel_ram_1p.sv
dv/unit/common/tb_common_pkg.sv
dv/unit/common/tb_mel_fifo.sv
dv/unit/common/tb_mel_ram_1r1w.sv
dv/unit/common/tb_mel_ram_1p.sv
