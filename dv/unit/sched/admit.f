rtl/mel_pkg.sv
rtl/mel_fifo.sv
rtl/mel_sched_admit.sv
dv/unit/sched/tb_sched_admit.sv
