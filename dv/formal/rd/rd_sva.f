-f dv/unit/rd/rd.f
dv/formal/rd/mel_rd_track.sv
dv/formal/rd/mel_rd_sva.sv
