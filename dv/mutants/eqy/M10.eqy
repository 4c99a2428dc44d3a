# the extra pass writes count[32], which does not exist, so both netlists are the same

[gold]
read_slang -D SYNTHESIS --top mel_prof --blackboxed-module mel_ram_1r1w gold/mel_pkg.sv gold/mel_ram_1r1w.sv gold/mel_prof.sv
prep -top mel_prof

[gate]
read_slang -D SYNTHESIS --top mel_prof --blackboxed-module mel_ram_1r1w gate/mel_pkg.sv gate/mel_ram_1r1w.sv gate/mel_prof.sv
prep -top mel_prof

# one partition per output bus instead of one per bit
[collect *]
group params
group status
group staging
group params_q

[strategy sat]
use sat
depth 2
