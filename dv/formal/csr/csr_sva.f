-f dv/unit/csr/csr.f
dv/formal/csr/mel_csr_cq_track.sv
dv/formal/csr/mel_csr_cq_sva.sv
