[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 17

[engines]
bmc: abc bmc3

[script]
read_slang -D SYNTHESIS --top mel_ctx_formal mel_pkg.sv mel_fifo.sv mel_ram_1r1w.sv mel_ctx_fault.sv mel_ctx_store.sv mel_ctx_lines.sv mel_ctx.sv mel_ctx_track.sv mel_ctx_formal.sv
prep -top mel_ctx_formal

[files]
../../../rtl/mel_pkg.sv
../../../rtl/mel_fifo.sv
../../../rtl/mel_ram_1r1w.sv
../../../rtl/mel_ctx_fault.sv
../../../rtl/mel_ctx_store.sv
../../../rtl/mel_ctx_lines.sv
../../../rtl/mel_ctx.sv
mel_ctx_track.sv
mel_ctx_formal.sv
