# the extra pass writes recip_line_slot[RecipLat], which does not exist, so both netlists are the same
# mel_norm_den is proved alone, because the fault lies there and mel_norm gives it its default
# parameters

[gold]
read_slang -D SYNTHESIS --top mel_norm_den --blackboxed-module mel_fp_add --blackboxed-module mel_fp_mul --blackboxed-module mel_fp_fma --blackboxed-module mel_norm_recip gold/mel_pkg.sv gold/mel_tables_pkg.sv gold/mel_fp_lzc.sv gold/mel_fp_pack.sv gold/mel_fp_compound_add.sv gold/mel_fp_csa.sv gold/mel_fp_slice_product.sv gold/mel_fp_product_sum.sv gold/mel_fp_add.sv gold/mel_fp_mul.sv gold/mel_fp_fma.sv gold/mel_norm_recip.sv gold/mel_norm_den.sv
prep -top mel_norm_den

[gate]
read_slang -D SYNTHESIS --top mel_norm_den --blackboxed-module mel_fp_add --blackboxed-module mel_fp_mul --blackboxed-module mel_fp_fma --blackboxed-module mel_norm_recip gate/mel_pkg.sv gate/mel_tables_pkg.sv gate/mel_fp_lzc.sv gate/mel_fp_pack.sv gate/mel_fp_compound_add.sv gate/mel_fp_csa.sv gate/mel_fp_slice_product.sv gate/mel_fp_product_sum.sv gate/mel_fp_add.sv gate/mel_fp_mul.sv gate/mel_fp_fma.sv gate/mel_norm_recip.sv gate/mel_norm_den.sv
prep -top mel_norm_den

# one partition per bus instead of one per bit
[collect *]
group tree
group u
group den_line
group group_ctrl
group recip
group recip_line_slot
group row_slot
group sum_slot
group acc_slot
group eps_slot
group eps_line
group recip_slot

[strategy sat]
use sat
depth 2
