rtl/mel_pkg.sv
rtl/mel_fifo.sv
rtl/mel_ram_1r1w.sv
rtl/mel_sched_rr.sv
rtl/mel_sched_admit.sv
rtl/mel_sched_start.sv
rtl/mel_sched_disp.sv
rtl/mel_sched_retire.sv
rtl/mel_sched_copy.sv
rtl/mel_sched_jobs.sv
rtl/mel_sched_pages.sv
rtl/mel_sched.sv
dv/unit/sched/tb_sched.sv
dv/unit/sched/tb_sched_dp.sv
