-f dv/unit/sched/sched.f
dv/formal/sched/mel_sched_track.sv
dv/formal/sched/mel_sched_inv.sv
dv/formal/sched/mel_sched_sva.sv
