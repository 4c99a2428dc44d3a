[tasks]
prove induction
prove_small small induction
cover small

[options]
induction: mode prove
induction: depth 3
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
smtbmc yices

[script]
~small: read_slang -D SYNTHESIS --top mel_sched_formal mel_pkg.sv mel_fifo.sv mel_ram_1r1w.sv mel_sched_rr.sv mel_sched_admit.sv mel_sched_start.sv mel_sched_disp.sv mel_sched_retire.sv mel_sched_copy.sv mel_sched_jobs.sv mel_sched_pages.sv mel_sched.sv mel_sched_track.sv mel_sched_inv.sv mel_sched_formal.sv
small: read_slang -D SYNTHESIS -G JOBS=2 -G PAGES=2 --top mel_sched_formal mel_pkg.sv mel_fifo.sv mel_ram_1r1w.sv mel_sched_rr.sv mel_sched_admit.sv mel_sched_start.sv mel_sched_disp.sv mel_sched_retire.sv mel_sched_copy.sv mel_sched_jobs.sv mel_sched_pages.sv mel_sched.sv mel_sched_track.sv mel_sched_inv.sv mel_sched_formal.sv
prep -top mel_sched_formal
cover: chformal -cover -remove mel_sched_formal/c_context_handoff
memory_map
opt -fast

[files]
../../../rtl/mel_pkg.sv
../../../rtl/mel_fifo.sv
../../../rtl/mel_ram_1r1w.sv
../../../rtl/mel_sched_rr.sv
../../../rtl/mel_sched_admit.sv
../../../rtl/mel_sched_start.sv
../../../rtl/mel_sched_disp.sv
../../../rtl/mel_sched_retire.sv
../../../rtl/mel_sched_copy.sv
../../../rtl/mel_sched_jobs.sv
../../../rtl/mel_sched_pages.sv
../../../rtl/mel_sched.sv
mel_sched_track.sv
mel_sched_inv.sv
mel_sched_formal.sv
