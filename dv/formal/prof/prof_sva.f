-f dv/unit/prof/prof.f
dv/formal/prof/mel_prof_sva.sv
