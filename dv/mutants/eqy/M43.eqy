# the wider carry term only adds bits above the LowW + 1 bits that the step sums keep

[gold]
read_slang -D SYNTHESIS --top mel_sched_pages --blackboxed-module mel_ram_1r1w gold/mel_pkg.sv gold/mel_ram_1r1w.sv gold/mel_fifo.sv gold/mel_sched_rr.sv gold/mel_sched_pages.sv
prep -top mel_sched_pages

[gate]
read_slang -D SYNTHESIS --top mel_sched_pages --blackboxed-module mel_ram_1r1w gate/mel_pkg.sv gate/mel_ram_1r1w.sv gate/mel_fifo.sv gate/mel_sched_rr.sv gate/mel_sched_pages.sv
prep -top mel_sched_pages

# one partition per bus instead of one per bit
[collect *]
group task_push
group fill_push
group fill_req
group page_abort
group u_task.push_data
group u_task.pop_data
group u_fill.push_data
group u_fill.pop_data

[strategy sat]
use sat
depth 2
