# the extra pass writes recip_line_slot[RecipLat], which does not exist, so both netlists are the same

[gold]
read_slang -D SYNTHESIS -D MEL_NUM_PAGES=4 --top mel_norm --blackboxed-module mel_fp_add --blackboxed-module mel_fp_mul --blackboxed-module mel_fp_fma --blackboxed-module mel_norm_recip gold/mel_pkg.sv gold/mel_tables_pkg.sv gold/mel_ram_1r1w.sv gold/mel_fifo.sv gold/mel_fp_lzc.sv gold/mel_fp_pack.sv gold/mel_fp_compound_add.sv gold/mel_fp_csa.sv gold/mel_fp_slice_product.sv gold/mel_fp_product_sum.sv gold/mel_fp_add.sv gold/mel_fp_mul.sv gold/mel_fp_fma.sv gold/mel_norm_recip.sv gold/mel_norm_den.sv gold/mel_norm.sv
prep -top mel_norm

[gate]
read_slang -D SYNTHESIS -D MEL_NUM_PAGES=4 --top mel_norm --blackboxed-module mel_fp_add --blackboxed-module mel_fp_mul --blackboxed-module mel_fp_fma --blackboxed-module mel_norm_recip gate/mel_pkg.sv gate/mel_tables_pkg.sv gate/mel_ram_1r1w.sv gate/mel_fifo.sv gate/mel_fp_lzc.sv gate/mel_fp_pack.sv gate/mel_fp_compound_add.sv gate/mel_fp_csa.sv gate/mel_fp_slice_product.sv gate/mel_fp_product_sum.sv gate/mel_fp_add.sv gate/mel_fp_mul.sv gate/mel_fp_fma.sv gate/mel_norm_recip.sv gate/mel_norm_den.sv gate/mel_norm.sv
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
group u_readout_fifo.g_ram.ram_data
group u_readout_fifo.g_ram.bypass_data
group u_readout_fifo.g_ram.u_ram.wr_data
group u_readout_fifo.g_ram.u_ram.rd_data
group u_den.u
group readout_head
group z_rd_data
group scale_sum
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

# slot, count and page vectors, which the run would otherwise split into single bits
[collect *]
group u_den.recip
group z_old
group zin_ctrl
group start_params
group setup_unused
group readout_count
group u_readout_fifo.g_ram.u_ram.wr_addr
group u_readout_fifo.g_ram.u_ram.rd_addr
group zs_req
group spill_done_page
group scale_slot
group z_wb_row
group z_rd_row
group u_den.sum_slot
group u_den.row_slot
group u_den.recip_slot
group u_den.eps_slot
group u_den.acc_slot
group sum_slot
group stream_slot
group start_slot
group req_count
group recip_slot
group out_slot
group done_slot
group data_count
group at_round_slot
group z_wb_page
group z_rd_page
group setup_page
group norm_done_page
group fill_page

[strategy sat]
use sat
depth 2
