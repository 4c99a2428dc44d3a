-f dv/unit/common/common.f
dv/formal/fifo/mel_fifo_sva.sv
