`verilator_config

// The per-level arrays of the FP datapath look like loops to Verilator when kept whole, and
// breaking them took it about 200 s per build of the whole design.
split_var -module "mel_fp_compound_add" -var "up_generate"
split_var -module "mel_fp_compound_add" -var "up_propagate"
split_var -module "mel_fp_compound_add" -var "down_generate"
split_var -module "mel_fp_compound_add" -var "down_propagate"
split_var -module "mel_fp_fma" -var "align_level"
split_var -module "mel_fp_fma" -var "normal_level"
split_var -module "mel_fp_lzc" -var "tree_zero"
split_var -module "mel_fp_lzc" -var "tree_count"
