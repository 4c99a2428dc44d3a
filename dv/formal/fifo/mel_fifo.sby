[tasks]
depth1 prove
depth3 prove
depth4 prove
depth3_cover cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
depth1: read_slang -D SYNTHESIS -G DEPTH=1 --top mel_fifo_formal mel_fifo.sv mel_fifo_formal.sv
depth3: read_slang -D SYNTHESIS -G DEPTH=3 --top mel_fifo_formal mel_fifo.sv mel_fifo_formal.sv
depth3_cover: read_slang -D SYNTHESIS -G DEPTH=3 --top mel_fifo_formal mel_fifo.sv mel_fifo_formal.sv
depth4: read_slang -D SYNTHESIS -G DEPTH=4 --top mel_fifo_formal mel_fifo.sv mel_fifo_formal.sv
prep -top mel_fifo_formal

[files]
../../../rtl/mel_fifo.sv
mel_fifo_formal.sv
