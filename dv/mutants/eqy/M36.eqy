# bit 32 of the mask only reaches bits above the 32 that range_mask returns

[gold]
read_slang -D SYNTHESIS --top mel_sched_start gold/mel_pkg.sv gold/mel_sched_rr.sv gold/mel_sched_start.sv
prep -top mel_sched_start

[gate]
read_slang -D SYNTHESIS --top mel_sched_start gate/mel_pkg.sv gate/mel_sched_rr.sv gate/mel_sched_start.sv
prep -top mel_sched_start

# one partition per bus instead of one per bit
[collect *]
group fields
group desc
group alloc
group start_fault_code
group start_idx

[strategy sat]
use sat
depth 2
