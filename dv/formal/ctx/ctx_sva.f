-f dv/unit/ctx/ctx.f
dv/formal/ctx/mel_ctx_track.sv
dv/formal/ctx/mel_ctx_sva.sv
