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
rtl/mel_fmap_lane.sv
rtl/mel_fmap_fetch.sv
rtl/mel_fmap_map.sv
rtl/mel_fmap_stream.sv
rtl/mel_fmap_scale.sv
rtl/mel_fmap_v.sv
rtl/mel_fmap_prep.sv
rtl/mel_fmap.sv
dv/tb/mel_model_dpi.sv
dv/unit/fmap/tb_fmap.sv
