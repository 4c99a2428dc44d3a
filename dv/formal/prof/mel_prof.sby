[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top mel_prof_formal mel_pkg.sv mel_ram_1r1w_free.sv mel_prof.sv mel_prof_check.sv mel_prof_formal.sv
prep -top mel_prof_formal

[files]
../../../rtl/mel_pkg.sv
../../../rtl/mel_prof.sv
mel_ram_1r1w_free.sv
mel_prof_check.sv
mel_prof_formal.sv
