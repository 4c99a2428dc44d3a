rtl/mel_pkg.sv
rtl/mel_fifo.sv
rtl/mel_ram_1r1w.sv
rtl/mel_ctx_fault.sv
rtl/mel_ctx_store.sv
rtl/mel_ctx_lines.sv
rtl/mel_ctx.sv
dv/unit/ctx/tb_ctx.sv
