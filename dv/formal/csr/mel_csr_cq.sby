[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top mel_csr_cq_formal mel_pkg.sv mel_csr_cq.sv mel_csr_cq_track.sv mel_csr_cq_check.sv mel_csr_cq_formal.sv
prep -top mel_csr_cq_formal

[files]
../../../rtl/mel_pkg.sv
../../../rtl/mel_csr_cq.sv
mel_csr_cq_track.sv
mel_csr_cq_check.sv
mel_csr_cq_formal.sv
