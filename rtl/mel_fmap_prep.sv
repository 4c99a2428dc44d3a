module mel_fmap_prep
  import mel_pkg::*;
#(
    parameter int unsigned NumPages = 8,
    parameter type task_t = mel_task_t,
    localparam int unsigned PageW = $clog2(NumPages),
    localparam int unsigned CountW = MEL_TOK_W + 1,
    localparam int unsigned GRing = 4,
    localparam int unsigned ScaleRing = 2,
    localparam int unsigned ScaleBeatW = 9
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // page state owned by mel_fmap
    input  logic      [  NumPages-1:0] active,
    input  logic      [  NumPages-1:0] abort,
    input  task_t                      task_info         [NumPages],
    input  mel_fmap_e                  page_fmap         [NumPages],
    input  mel_gate_e                  page_gating       [NumPages],
    input  logic      [  NumPages-1:0] page_dim128,
    input  logic      [  NumPages-1:0] page_fp8,
    input  logic      [    CountW-1:0] slot_mask         [NumPages],
    input  logic      [           4:0] expected_beats    [NumPages],
    input  logic      [    CountW-1:0] tok_issue         [NumPages],
    input  logic      [    CountW-1:0] tok_prep          [NumPages],
    input  logic      [           4:0] beat_count        [NumPages][16],
    input  logic      [           1:0] slots_used        [NumPages],
    input  logic      [  NumPages-1:0] slot_wr_ptr,
    input  logic      [  NumPages-1:0] table_loaded,
    // gate and scale entries
    input  logic      [           7:0] g_issue           [NumPages],
    input  logic      [     GRing-1:0] g_valid           [NumPages],
    input  logic      [ScaleBeatW-1:0] scale_issue       [NumPages][ 3],
    input  logic      [ ScaleRing-1:0] scale_valid       [NumPages][ 3],
    /* verilator lint_off UNUSEDSIGNAL */  // claims and task starts only feed the checks
    input  logic                       scale_claim_valid,
    input  logic      [     PageW-1:0] scale_claim_page,
    input  logic      [           1:0] scale_claim_tensor,
    input  logic                       scale_claim_entry,
    input  logic                       task_fire,
    input  logic      [     PageW-1:0] task_page,
    /* verilator lint_on UNUSEDSIGNAL */
    // quadratic tables
    output logic                       tbl_rd_valid,
    output logic      [ MEL_BUF_W-1:0] tbl_rd_buf,
    output logic      [           5:0] tbl_rd_seg,
    output logic                       load_resp_valid,
    output logic      [     PageW-1:0] load_resp_page,
    output logic      [           5:0] load_resp_seg,
    output logic      [  NumPages-1:0] loading_page,
    // token selection
    output logic                       select_fire,
    output logic      [     PageW-1:0] select_page,
    output logic                       prep_last_step,
    output logic      [     PageW-1:0] prep_page,
    output logic      [           3:0] prep_tslot,
    output logic                       prep_busy,
    // token-input beats
    input  logic                       raw_wr_en,
    input  logic                       scale_wr_en,
    input  logic      [           1:0] beat_region,
    input  logic      [     PageW-1:0] beat_page,
    input  logic      [           4:0] beat_offset,
    input  mel_beat_t                  beat_data,
    // steps for the lanes
    output mel_beat_t                  step_beat,
    output logic                       step_exp,
    output logic                       step_half,
    output logic                       step_fp8,
    output logic      [           1:0] step_quarter,
    output logic                       step_scalar,
    output logic      [           4:0] step_element,
    output mel_fmap_e                  step_fmap,
    output fp32_t                      lane_scale,
    output logic                       table_rd_valid,
    output logic      [     PageW-1:0] table_rd_page,
    // steps for the v path
    output mel_beat_t                  v_step_beat,
    output logic                       v_step_valid,
    output logic      [     PageW-1:0] v_step_page,
    output logic                       v_step_oslot,
    output logic      [           2:0] v_step_tile,
    output logic                       v_step_fp8,
    output fp32_t                      v_scale,
    // rows leaving the pipeline
    output logic                       done_valid,
    output logic                       done_scalar,
    output logic      [           1:0] done_bank,
    output logic      [     PageW-1:0] done_page,
    output logic                       done_oslot,
    output logic      [           2:0] done_tile,
    output logic                       done_last
);

  localparam int unsigned RegionBeats = 32;
  localparam int unsigned RawDepth = NumPages * RegionBeats;
  localparam int unsigned RawAddrW = $clog2(RawDepth);
  localparam int unsigned InputLat = MEL_FP_MUL_LAT + 1;
  localparam int unsigned LaneLat = InputLat + 17;
  localparam int unsigned PrepLat = LaneLat + 2;
  localparam int unsigned TableLoadAt = InputLat + 5;

  typedef logic [PageW-1:0] page_t;
  typedef logic [CountW-1:0] count_t;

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

  // quadratic table load
  logic load_valid;
  page_t load_page;
  logic [5:0] load_seg;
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
  logic [3:0] raw_rd_en;
  logic [RawAddrW-1:0] raw_rd_addr[4];
  mel_beat_t raw_rd_data[4];

  for (genvar region = 0; region < 4; region++) begin : g_raw
    mel_ram_1r1w #(
        .WIDTH(MEL_AXI_DATA_W),
        .DEPTH(RawDepth)
    ) u_raw (
        .clk(clk),
        .wr_en(raw_wr_en && beat_region == region_e'(region)),
        .wr_addr({beat_page, beat_offset}),
        .wr_data(beat_data),
        .rd_en(raw_rd_en[region]),
        .rd_addr(raw_rd_addr[region]),
        .rd_data(raw_rd_data[region])
    );
  end

  // preparation sequencer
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
  logic prep_tile_end;
  logic [NumPages-1:0] prep_eligible;
  logic select_valid;
  logic [PageW-1:0] prep_rr;

  count_t scale_position[NumPages][3];
  count_t g_position[NumPages];

  for (genvar p = 0; p < NumPages; p++) begin : g_eligible
    logic [3:0] tslot;
    logic g_ready;
    logic [7:0] g_beat;
    logic [2:0] scale_ready;

    assign tslot = 4'(tok_prep[p] & slot_mask[p]);

    // half-word of the token's scalar g, summed per page ahead of the page select
    assign g_position[p] = count_t'(task_info[p].g_addr[5:1]) + tok_prep[p];
    assign g_beat = 8'(g_position[p] >> 5);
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
        prep_g_entry <= g_position[select_page][6:5];
        prep_g_element <= g_position[select_page][4:0];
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
  logic scale_lane_rd;
  logic scale_v_rd;

  assign scale_lane_rd = prep_busy && prep_fp8_step;
  assign scale_v_rd = prep_v_busy && prep_fp8;

  mel_fmap_scale #(
      .PAGES(NumPages),
      .RING (ScaleRing)
  ) u_scale (
      .clk(clk),
      .wr_en(scale_wr_en),
      .wr_tensor(beat_region),
      .wr_page(beat_page),
      .wr_entry(beat_offset[0]),
      .wr_data(beat_data),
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

  // pipeline taps
  prep_ctrl_t done_ctrl;

  assign step_beat = raw_rd_data[step_region];
  assign step_exp = (step_region == REGION_G);
  assign v_step_beat = raw_rd_data[REGION_V];
  assign table_rd_valid = ctrl_pipe[TableLoadAt].valid;
  assign table_rd_page = ctrl_pipe[TableLoadAt].page;
  assign done_ctrl = ctrl_pipe[PrepLat-1];
  assign done_valid = done_ctrl.valid;
  assign done_scalar = (done_ctrl.dest == DEST_SCALAR);
  assign done_bank = done_ctrl.dest;
  assign done_page = done_ctrl.page;
  assign done_oslot = done_ctrl.oslot;
  assign done_tile = done_ctrl.tile;
  assign done_last = done_ctrl.last;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  a_tbl_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   task_fire |-> !(load_valid && load_page == task_page))
  else $error("mel_fmap_prep: task start on a page whose table is loading");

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
    else $error("mel_fmap_prep: e4m3 token on page %0d taken before its scale", select_page);
  end

  a_scale_lane_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scale_lane_rd |->
                   scale_valid[prep_page][prep_tensor][prep_lane_entry] &&
                   scale_tag[prep_page][prep_tensor][prep_lane_entry] ==
                   prep_scale_beat[prep_tensor])
  else $error("mel_fmap_prep: q or k scale of page %0d read from an entry not held", prep_page);

  a_scale_v_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scale_v_rd |->
                   scale_valid[prep_page][TensorV][prep_scale_entry[TensorV]] &&
                   scale_tag[prep_page][TensorV][prep_scale_entry[TensorV]] ==
                   prep_scale_beat[TensorV])
  else $error("mel_fmap_prep: v scale of page %0d read from an entry not held", prep_page);
`endif

endmodule
