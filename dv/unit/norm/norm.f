rtl/mel_pkg.sv
rtl/mel_tables_pkg.sv
rtl/mel_fp_lzc.sv
rtl/mel_fp_pack.sv
rtl/mel_fp_compound_add.sv
rtl/mel_fp_csa.sv
rtl/mel_fp_slice_product.sv
rtl/mel_fp_product_sum.sv
rtl/mel_fp_mul.sv
rtl/mel_fp_add.sv
rtl/mel_fp_fma.sv
rtl/mel_ram_1r1w.sv
rtl/mel_fifo.sv
rtl/mel_norm_recip.sv
rtl/mel_norm_den.sv
rtl/mel_norm_fp8.sv
rtl/mel_norm.sv
dv/tb/mel_model_dpi.sv
dv/unit/norm/tb_norm.sv
