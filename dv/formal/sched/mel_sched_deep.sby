[tasks]
cover

[options]
cover: mode cover
cover: depth 40
cover: vcd off

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G JOBS=2 -G PAGES=2 -G ONE_CONTEXT=1 --top mel_sched_formal mel_pkg.sv mel_fifo.sv mel_ram_1r1w.sv mel_sched_rr.sv mel_sched_admit.sv mel_sched_start.sv mel_sched_disp.sv mel_sched_retire.sv mel_sched_copy.sv mel_sched_jobs.sv mel_sched_pages.sv mel_sched.sv mel_sched_track.sv mel_sched_inv.sv mel_sched_formal.sv
prep -top mel_sched_formal
chformal -cover -remove mel_sched_formal/c_record mel_sched_formal/c_record_order mel_sched_formal/c_entry_reused mel_sched_formal/c_page_setup mel_sched_formal/c_two_pages mel_sched_formal/c_page_reused mel_sched_formal/c_context_shared mel_sched_formal/c_context_waits mel_sched_formal/c_migrate_read mel_sched_formal/c_migrate_record mel_sched_formal/c_ahead_answer mel_sched_formal/c_rollback mel_sched_formal/c_ring_command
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
