+define+MEL_NUM_CTX=4096
+define+MEL_NUM_PAGES=8
+define+MEL_NUM_JOBS=16
+define+MEL_ASAP7_MACROS
rtl/mel_pkg.sv
rtl/mel_tables_pkg.sv
rtl/mel_fifo.sv
rtl/mel_ram_1r1w.sv
rtl/mel_ram_1p.sv
rtl/mel_rst_sync.sv
rtl/mel_fp_lzc.sv
rtl/mel_fp_pack.sv
rtl/mel_fp_compound_add.sv
rtl/mel_fp_csa.sv
rtl/mel_fp_slice_product.sv
rtl/mel_fp_product_sum.sv
rtl/mel_fp_add.sv
rtl/mel_sbuf.sv
rtl/mel_array_cell.sv
rtl/mel_array_tree.sv
rtl/mel_array.sv
rtl/mel_fmap_lane.sv
rtl/mel_fmap_fetch.sv
rtl/mel_fmap_map.sv
rtl/mel_fmap_stream.sv
rtl/mel_fmap_scale.sv
rtl/mel_fmap_v.sv
rtl/mel_fmap_prep.sv
rtl/mel_fmap.sv
rtl/mel_norm_recip.sv
rtl/mel_norm_den.sv
rtl/mel_norm_fp8.sv
rtl/mel_norm.sv
rtl/mel_csr_cq.sv
rtl/mel_csr_fetch.sv
rtl/mel_csr.sv
rtl/mel_prof.sv
rtl/mel_ctx_fault.sv
rtl/mel_ctx_store.sv
rtl/mel_ctx_lines.sv
rtl/mel_ctx.sv
rtl/mel_sched_rr.sv
rtl/mel_sched_admit.sv
rtl/mel_sched_start.sv
rtl/mel_sched_disp.sv
rtl/mel_sched_retire.sv
rtl/mel_sched_copy.sv
rtl/mel_sched_jobs.sv
rtl/mel_sched_pages.sv
rtl/mel_sched.sv
rtl/mel_burst_split.sv
rtl/mel_rd.sv
rtl/mel_wr.sv
rtl/mel_err.sv
rtl/mel_top.sv
syn/pnr/norm_shell/mel_fp_mul.sv
syn/pnr/norm_shell/mel_fp_fma.sv
