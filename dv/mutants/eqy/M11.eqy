# the extra pass writes recip_line_slot[RecipLat], which does not exist, so both netlists are the same

[gold]
read_slang -D SYNTHESIS -D MEL_NUM_PAGES=4 --top mel_norm --blackboxed-module mel_fp_add --blackboxed-module mel_fp_mul --blackboxed-module mel_fp_fma --blackboxed-module mel_norm_recip gold/mel_pkg.sv gold/mel_tables_pkg.sv gold/mel_ram_1r1w.sv gold/mel_fifo.sv gold/mel_fp_lzc.sv gold/mel_fp_pack.sv gold/mel_fp_add.sv gold/mel_fp_mul.sv gold/mel_fp_fma.sv gold/mel_norm_recip.sv gold/mel_norm_den.sv gold/mel_norm.sv
prep -top mel_norm

[gate]
read_slang -D SYNTHESIS -D MEL_NUM_PAGES=4 --top mel_norm --blackboxed-module mel_fp_add --blackboxed-module mel_fp_mul --blackboxed-module mel_fp_fma --blackboxed-module mel_norm_recip gate/mel_pkg.sv gate/mel_tables_pkg.sv gate/mel_ram_1r1w.sv gate/mel_fifo.sv gate/mel_fp_lzc.sv gate/mel_fp_pack.sv gate/mel_fp_add.sv gate/mel_fp_mul.sv gate/mel_fp_fma.sv gate/mel_norm_recip.sv gate/mel_norm_den.sv gate/mel_norm.sv
prep -top mel_norm

# one partition per bus instead of one per bit
[collect *]
group opnd_unused
group u_den.tree
group u_data_fifo.push_data
group u_data_fifo.pop_data
group data_entry
group out_data
group beat_unused
group u_readout_fifo.push_data
group u_readout_fifo.pop_data
group z_wb_data
group u
group head_sum
group u_den.den_line
group spill_unused
group u_req_fifo.pop_data
group req_entry
group u_req_fifo.push_data
group pass_unused
group zs_data
group zctrl_line
group params_unused
group u_den.recip_line_slot
group zin_q
group zin_k
group zin_a
group result
group half_beat
group u_den.group_ctrl

[strategy sat]
use sat
depth 2
