-f dv/unit/wr/wr.f
dv/formal/wr/mel_wr_track.sv
dv/formal/wr/mel_wr_sva.sv
