[tasks]
bmc

[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS --top mel_wr_formal mel_pkg.sv mel_fifo.sv mel_burst_split.sv mel_wr.sv mel_wr_track.sv mel_wr_formal.sv
prep -top mel_wr_formal

[files]
../../../rtl/mel_pkg.sv
../../../rtl/mel_fifo.sv
../../../rtl/mel_burst_split.sv
../../../rtl/mel_wr.sv
mel_wr_track.sv
mel_wr_formal.sv
