[tasks]
bmc

[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -G CLIENTS_ON=6'b101001 --top mel_wr_formal mel_pkg.sv mel_fifo.sv mel_burst_split.sv mel_wr.sv mel_wr_track.sv mel_wr_formal.sv
prep -top mel_wr_formal

[files]
../../../rtl/mel_pkg.sv
../../../rtl/mel_fifo.sv
../../../rtl/mel_burst_split.sv
../../../rtl/mel_wr.sv
mel_wr_track.sv
mel_wr_formal.sv
