Mutants
=======

The table is printed by ``dv/mutants/draw.py --rst`` from ``dv/mutants/mutants.tsv``. ``make mutants`` applies each row to a copy of the RTL and runs the named test. A row counts as caught only when that test fails, and a build error or a wall-clock time-out never counts. Rows M02, M10 and M11 are proved equivalent by the eqy scripts in ``dv/mutants/eqy`` (M02 at 16 jobs only), and rows M07 and M22 are waived, with the reasons kept in ``dv/mutants/equivalent.tsv`` and ``dv/mutants/waivers.tsv``. The last run caught 25 rows, proved 3 and waived 2.

Every row below is a fault planted on purpose in a copy of the RTL, to show that the
named test fails when that line is wrong. None of them is a change to the design.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Line
     - Class
     - Original
     - Fault
     - Test
   * - M01
     - mel_wr
     - rtl/mel_wr.sv:403
     - control
     - ``if (!rst_n) begin``
     - ``if (!(!rst_n)) begin``
     - wr_random_1
   * - M02
     - mel_ctx
     - rtl/mel_ctx.sv:512
     - control
     - ``wait_ptr <= (wait_job == job_t'(Jobs - 1)) ? '0 : wait_job + 1'b1;``
     - ``wait_ptr <= (wait_job == job_t'(Jobs + 1)) ? '0 : wait_job + 1'b1;``
     - ctx_random_1
   * - M03
     - mel_csr
     - rtl/mel_csr_fetch.sv:219
     - control
     - ``&& job_ring[done_job] == 2'(n);``
     - ``|| job_ring[done_job] == 2'(n);``
     - csr_traffic_1
   * - M04
     - mel_ctx
     - rtl/mel_ctx.sv:218
     - control
     - ``tag_hit[line] = (line_state[line] != LINE_INVALID) && (line_tag[line] == lookup.ctx);``
     - ``tag_hit[line] = (line_state[line] != LINE_INVALID) || (line_tag[line] == lookup.ctx);``
     - ctx_directed
   * - M05
     - mel_sched
     - rtl/mel_sched_copy.sv:83
     - control
     - ``assign copy_valid      = owner_valid_q && todo_q != '0 && !owner_stop;``
     - ``assign copy_valid      = owner_valid_q && todo_q != '0;``
     - sched_migrate_stop
   * - M06
     - mel_rd
     - rtl/mel_rd.sv:182
     - control
     - ``if (request_alloc && !request_recycled) begin``
     - ``if (request_alloc || !request_recycled) begin``
     - rd_random_1
   * - M07
     - mel_fmap
     - rtl/mel_fmap.sv:227
     - control
     - ``load_resp_valid <= 1'b0;``
     - ``load_resp_valid <= 1'b1;``
     - fmap_basic
   * - M08
     - mel_wr
     - rtl/mel_wr.sv:398
     - control
     - ``assign b_fire   = b_valid && b_ready;``
     - ``assign b_fire   = b_valid || b_ready;``
     - wr_random_1
   * - M09
     - mel_fmap
     - rtl/mel_fmap.sv:363
     - control
     - ``if (prep_v_busy) begin``
     - ``if (!(prep_v_busy)) begin``
     - fmap_basic
   * - M10
     - mel_prof
     - rtl/mel_prof.sv:156
     - control
     - ``for (int b = 0; b < Bufs; b++) begin``
     - ``for (int b = 0; b <= Bufs; b++) begin``
     - prof_random_1
   * - M11
     - mel_norm
     - rtl/mel_norm_den.sv:179
     - control
     - ``for (int stage = 1; stage < RecipLat; stage++)``
     - ``for (int stage = 1; stage <= RecipLat; stage++)``
     - norm_random_1
   * - M12
     - mel_rd
     - rtl/mel_rd.sv:151
     - control
     - ``.pop_ready (request_alloc && request_recycled),``
     - ``.pop_ready (request_alloc || request_recycled),``
     - rd_serial
   * - M13
     - mel_fmap
     - rtl/mel_fmap_stream.sv:111
     - control
     - ``if (stream_busy) begin``
     - ``if (!(stream_busy)) begin``
     - fmap_basic
   * - M14
     - mel_rd
     - rtl/mel_rd.sv:213
     - control
     - ``assign to_boundary = burst_beats_t'(MEL_MAX_BURST) - burst_beats_t'(split[c].addr[PageBitsW-1:LineW]);``
     - ``assign to_boundary = burst_beats_t'(MEL_MAX_BURST) - burst_beats_t'(split[c].addr[PageBitsW-2:LineW]);``
     - rd_random_1
   * - M15
     - mel_norm
     - rtl/mel_norm.sv:208
     - control
     - ``zin_ctrl.first <= (opnd.row_tile == '0);``
     - ``zin_ctrl.first <= (opnd.row_tile != '0);``
     - norm_basic
   * - M16
     - mel_rd
     - rtl/mel_rd.sv:390
     - data
     - ``id_pop[i]  = r_pop && (r.id == MEL_AXI_ID_W'(i));``
     - ``id_pop[i]  = r_pop || (r.id == MEL_AXI_ID_W'(i));``
     - rd_random_1
   * - M17
     - mel_fmap
     - rtl/mel_fmap_lane.sv:149
     - data
     - ``assign at_add_elu_positive = early_elu_positive[MEL_FP_ADD_LAT-1];``
     - ``assign at_add_elu_positive = early_elu_positive[MEL_FP_ADD_LAT-2];``
     - fmap_maps_1
   * - M18
     - mel_fp
     - rtl/mel_fp_fma.sv:123
     - data
     - ``s2_addend_mantissa <= {1'b1, s1_addend_fraction, 24'd0};``
     - ``s2_addend_mantissa <= {1'b0, s1_addend_fraction, 24'd0};``
     - fp_random_1
   * - M19
     - mel_err
     - rtl/mel_err.sv:182
     - data
     - ``assign write_fire    = rec_fire && !drop;``
     - ``assign write_fire    = rec_fire;``
     - err_drop
   * - M20
     - mel_fp
     - rtl/mel_fp_add.sv:52
     - data
     - ``assign difference_ab = a_magnitude[30:23] - b_magnitude[30:23];``
     - ``assign difference_ab = a_magnitude[30:23] + b_magnitude[30:23];``
     - fp_random_1
   * - M21
     - mel_wr
     - rtl/mel_wr.sv:455
     - data
     - ``for (int unsigned j = 0; j < Jobs; j++) begin``
     - ``for (int unsigned j = 0; j <= Jobs; j++) begin``
     - wr_random_1
   * - M22
     - mel_sched
     - rtl/mel_sched_jobs.sv:246
     - data
     - ``.DEPTH(2)``
     - ``.DEPTH(3)``
     - sched_multi_1
   * - M23
     - mel_array
     - rtl/mel_array.sv:147
     - data
     - ``for (int stage = 2; stage < Depth; stage++) begin``
     - ``for (int stage = 3; stage < Depth; stage++) begin``
     - array_d128
   * - M24
     - mel_fmap
     - rtl/mel_fmap_fetch.sv:116
     - data
     - ``assign want_g[p] = active[p] && (page_gating[p] == MEL_GATE_SCALAR) && !abort[p] &&``
     - ``assign want_g[p] = active[p] || (page_gating[p] == MEL_GATE_SCALAR) && !abort[p] &&``
     - fmap_maps_1
   * - M25
     - mel_csr
     - rtl/mel_csr_fetch.sv:181
     - data
     - ``search_start = new_round ? last_pick + 2'd1 : last_pick;``
     - ``search_start = new_round ? last_pick - 2'd1 : last_pick;``
     - csr_wrr_order
   * - M26
     - mel_fp
     - rtl/mel_fp_fma.sv:119
     - data
     - ``s2_product_mantissa <= product[47] ? product : {product[46:0], 1'b0};``
     - ``s2_product_mantissa <= product[47] ? product : {product[46:0], 1'b1};``
     - fp_random_1
   * - M27
     - mel_fmap
     - rtl/mel_fmap_lane.sv:365
     - data
     - ``late_n[0] <= s3_n;``
     - ``late_n[1] <= s3_n;``
     - fmap_maps_1
   * - M28
     - mel_array
     - rtl/mel_array.sv:202
     - data
     - ``q_delay[0] <= cell_q;``
     - ``q_delay[1] <= cell_q;``
     - array_d128
   * - M29
     - mel_fmap
     - rtl/mel_fmap_lane.sv:58
     - data
     - ``if (x[30:23] < 8'd125) begin``
     - ``if (!(x[30:23] < 8'd125)) begin``
     - fmap_maps_1
   * - M30
     - mel_fmap
     - rtl/mel_fmap_lane.sv:69
     - data
     - ``segment = 6'(7'd32 + 7'(quarter_floor));``
     - ``segment = 6'(7'd32 - 7'(quarter_floor));``
     - fmap_maps_1
