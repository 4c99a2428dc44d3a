[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 17
cover: vcd off

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -D SYNTHESIS -G CLIENTS_ON=5'b10100 -G MAX_BEATS=2 --top mel_rd_formal mel_pkg.sv mel_fifo.sv mel_burst_split.sv mel_rd.sv mel_rd_track.sv mel_rd_formal.sv
cover: read_slang -D SYNTHESIS -G CLIENTS_ON=5'b10101 -G MAX_BEATS=1 --top mel_rd_formal mel_pkg.sv mel_fifo.sv mel_burst_split.sv mel_rd.sv mel_rd_track.sv mel_rd_formal.sv
prep -top mel_rd_formal
cover: memory_map
cover: opt -fast

[files]
../../../rtl/mel_pkg.sv
../../../rtl/mel_fifo.sv
../../../rtl/mel_burst_split.sv
../../../rtl/mel_rd.sv
mel_rd_track.sv
mel_rd_formal.sv
