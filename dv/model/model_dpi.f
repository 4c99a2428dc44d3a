dv/tb/mel_model_dpi.sv
dv/model/tb_model_dpi.sv
