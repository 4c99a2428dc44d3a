module mel_fmap
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type task_t = mel_task_t,
    parameter type pass_t = mel_pass_t,
    parameter type opnd_t = mel_opnd_t,
    parameter type rd_req_t = mel_rd_req_t,
    parameter type rd_beat_t = mel_rd_beat_t,
    parameter type rd_done_t = mel_rd_done_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // head tasks
    input  logic                             task_valid,
    output logic                             task_ready,
    input  task_t                            task_cmd,
    input  logic             [         15:0] page_abort,
    output logic             [         15:0] opnd_ready,
    // token-input reads
    output logic                             rd_req_valid,
    input  logic                             rd_req_ready,
    output rd_req_t                          rd_req,
    input  logic                             rd_beat_valid,
    input  rd_beat_t                         rd_beat,
    input  logic                             rd_done_valid,
    input  rd_done_t                         rd_done,
    // profiles
    input  mel_prof_params_t                 prof_params  [MEL_NUM_BUFS],
    output logic                             tbl_rd_valid,
    output logic             [MEL_BUF_W-1:0] tbl_rd_buf,
    output logic             [          5:0] tbl_rd_seg,
    input  logic             [         95:0] tbl_rd_data,
    // passes and operand stream
    input  logic                             pass_start,
    input  pass_t                            pass,
    output logic                             opnd_valid,
    output opnd_t                            opnd
);

  localparam int unsigned NumPages = CFG.num_pages;
  localparam int unsigned PageW = $clog2(NumPages);
  localparam int unsigned GRing = 4;
  localparam int unsigned ScaleRing = 2;
  localparam int unsigned ScaleBeatW = 9;
  localparam int unsigned TaskCountW = MEL_TOK_W + 1;

  typedef logic [PageW-1:0] page_t;

  /* verilator lint_off UNUSEDSIGNAL */  // pages past the build, beat error and parameter fields that mel_sched and mel_norm use
  logic [15:0] abort_unused;
  rd_beat_t beat_unused;
  pass_t pass_unused;
  mel_prof_params_t params_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign abort_unused = page_abort;
  assign beat_unused  = rd_beat;
  assign pass_unused  = pass;
  typedef logic [TaskCountW-1:0] count_t;

  typedef enum logic [1:0] {
    REGION_Q = 2'd0,
    REGION_K = 2'd1,
    REGION_V = 2'd2,
    REGION_G = 2'd3
  } region_e;

  // per-page task state
  logic [NumPages-1:0] active;
  task_t task_info[NumPages];
  mel_fmap_e page_fmap[NumPages];
  mel_gate_e page_gating[NumPages];
  logic [NumPages-1:0] page_dim128;
  logic [NumPages-1:0] page_fp8;
  count_t tok_issue[NumPages];
  count_t tok_prep[NumPages];
  count_t tok_done[NumPages];
  count_t tok_passed[NumPages];
  logic [7:0] g_issue[NumPages];
  logic [GRing-1:0] g_valid[NumPages];
  logic [ScaleBeatW-1:0] scale_issue[NumPages][3];
  logic [ScaleRing-1:0] scale_valid[NumPages][3];
  logic [4:0] beat_count[NumPages][16];
  logic [1:0] slots_used[NumPages];
  logic [1:0] slots_ready[NumPages];
  logic [NumPages-1:0] slot_wr_ptr;
  logic [NumPages-1:0] slot_rd_ptr;
  logic [NumPages-1:0] table_loaded;
  logic [4:0] prep_inflight[NumPages];
  fp32_t scalar_a[NumPages][2];

  // derived per-page values
  logic [4:0] slot_count[NumPages];
  count_t slot_mask[NumPages];
  logic [2:0] row_beats[NumPages];
  logic [4:0] expected_beats[NumPages];

  for (genvar p = 0; p < NumPages; p++) begin : g_derive
    logic [4:0] g_beats;
    logic [4:0] fp8_beats;

    assign slot_count[p] = page_dim128[p] ? 5'd8 : 5'd16;
    assign slot_mask[p] = page_dim128[p] ? count_t'(7) : count_t'(15);
    assign row_beats[p] = page_dim128[p] ? 3'd4 : 3'd2;
    assign g_beats = (page_gating[p] == MEL_GATE_VECTOR) ? 5'(row_beats[p]) : 5'd0;
    assign fp8_beats = page_dim128[p] ? 5'd6 : 5'd3;
    assign expected_beats[p] = (page_fp8[p] ? fp8_beats : 5'(row_beats[p]) * 5'd3) + g_beats;
  end

  // task intake
  logic task_fire;
  page_t task_page;
  mel_prof_params_t task_params;
  logic [NumPages-1:0] page_busy;
  logic [NumPages-1:0] stream_on_page;
  logic [NumPages-1:0] stream_end;
  logic [NumPages-1:0] loading_page;
  logic [NumPages-1:0] abort;
  logic [NumPages-1:0] fetch_busy;

  assign task_page = page_t'(task_cmd.page);
  assign task_params = prof_params[task_cmd.buf_idx];
  assign params_unused = task_params;
  assign abort = page_abort[NumPages-1:0];

  for (genvar p = 0; p < NumPages; p++) begin : g_busy
    assign page_busy[p] = active[p] || fetch_busy[p] || (prep_inflight[p] != '0) ||
        stream_on_page[p] || loading_page[p];
  end

  assign task_ready = !page_busy[task_page] && !abort[task_page];
  assign task_fire  = task_valid && task_ready;

  // token-input requests
  logic g_claim_valid;
  page_t g_claim_page;
  logic [1:0] g_claim_entry;
  logic scale_claim_valid;
  page_t scale_claim_page;
  logic [1:0] scale_claim_tensor;
  logic scale_claim_entry;

  mel_fmap_fetch #(
      .NumPages(NumPages),
      .task_t(task_t),
      .rd_req_t(rd_req_t),
      .rd_done_t(rd_done_t)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .task_fire(task_fire),
      .task_page(task_page),
      .active(active),
      .abort(abort),
      .task_info(task_info),
      .page_dim128(page_dim128),
      .page_fp8(page_fp8),
      .page_gating(page_gating),
      .tok_done(tok_done),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req(rd_req),
      .rd_done_valid(rd_done_valid),
      .rd_done(rd_done),
      .tok_issue(tok_issue),
      .g_issue(g_issue),
      .scale_issue(scale_issue),
      .g_claim_valid(g_claim_valid),
      .g_claim_page(g_claim_page),
      .g_claim_entry(g_claim_entry),
      .scale_claim_valid(scale_claim_valid),
      .scale_claim_page(scale_claim_page),
      .scale_claim_tensor(scale_claim_tensor),
      .scale_claim_entry(scale_claim_entry),
      .busy(fetch_busy)
  );

  // token-input beats
  logic beat_take;
  logic scale_take;
  logic beat_live;
  page_t beat_page;
  region_e beat_region;
  logic [4:0] beat_offset;
  logic [3:0] beat_slot;

  assign beat_page = page_t'(rd_beat.dst_idx);
  assign beat_region = region_e'(rd_beat.dst_off[6:5]);
  assign beat_offset = rd_beat.dst_off[4:0];
  assign beat_live = rd_beat_valid && (rd_beat.dst == MEL_RD_TOKEN) && active[beat_page] &&
      !abort[beat_page];
  assign beat_take = beat_live && !rd_beat.dst_off[7];
  assign scale_take = beat_live && rd_beat.dst_off[7];

  always_comb begin
    if (page_fp8[beat_page] && beat_region != REGION_G) begin
      beat_slot = page_dim128[beat_page] ? {1'b0, beat_offset[3:1]} : beat_offset[3:0];
    end else begin
      beat_slot = page_dim128[beat_page] ? {1'b0, beat_offset[4:2]} : beat_offset[4:1];
    end
  end

  // token preparation
  logic load_resp_valid;
  page_t load_resp_page;
  logic [5:0] load_resp_seg;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the unit testbench
  logic prep_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic select_fire;
  page_t select_page;
  logic prep_last_step;
  page_t prep_page;
  logic [3:0] prep_tslot;
  mel_beat_t step_beat;
  logic step_exp;
  logic step_half;
  logic step_fp8;
  logic [1:0] step_quarter;
  logic step_scalar;
  logic [4:0] step_element;
  mel_fmap_e step_fmap;
  fp32_t lane_scale;
  logic table_rd_valid;
  page_t table_rd_page;
  mel_beat_t v_step_beat;
  logic v_step_valid;
  page_t v_step_page;
  logic v_step_oslot;
  logic [2:0] v_step_tile;
  logic v_step_fp8;
  fp32_t v_scale;
  logic done_valid;
  logic done_scalar;
  logic [1:0] done_bank;
  page_t done_page;
  logic done_oslot;
  logic [2:0] done_tile;
  logic done_last;

  mel_fmap_prep #(
      .NumPages(NumPages),
      .task_t  (task_t)
  ) u_prep (
      .clk(clk),
      .rst_n(rst_n),
      .active(active),
      .abort(abort),
      .task_info(task_info),
      .page_fmap(page_fmap),
      .page_gating(page_gating),
      .page_dim128(page_dim128),
      .page_fp8(page_fp8),
      .slot_mask(slot_mask),
      .expected_beats(expected_beats),
      .tok_issue(tok_issue),
      .tok_prep(tok_prep),
      .beat_count(beat_count),
      .slots_used(slots_used),
      .slot_wr_ptr(slot_wr_ptr),
      .table_loaded(table_loaded),
      .g_issue(g_issue),
      .g_valid(g_valid),
      .scale_issue(scale_issue),
      .scale_valid(scale_valid),
      .scale_claim_valid(scale_claim_valid),
      .scale_claim_page(scale_claim_page),
      .scale_claim_tensor(scale_claim_tensor),
      .scale_claim_entry(scale_claim_entry),
      .task_fire(task_fire),
      .task_page(task_page),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd_buf(tbl_rd_buf),
      .tbl_rd_seg(tbl_rd_seg),
      .load_resp_valid(load_resp_valid),
      .load_resp_page(load_resp_page),
      .load_resp_seg(load_resp_seg),
      .loading_page(loading_page),
      .select_fire(select_fire),
      .select_page(select_page),
      .prep_last_step(prep_last_step),
      .prep_page(prep_page),
      .prep_tslot(prep_tslot),
      .prep_busy(prep_busy),
      .raw_wr_en(beat_take),
      .scale_wr_en(scale_take),
      .beat_region(beat_region),
      .beat_page(beat_page),
      .beat_offset(beat_offset),
      .beat_data(rd_beat.data),
      .step_beat(step_beat),
      .step_exp(step_exp),
      .step_half(step_half),
      .step_fp8(step_fp8),
      .step_quarter(step_quarter),
      .step_scalar(step_scalar),
      .step_element(step_element),
      .step_fmap(step_fmap),
      .lane_scale(lane_scale),
      .table_rd_valid(table_rd_valid),
      .table_rd_page(table_rd_page),
      .v_step_beat(v_step_beat),
      .v_step_valid(v_step_valid),
      .v_step_page(v_step_page),
      .v_step_oslot(v_step_oslot),
      .v_step_tile(v_step_tile),
      .v_step_fp8(v_step_fp8),
      .v_scale(v_scale),
      .done_valid(done_valid),
      .done_scalar(done_scalar),
      .done_bank(done_bank),
      .done_page(done_page),
      .done_oslot(done_oslot),
      .done_tile(done_tile),
      .done_last(done_last)
  );

  // feature maps
  mel_beat_t lane_word;

  mel_fmap_map #(
      .PAGES(NumPages)
  ) u_map (
      .clk(clk),
      .step_beat(step_beat),
      .step_half(step_half),
      .step_fp8(step_fp8),
      .step_quarter(step_quarter),
      .step_scale(lane_scale),
      .step_scalar(step_scalar),
      .step_element(step_element),
      .step_exp(step_exp),
      .step_fmap(step_fmap),
      .table_wr_en(load_resp_valid),
      .table_wr_page(load_resp_page),
      .table_wr_seg(load_resp_seg),
      .table_wr_data(tbl_rd_data),
      .table_rd_valid(table_rd_valid),
      .table_rd_page(table_rd_page),
      .lane_word(lane_word)
  );

  // operand slots and stream
  logic v_wr_valid;
  logic [PageW+3:0] v_wr_addr;
  mel_beat_t v_word;
  logic done_live;
  page_t start_page;

  assign done_live  = done_valid && active[done_page];
  assign start_page = page_t'(pass.page);

  mel_fmap_v #(
      .PAGES(NumPages)
  ) u_v (
      .clk(clk),
      .rst_n(rst_n),
      .step_valid(v_step_valid),
      .step_addr({v_step_page, v_step_oslot, v_step_tile}),
      .step_fp8(v_step_fp8),
      .step_beat(v_step_beat),
      .step_scale(v_scale),
      .wr_valid(v_wr_valid),
      .wr_addr(v_wr_addr),
      .wr_data(v_word)
  );

  mel_fmap_stream #(
      .PAGES (NumPages),
      .opnd_t(opnd_t)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .lane_wr_valid(done_valid && !done_scalar),
      .lane_wr_bank(done_bank),
      .lane_wr_addr({done_page, done_oslot, done_tile}),
      .lane_wr_data(lane_word),
      .v_wr_valid(v_wr_valid),
      .v_wr_addr(v_wr_addr),
      .v_wr_data(v_word),
      .pass_start(pass_start),
      .start_page(start_page),
      .start_oslot(slot_rd_ptr[start_page]),
      .start_dim128(page_dim128[start_page]),
      .start_gating(page_gating[start_page]),
      .start_scalar(scalar_a[start_page][slot_rd_ptr[start_page]]),
      .stream_on_page(stream_on_page),
      .stream_end(stream_end),
      .opnd_valid(opnd_valid),
      .opnd(opnd)
  );

  // per-page bookkeeping

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= '0;
      page_dim128 <= '0;
      page_fp8 <= '0;
      slot_wr_ptr <= '0;
      slot_rd_ptr <= '0;
      table_loaded <= '0;
      for (int p = 0; p < NumPages; p++) begin
        task_info[p] <= '0;
        page_fmap[p] <= MEL_FMAP_IDENTITY;
        page_gating[p] <= MEL_GATE_NONE;
        tok_prep[p] <= '0;
        tok_done[p] <= '0;
        tok_passed[p] <= '0;
        g_valid[p] <= '0;
        for (int tensor = 0; tensor < 3; tensor++) scale_valid[p][tensor] <= '0;
        slots_used[p] <= '0;
        slots_ready[p] <= '0;
        prep_inflight[p] <= '0;
        for (int slot = 0; slot < 16; slot++) beat_count[p][slot] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPages; p++) begin
        logic [1:0] used_next;
        logic [1:0] ready_next;
        used_next  = slots_used[p];
        ready_next = slots_ready[p];

        // tokens in preparation
        prep_inflight[p] <= prep_inflight[p] + 5'(select_fire && select_page == page_t'(p)) -
            5'(done_valid && done_last && done_page == page_t'(p));

        // scalar gate entry claimed by a read
        if (g_claim_valid && g_claim_page == page_t'(p)) begin
          g_valid[p][g_claim_entry] <= 1'b0;
        end

        // scale entry claimed by a read
        if (scale_claim_valid && scale_claim_page == page_t'(p)) begin
          scale_valid[p][scale_claim_tensor][scale_claim_entry] <= 1'b0;
        end

        // beats landed
        if (scale_take && beat_page == page_t'(p)) begin
          scale_valid[p][beat_region][beat_offset[0]] <= 1'b1;
        end
        if (beat_take && beat_page == page_t'(p)) begin
          if (beat_region == REGION_G && page_gating[p] == MEL_GATE_SCALAR) begin
            g_valid[p][beat_offset[1:0]] <= 1'b1;
          end else begin
            beat_count[p][beat_slot] <= beat_count[p][beat_slot] + 5'd1;
          end
        end

        // token selected for preparation
        if (select_fire && select_page == page_t'(p)) begin
          tok_prep[p] <= tok_prep[p] + 1'b1;
          slot_wr_ptr[p] <= !slot_wr_ptr[p];
          used_next = used_next + 2'd1;
        end

        // raw slot read out
        if (prep_last_step && prep_page == page_t'(p)) begin
          tok_done[p] <= tok_done[p] + 1'b1;
          beat_count[p][prep_tslot] <= '0;
        end

        // operands written
        if (done_live && done_last && done_page == page_t'(p)) begin
          ready_next = ready_next + 2'd1;
        end

        // pass started and streamed
        if (pass_start && start_page == page_t'(p)) begin
          ready_next = ready_next - 2'd1;
          slot_rd_ptr[p] <= !slot_rd_ptr[p];
          tok_passed[p]  <= tok_passed[p] + 1'b1;
          if (tok_passed[p] + 1'b1 == count_t'(task_info[p].tokens)) active[p] <= 1'b0;
        end
        if (stream_end[p]) begin
          used_next = used_next - 2'd1;
        end

        slots_used[p]  <= used_next;
        slots_ready[p] <= ready_next;

        // task start
        if (task_fire && task_page == page_t'(p)) begin
          active[p] <= (task_cmd.tokens != '0);
          task_info[p] <= task_cmd;
          page_fmap[p] <= task_params.fmap;
          page_gating[p] <= task_params.gating;
          page_dim128[p] <= task_params.dim128;
          page_fp8[p] <= task_params.fp8_in;
          table_loaded[p] <= (task_params.fmap != MEL_FMAP_QUAD);
          tok_prep[p] <= '0;
          tok_done[p] <= '0;
          tok_passed[p] <= '0;
          g_valid[p] <= '0;
          for (int tensor = 0; tensor < 3; tensor++) scale_valid[p][tensor] <= '0;
          slots_used[p]  <= '0;
          slots_ready[p] <= '0;
          slot_wr_ptr[p] <= 1'b0;
          slot_rd_ptr[p] <= 1'b0;
          for (int slot = 0; slot < 16; slot++) beat_count[p][slot] <= '0;
        end

        // table complete
        if (load_resp_valid && load_resp_page == page_t'(p) && load_resp_seg == 6'd63) begin
          table_loaded[p] <= 1'b1;
        end

        // abort drops everything but the response counters
        // a stream already running on the page keeps its slot, because its last tile still
        // hands the slot back
        if (abort[p]) begin
          active[p] <= 1'b0;
          slots_used[p] <= {1'b0, stream_on_page[p] && !stream_end[p]};
          slots_ready[p] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done_live && done_scalar) begin
      scalar_a[done_page][done_oslot] <= lane_word[31:0];
    end
  end

  for (genvar p = 0; p < 16; p++) begin : g_opnd_ready
    if (p < NumPages) begin : g_page
      assign opnd_ready[p] = active[p] && (slots_ready[p] != '0) && !abort[p];
    end else begin : g_none
      assign opnd_ready[p] = 1'b0;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  a_task_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   task_valid && !task_ready |=> task_valid && $stable(
      task_cmd
  ))
  else $error("mel_fmap: task command dropped or changed before it was taken");

  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> opnd_ready[pass.page])
  else $error("mel_fmap: pass start on page %0d without operands", start_page);

  for (genvar p = 0; p < NumPages; p++) begin : g_page_checks
    a_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slots_used[p] <= 2'd2 && slots_ready[p] <= slots_used[p])
    else $error("mel_fmap: page %0d operand slot count broken", p);

    a_beat_count :
    assert property (@(posedge clk) disable iff (!rst_n)
                     beat_take && beat_page == page_t'(p) && beat_region != REGION_G |->
                     beat_count[p][beat_slot] < expected_beats[p])
    else $error("mel_fmap: page %0d token slot got too many beats", p);

    a_scale_land :
    assert property (@(posedge clk) disable iff (!rst_n)
                     scale_take && beat_page == page_t'(p) |->
                     page_fp8[p] && beat_region != REGION_G &&
                     !scale_valid[p][beat_region][beat_offset[0]])
    else $error("mel_fmap: page %0d scale beat over a held entry", p);

    a_raw_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
                     tok_done[p] <= tok_prep[p] && tok_prep[p] <= tok_issue[p] &&
                     tok_issue[p] - tok_done[p] <= count_t'(slot_count[p]))
    else $error("mel_fmap: page %0d token counters out of order", p);
  end
`endif

endmodule
