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
  localparam int unsigned RegionBeats = 32;
  localparam int unsigned RawDepth = NumPages * RegionBeats;
  localparam int unsigned RawAddrW = $clog2(RawDepth);
  localparam int unsigned GRing = 4;
  localparam int unsigned ScaleRing = 2;
  localparam int unsigned ScaleBeatW = 9;
  localparam int unsigned InputLat = MEL_FP_MUL_LAT + 1;
  localparam int unsigned LaneLat = InputLat + 17;
  localparam int unsigned PrepLat = LaneLat + 2;
  localparam int unsigned TableLoadAt = InputLat + 5;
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

  localparam int unsigned TensorQ = 0;
  localparam int unsigned TensorK = 1;
  localparam int unsigned TensorV = 2;

  typedef enum logic [1:0] {
    DEST_Q,
    DEST_K,
    DEST_A,
    DEST_SCALAR
  } dest_e;

  localparam logic [1:0] PHASE_Q = 2'd0;
  localparam logic [1:0] PHASE_K = 2'd1;
  localparam logic [1:0] PHASE_G = 2'd2;
  localparam logic [1:0] PHASE_SCALAR = 2'd3;

  typedef struct packed {
    logic       valid;
    dest_e      dest;
    page_t      page;
    logic       oslot;
    logic [2:0] tile;
    logic       last;
  } prep_ctrl_t;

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

  function automatic logic [7:0] g_beat_of(input logic [4:0] g_half_offset, input count_t token);
    return 8'((count_t'(g_half_offset) + token) >> 5);
  endfunction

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

  // quadratic table load
  logic load_valid;
  page_t load_page;
  logic [5:0] load_seg;
  logic load_resp_valid;
  page_t load_resp_page;
  logic [5:0] load_resp_seg;
  logic [NumPages-1:0] want_load;
  page_t want_load_page;
  logic want_load_any;

  for (genvar p = 0; p < NumPages; p++) begin : g_want_load
    assign want_load[p] = active[p] && !table_loaded[p] && !abort[p] && !loading_page[p];
  end

  always_comb begin
    want_load_any  = 1'b0;
    want_load_page = '0;
    for (int p = NumPages - 1; p >= 0; p--) begin
      if (want_load[p]) begin
        want_load_any  = 1'b1;
        want_load_page = page_t'(p);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load_page <= '0;
      load_seg <= '0;
      load_resp_valid <= 1'b0;
      load_resp_page <= '0;
      load_resp_seg <= '0;
    end else begin
      load_resp_valid <= load_valid;
      load_resp_page  <= load_page;
      load_resp_seg   <= load_seg;
      if (load_valid) begin
        load_seg <= load_seg + 6'd1;
        if (load_seg == 6'd63) load_valid <= 1'b0;
      end else if (want_load_any) begin
        load_valid <= 1'b1;
        load_page  <= want_load_page;
        load_seg   <= '0;
      end
    end
  end

  assign tbl_rd_valid = load_valid;
  assign tbl_rd_buf   = task_info[load_page].buf_idx;
  assign tbl_rd_seg   = load_seg;

  for (genvar p = 0; p < NumPages; p++) begin : g_loading
    assign loading_page[p] = (load_valid && load_page == page_t'(p)) ||
        (load_resp_valid && load_resp_page == page_t'(p));
  end


  // raw input buffer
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

  logic [3:0] raw_rd_en;
  logic [RawAddrW-1:0] raw_rd_addr[4];
  mel_beat_t raw_rd_data[4];

  for (genvar region = 0; region < 4; region++) begin : g_raw
    mel_ram_1r1w #(
        .WIDTH(MEL_AXI_DATA_W),
        .DEPTH(RawDepth)
    ) u_raw (
        .clk(clk),
        .wr_en(beat_take && beat_region == region_e'(region)),
        .wr_addr({beat_page, beat_offset}),
        .wr_data(rd_beat.data),
        .rd_en(raw_rd_en[region]),
        .rd_addr(raw_rd_addr[region]),
        .rd_data(raw_rd_data[region])
    );
  end

  // preparation sequencer
  logic prep_busy;
  page_t prep_page;
  logic [3:0] prep_tslot;
  logic prep_oslot;
  logic [2:0] prep_last_tile;
  logic [1:0] prep_phase;
  logic [2:0] prep_tile;
  logic prep_v_busy;
  logic [2:0] prep_v_tile;
  mel_gate_e prep_gating;
  mel_fmap_e prep_fmap;
  logic prep_dim128;
  logic prep_fp8;
  logic prep_scale_entry[3];
  logic [3:0] prep_scale_word[3];
  logic [1:0] prep_g_entry;
  logic [4:0] prep_g_element;
  logic prep_last_step;
  logic prep_tile_end;
  logic [NumPages-1:0] prep_eligible;
  logic select_valid;
  page_t select_page;
  logic [PageW-1:0] prep_rr;
  logic select_fire;

  count_t scale_position[NumPages][3];

  for (genvar p = 0; p < NumPages; p++) begin : g_eligible
    logic [3:0] tslot;
    logic g_ready;
    logic [7:0] g_beat;
    logic [2:0] scale_ready;

    assign tslot = 4'(tok_prep[p] & slot_mask[p]);
    assign g_beat = g_beat_of(task_info[p].g_addr[5:1], tok_prep[p]);
    assign g_ready = (page_gating[p] != MEL_GATE_SCALAR) ||
        ((g_beat < g_issue[p]) && g_valid[p][g_beat[1:0]]);

    // word of the token in the scale beats of each tensor
    assign scale_position[p][TensorQ] = count_t'(task_info[p].q_scale[5:2]) + tok_prep[p];
    assign scale_position[p][TensorK] = count_t'(task_info[p].k_scale[5:2]) + tok_prep[p];
    assign scale_position[p][TensorV] = count_t'(task_info[p].v_scale[5:2]) + tok_prep[p];

    for (genvar tensor = 0; tensor < 3; tensor++) begin : g_scale
      assign scale_ready[tensor] = !page_fp8[p] ||
          ((scale_position[p][tensor] >> 4) < count_t'(scale_issue[p][tensor]) &&
           scale_valid[p][tensor][scale_position[p][tensor][4]]);
    end

    assign prep_eligible[p] = active[p] && !abort[p] && (tok_prep[p] < tok_issue[p]) &&
        (beat_count[p][tslot] == expected_beats[p]) && g_ready && (scale_ready == 3'b111) &&
        (slots_used[p] != 2'd2) && ((page_fmap[p] != MEL_FMAP_QUAD) || table_loaded[p]);
  end

  always_comb begin
    select_valid = 1'b0;
    select_page  = '0;
    for (int step = NumPages; step >= 1; step--) begin
      page_t candidate;
      int    position;
      position  = int'(prep_rr) + step;
      candidate = page_t'(position >= NumPages ? position - NumPages : position);
      if (prep_eligible[candidate]) begin
        select_valid = 1'b1;
        select_page  = candidate;
      end
    end
  end

  assign prep_tile_end = (prep_tile == prep_last_tile);
  assign prep_last_step = prep_busy && ((prep_phase == PHASE_SCALAR) || prep_tile_end &&
      ((prep_phase == PHASE_G) || (prep_phase == PHASE_K && prep_gating == MEL_GATE_NONE)));
  assign select_fire = select_valid && (!prep_busy || prep_last_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_busy <= 1'b0;
      prep_page <= '0;
      prep_tslot <= '0;
      prep_oslot <= 1'b0;
      prep_last_tile <= '0;
      prep_phase <= '0;
      prep_tile <= '0;
      prep_v_busy <= 1'b0;
      prep_v_tile <= '0;
      prep_gating <= MEL_GATE_NONE;
      prep_fmap <= MEL_FMAP_IDENTITY;
      prep_dim128 <= 1'b0;
      prep_fp8 <= 1'b0;
      for (int tensor = 0; tensor < 3; tensor++) begin
        prep_scale_entry[tensor] <= 1'b0;
        prep_scale_word[tensor]  <= '0;
      end
      prep_g_entry <= '0;
      prep_g_element <= '0;
      prep_rr <= '0;
    end else begin
      if (prep_v_busy) begin
        prep_v_tile <= prep_v_tile + 3'd1;
        if (prep_v_tile == prep_last_tile) prep_v_busy <= 1'b0;
      end
      if (prep_last_step) begin
        prep_busy <= 1'b0;
      end else if (prep_busy && prep_tile_end) begin
        prep_tile <= '0;
        prep_phase <= (prep_phase == PHASE_K && prep_gating == MEL_GATE_SCALAR) ?
            PHASE_SCALAR : prep_phase + 2'd1;
      end else if (prep_busy) begin
        prep_tile <= prep_tile + 3'd1;
      end
      if (select_fire) begin
        prep_busy <= 1'b1;
        prep_v_busy <= 1'b1;
        prep_v_tile <= '0;
        prep_rr <= select_page;
        prep_page <= select_page;
        prep_tslot <= 4'(tok_prep[select_page] & slot_mask[select_page]);
        prep_oslot <= slot_wr_ptr[select_page];
        prep_last_tile <= page_dim128[select_page] ? 3'd7 : 3'd3;
        prep_phase <= PHASE_Q;
        prep_tile <= '0;
        prep_gating <= page_gating[select_page];
        prep_fmap <= page_fmap[select_page];
        prep_dim128 <= page_dim128[select_page];
        prep_fp8 <= page_fp8[select_page];
        for (int tensor = 0; tensor < 3; tensor++) begin
          prep_scale_entry[tensor] <= scale_position[select_page][tensor][4];
          prep_scale_word[tensor]  <= scale_position[select_page][tensor][3:0];
        end
        prep_g_entry <= g_beat_of(task_info[select_page].g_addr[5:1], tok_prep[select_page]) [1:0];
        prep_g_element <= 5'(count_t'(task_info[select_page].g_addr[5:1]) + tok_prep[select_page]);
      end
    end
  end

  // raw reads for the lanes and the v path
  logic [4:0] prep_row_base;
  logic [4:0] prep_fp8_base;
  logic [4:0] prep_beat;
  logic [4:0] prep_v_beat;
  logic [1:0] prep_region;
  logic prep_lane_entry;
  logic [3:0] prep_lane_word;
  logic prep_fp8_step;

  assign prep_region = (prep_phase == PHASE_Q) ? REGION_Q : (prep_phase == PHASE_K) ? REGION_K :
      REGION_G;
  assign prep_lane_entry = (prep_phase == PHASE_K) ? prep_scale_entry[TensorK] :
      prep_scale_entry[TensorQ];
  assign prep_lane_word = (prep_phase == PHASE_K) ? prep_scale_word[TensorK] :
      prep_scale_word[TensorQ];
  assign prep_fp8_step = prep_fp8 && (prep_phase == PHASE_Q || prep_phase == PHASE_K);

  // e4m3 rows take one beat a slot at d = 64 and two at d = 128, with four tiles a beat
  assign prep_row_base = prep_dim128 ? {prep_tslot[2:0], 2'd0} : {prep_tslot, 1'b0};
  assign prep_fp8_base = prep_dim128 ? {1'b0, prep_tslot[2:0], 1'b0} : {1'b0, prep_tslot};
  assign prep_beat = prep_fp8_step ? prep_fp8_base + 5'(prep_tile[2]) :
      prep_row_base + 5'(prep_tile >> 1);
  assign prep_v_beat = prep_fp8 ? prep_fp8_base + 5'(prep_v_tile[2]) :
      prep_row_base + 5'(prep_v_tile >> 1);

  always_comb begin
    raw_rd_en = '0;
    for (int region = 0; region < 4; region++) raw_rd_addr[region] = '0;
    if (prep_busy) begin
      raw_rd_en[prep_region] = 1'b1;
      raw_rd_addr[prep_region] = (prep_phase == PHASE_SCALAR) ? {prep_page, 3'd0, prep_g_entry} :
          {prep_page, prep_beat};
    end
    if (prep_v_busy) begin
      raw_rd_en[REGION_V]   = 1'b1;
      raw_rd_addr[REGION_V] = {prep_page, prep_v_beat};
    end
  end

  // row scales, read beside the rows
  logic  scale_lane_rd;
  logic  scale_v_rd;
  fp32_t lane_scale;
  fp32_t v_scale;

  assign scale_lane_rd = prep_busy && prep_fp8_step;
  assign scale_v_rd = prep_v_busy && prep_fp8;

  mel_fmap_scale #(
      .PAGES(NumPages),
      .RING (ScaleRing)
  ) u_scale (
      .clk(clk),
      .wr_en(scale_take),
      .wr_tensor(beat_region),
      .wr_page(beat_page),
      .wr_entry(beat_offset[0]),
      .wr_data(rd_beat.data),
      .lane_rd_en(scale_lane_rd),
      .lane_rd_k(prep_phase == PHASE_K),
      .lane_rd_page(prep_page),
      .lane_rd_entry(prep_lane_entry),
      .lane_rd_word(prep_lane_word),
      .v_rd_en(scale_v_rd),
      .v_rd_page(prep_page),
      .v_rd_entry(prep_scale_entry[TensorV]),
      .v_rd_word(prep_scale_word[TensorV]),
      .lane_scale(lane_scale),
      .v_scale(v_scale)
  );

  // step pipeline
  prep_ctrl_t ctrl_pipe[PrepLat];
  logic [1:0] step_region;
  logic step_half;
  logic step_fp8;
  logic [1:0] step_quarter;
  logic step_scalar;
  logic [4:0] step_element;
  mel_fmap_e step_fmap;
  logic v_step_valid;
  page_t v_step_page;
  logic v_step_oslot;
  logic [2:0] v_step_tile;
  logic v_step_fp8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < PrepLat; stage++) ctrl_pipe[stage] <= '0;
      v_step_valid <= 1'b0;
    end else begin
      ctrl_pipe[0].valid <= prep_busy;
      ctrl_pipe[0].dest  <= (prep_phase == PHASE_SCALAR) ? DEST_SCALAR : dest_e'(prep_phase);
      ctrl_pipe[0].page  <= prep_page;
      ctrl_pipe[0].oslot <= prep_oslot;
      ctrl_pipe[0].tile  <= prep_tile;
      ctrl_pipe[0].last  <= prep_last_step;
      for (int stage = 1; stage < PrepLat; stage++) ctrl_pipe[stage] <= ctrl_pipe[stage-1];
      v_step_valid <= prep_v_busy;
    end
  end

  always_ff @(posedge clk) begin
    step_region <= prep_region;
    step_half <= prep_tile[0];
    step_fp8 <= prep_fp8_step;
    step_quarter <= prep_tile[1:0];
    step_scalar <= (prep_phase == PHASE_SCALAR);
    step_element <= prep_g_element;
    step_fmap <= prep_fmap;
    v_step_page <= prep_page;
    v_step_oslot <= prep_oslot;
    v_step_tile <= prep_v_tile;
    v_step_fp8 <= prep_fp8;
  end

  // feature maps
  mel_beat_t lane_word;

  mel_fmap_map #(
      .PAGES(NumPages)
  ) u_map (
      .clk(clk),
      .step_beat(raw_rd_data[step_region]),
      .step_half(step_half),
      .step_fp8(step_fp8),
      .step_quarter(step_quarter),
      .step_scale(lane_scale),
      .step_scalar(step_scalar),
      .step_element(step_element),
      .step_exp(step_region == REGION_G),
      .step_fmap(step_fmap),
      .table_wr_en(load_resp_valid),
      .table_wr_page(load_resp_page),
      .table_wr_seg(load_resp_seg),
      .table_wr_data(tbl_rd_data),
      .table_rd_valid(ctrl_pipe[TableLoadAt].valid),
      .table_rd_page(ctrl_pipe[TableLoadAt].page),
      .lane_word(lane_word)
  );

  // operand slots and stream
  prep_ctrl_t done_ctrl;
  logic v_wr_valid;
  logic [PageW+3:0] v_wr_addr;
  mel_beat_t v_word;
  logic done_live;
  page_t start_page;

  assign done_ctrl  = ctrl_pipe[PrepLat-1];
  assign done_live  = done_ctrl.valid && active[done_ctrl.page];
  assign start_page = page_t'(pass.page);

  mel_fmap_v #(
      .PAGES(NumPages)
  ) u_v (
      .clk(clk),
      .rst_n(rst_n),
      .step_valid(v_step_valid),
      .step_addr({v_step_page, v_step_oslot, v_step_tile}),
      .step_fp8(v_step_fp8),
      .step_beat(raw_rd_data[REGION_V]),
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
      .lane_wr_valid(done_ctrl.valid && done_ctrl.dest != DEST_SCALAR),
      .lane_wr_bank(done_ctrl.dest),
      .lane_wr_addr({done_ctrl.page, done_ctrl.oslot, done_ctrl.tile}),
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
            5'(done_ctrl.valid && done_ctrl.last && done_ctrl.page == page_t'(p));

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
        if (done_live && done_ctrl.last && done_ctrl.page == page_t'(p)) begin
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
    if (done_live && done_ctrl.dest == DEST_SCALAR) begin
      scalar_a[done_ctrl.page][done_ctrl.oslot] <= lane_word[31:0];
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

  a_tbl_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   task_fire |-> !(load_valid && load_page == task_page))
  else $error("mel_fmap: task start on a page whose table is loading");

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

  // beat held by each scale entry, as the read that filled it was claimed
  logic [ScaleBeatW-1:0] scale_tag[NumPages][3][ScaleRing];
  logic [ScaleBeatW-1:0] prep_scale_beat[3];
  logic [1:0] prep_tensor;

  assign prep_tensor = (prep_phase == PHASE_K) ? 2'(TensorK) : 2'(TensorQ);

  always_ff @(posedge clk) begin
    if (scale_claim_valid) begin
      scale_tag[scale_claim_page][scale_claim_tensor][scale_claim_entry] <=
          scale_issue[scale_claim_page][scale_claim_tensor];
    end
    if (select_fire) begin
      for (int tensor = 0; tensor < 3; tensor++) begin
        prep_scale_beat[tensor] <= ScaleBeatW'(scale_position[select_page][tensor] >> 4);
      end
    end
  end

  for (genvar tensor = 0; tensor < 3; tensor++) begin : g_scale_checks
    a_scale_first :
    assert property (@(posedge clk) disable iff (!rst_n)
                     select_fire && page_fp8[select_page] |->
                     scale_valid[select_page][tensor][scale_position[select_page][tensor][4]] &&
                     scale_tag[select_page][tensor][scale_position[select_page][tensor][4]] ==
                     ScaleBeatW'(scale_position[select_page][tensor] >> 4))
    else $error("mel_fmap: e4m3 token on page %0d taken before its scale", select_page);
  end

  a_scale_lane_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scale_lane_rd |->
                   scale_valid[prep_page][prep_tensor][prep_lane_entry] &&
                   scale_tag[prep_page][prep_tensor][prep_lane_entry] ==
                   prep_scale_beat[prep_tensor])
  else $error("mel_fmap: q or k scale of page %0d read from an entry not held", prep_page);

  a_scale_v_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scale_v_rd |->
                   scale_valid[prep_page][TensorV][prep_scale_entry[TensorV]] &&
                   scale_tag[prep_page][TensorV][prep_scale_entry[TensorV]] ==
                   prep_scale_beat[TensorV])
  else $error("mel_fmap: v scale of page %0d read from an entry not held", prep_page);
`endif

endmodule
