# the extra pass tests area[MEL_AREA_W], which does not exist, so it never adds a term

[gold]
read_slang -D SYNTHESIS --top mel_sched_copy --blackboxed-module mel_ram_1r1w gold/mel_pkg.sv gold/mel_fifo.sv gold/mel_ram_1r1w.sv gold/mel_sched_rr.sv gold/mel_sched_copy.sv
prep -top mel_sched_copy

[gate]
read_slang -D SYNTHESIS --top mel_sched_copy --blackboxed-module mel_ram_1r1w gate/mel_pkg.sv gate/mel_fifo.sv gate/mel_ram_1r1w.sv gate/mel_sched_rr.sv gate/mel_sched_copy.sv
prep -top mel_sched_copy

# one partition per bus instead of one per bit
[collect *]
group out_push
group copy_wr_data
group copy_rd_req
group copy_wr_req
group u_out.push_data
group u_out.pop_data

[strategy sat]
use sat
depth 2
