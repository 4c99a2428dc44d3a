[tasks]
bmc

[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -G CLIENTS_ON=5'b10101 -G MAX_BEATS=1 --top mel_rd_formal mel_pkg.sv mel_fifo.sv mel_burst_split.sv mel_rd.sv mel_rd_track.sv mel_rd_formal.sv
prep -top mel_rd_formal

[files]
../../../rtl/mel_pkg.sv
../../../rtl/mel_fifo.sv
../../../rtl/mel_burst_split.sv
../../../rtl/mel_rd.sv
mel_rd_track.sv
mel_rd_formal.sv
