[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -G ENTRIES=4 -G FILL_CAP=2 -G COPY_TURN=2 -G MAX_BEATS=2 --top mel_rd_formal mel_pkg.sv mel_fifo.sv mel_burst_split.sv mel_rd.sv mel_rd_track.sv mel_rd_formal.sv
prep -top mel_rd_formal
bmc: chformal -assert -remove c:a_* c:a_capped c:a_copy_turn c:a_request_reuse c:a_burst_reuse %u %u %u %d
cover: memory_map
cover: opt -fast

[files]
../../../rtl/mel_pkg.sv
../../../rtl/mel_fifo.sv
../../../rtl/mel_burst_split.sv
../../../rtl/mel_rd.sv
mel_rd_track.sv
mel_rd_formal.sv
