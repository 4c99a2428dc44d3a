rtl/mel_pkg.sv
rtl/mel_fp_lzc.sv
rtl/mel_fp_pack.sv
rtl/mel_fp_compound_add.sv
rtl/mel_fp_csa.sv
rtl/mel_fp_slice_product.sv
rtl/mel_fp_product_sum.sv
rtl/mel_fp_mul.sv
rtl/mel_fp_add.sv
rtl/mel_fp_fma.sv
dv/tb/mel_model_dpi.sv
dv/unit/fp/tb_fp.sv
