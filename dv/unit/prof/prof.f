rtl/mel_pkg.sv
rtl/mel_ram_1r1w.sv
rtl/mel_prof.sv
dv/unit/prof/tb_prof.sv
