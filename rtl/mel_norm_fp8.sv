module mel_norm_fp8
  import mel_pkg::*;
#(
    parameter int unsigned NUM_PAGES = 8,
    parameter type wr_req_t = mel_wr_req_t,
    parameter type wr_data_t = mel_wr_data_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // passes of the FP8 profiles
    input  logic                               start_valid,
    input  logic       [$clog2(NUM_PAGES)-1:0] start_page,
    input  logic                               claim,
    output logic                               tile_room,
    output logic                               quiet,
    // tiles after the normalization multiply
    input  logic                               tile_valid,
    input  mel_vec16_t                         tile,
    input  logic                               tile_last,
    input  logic       [$clog2(NUM_PAGES)-1:0] tile_page,
    input  logic                               tile_dim128,
    input  logic       [        MEL_JOB_W-1:0] tile_job,
    input  logic       [       MEL_ADDR_W-1:0] tile_out_addr,
    input  logic       [       MEL_ADDR_W-1:0] tile_scale_addr,
    input  logic                               tile_head_last,
    input  logic                               tile_round_tz,
    // writes, in the order the output queues take them
    input  logic                               req_room,
    input  logic                               beat_room,
    output logic                               promise,
    output logic                               req_valid,
    output wr_req_t                            req,
    output logic                               req_pass_end,
    output logic                               data_valid,
    output wr_data_t                           data,
    output logic                               data_last,
    output logic                               data_promised
);

  localparam int unsigned PageW = $clog2(NUM_PAGES);
  localparam int unsigned Lanes = MEL_TILE;
  localparam int unsigned Words = MEL_AXI_STRB_W / 4;
  localparam int unsigned WordW = $clog2(Words);
  localparam int unsigned LineW = $clog2(MEL_AXI_STRB_W);
  localparam int unsigned RowDepth = 16;
  localparam int unsigned RowsHeld = RowDepth / 4;
  localparam int unsigned TileCountW = $clog2(RowDepth + 1);
  localparam int unsigned InflightW = 4;

  typedef logic [PageW-1:0] page_t;
  typedef logic [9:0] key_t;
  typedef logic [MEL_ADDR_W-LineW-1:0] line_t;

  typedef struct packed {
    page_t                 page;
    logic                  dim128;
    logic [MEL_JOB_W-1:0]  job;
    logic [MEL_ADDR_W-1:0] out_addr;
    logic [MEL_ADDR_W-1:0] scale_addr;
    logic                  head_last;
    logic                  round_tz;
  } row_info_t;

  typedef struct packed {
    row_info_t info;
    key_t      key;
  } row_t;

  typedef struct packed {
    line_t                 line;
    logic [MEL_JOB_W-1:0]  job;
    logic [Words-1:0]      mask;
    logic [Words-1:0][7:0] exponent;
  } gather_t;

  typedef struct packed {
    logic              sign;
    logic              nan;
    logic              infinity;
    logic              zero;
    logic signed [9:0] exponent;
    logic [22:0]       fraction;
  } lane_t;

  typedef struct packed {
    logic        sign;
    logic        nan;
    logic        infinity;
    logic        zero;
    logic [3:0]  base;
    logic [2:0]  extra;
    logic [22:0] fraction;
  } prep_t;

  typedef enum logic [2:0] {
    S_IDLE,
    S_PRE,
    S_POST,
    S_ROW,
    S_DRAIN
  } state_e;

  // The row exponent needs only the largest exponent and whether a fraction under it exceeds
  // 0.75, so the row maximum is taken over 10-bit keys and not over whole magnitudes.
  function automatic key_t lane_key(input logic [30:0] magnitude);
    if (magnitude[30:23] == 8'hFF || magnitude == '0) return '0;
    return {1'b1, magnitude[30:23], magnitude[30:23] != '0 && magnitude[22:0] > 23'h60_0000};
  endfunction

  function automatic key_t key_max(input key_t left, input key_t right);
    return (left > right) ? left : right;
  endfunction

  // biased exponent of the row scale, 1 to 254
  function automatic logic [7:0] scale_exponent(input key_t key);
    logic [9:0] sum;
    if (key == '0) return 8'd127;
    sum = 10'(key[8:1]) + 10'(key[0]);
    if (sum < 10'd9) return 8'd1;
    return 8'(sum - 10'd8);
  endfunction

  // A subnormal element can only set the row exponent to -126, which leaves at most 12 of its
  // fraction bits worth keeping. Smaller ones get an exponent that rounds to zero.
  function automatic lane_t lane_normalize(input fp32_t f);
    lane_t lane;
    lane.sign = f[31];
    lane.nan = f[30:23] == 8'hFF && f[22:0] != '0;
    lane.infinity = f[30:23] == 8'hFF && f[22:0] == '0;
    lane.zero = f[30:0] == '0;
    lane.exponent = 10'(f[30:23]);
    lane.fraction = f[22:0];
    if (f[30:23] == 8'h00) begin
      lane.exponent = -10'sd12;
      for (int bit_index = 11; bit_index < 23; bit_index++) begin
        if (f[bit_index]) begin
          lane.exponent = 10'(bit_index - 22);
          lane.fraction = 23'(f[22:0] << (23 - bit_index));
        end
      end
    end
    return lane;
  endfunction

  function automatic prep_t lane_prep(input lane_t lane, input logic [7:0] scale_biased);
    prep_t prep;
    logic signed [10:0] shift_exp;
    prep.sign = lane.sign;
    prep.nan = lane.nan;
    prep.infinity = lane.infinity;
    prep.zero = lane.zero;
    prep.fraction = lane.fraction;
    shift_exp = 11'(lane.exponent) - 11'(scale_biased) + 11'sd6;
    if (shift_exp >= 0) begin
      prep.base  = 4'(shift_exp);
      prep.extra = '0;
    end else begin
      prep.base  = '0;
      prep.extra = (shift_exp < -11'sd5) ? 3'd5 : 3'(-shift_exp);
    end
    return prep;
  endfunction

  function automatic logic [7:0] lane_round(input prep_t prep, input logic round_tz);
    logic [23:0] significand;
    logic [3:0] kept;
    logic guard;
    logic sticky;
    logic [6:0] magnitude;
    significand = {1'b1, prep.fraction};
    unique case (prep.extra)
      3'd0: begin
        kept   = significand[23:20];
        guard  = significand[19];
        sticky = |significand[18:0];
      end
      3'd1: begin
        kept   = {1'b0, significand[23:21]};
        guard  = significand[20];
        sticky = |significand[19:0];
      end
      3'd2: begin
        kept   = {2'b0, significand[23:22]};
        guard  = significand[21];
        sticky = |significand[20:0];
      end
      3'd3: begin
        kept   = {3'b0, significand[23]};
        guard  = significand[22];
        sticky = |significand[21:0];
      end
      3'd4: begin
        kept   = '0;
        guard  = 1'b1;
        sticky = |significand[22:0];
      end
      default: begin
        kept   = '0;
        guard  = 1'b0;
        sticky = 1'b1;
      end
    endcase
    magnitude = {prep.base, 3'b000} + 7'(kept) + 7'(!round_tz && guard && (sticky || kept[0]));
    if (prep.nan) return 8'h7F;
    if (prep.infinity) return {prep.sign, 7'h7F};
    if (prep.zero) return {prep.sign, 7'h00};
    return {prep.sign, magnitude};
  endfunction

  // tile input
  logic in_valid;
  logic in_last;
  mel_vec16_t in_tile;
  row_info_t in_info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_last  <= 1'b0;
    end else begin
      in_valid <= tile_valid;
      in_last  <= tile_last;
    end
  end

  always_ff @(posedge clk) begin
    in_tile <= tile;
    in_info <= '{
        page: tile_page,
        dim128: tile_dim128,
        job: tile_job,
        out_addr: tile_out_addr,
        scale_addr: tile_scale_addr,
        head_last: tile_head_last,
        round_tz: tile_round_tz
    };
  end

  // row buffer
  logic tile_push_ready;
  logic tile_pop;
  logic tile_head_valid;
  mel_vec16_t tile_head;
  logic [TileCountW-1:0] tiles_held;

  /* verilator lint_off PINCONNECTEMPTY */  // the claim count bounds the occupancy
  mel_fifo #(
      .T    (mel_vec16_t),
      .DEPTH(RowDepth)
  ) u_tiles (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(in_valid),
      .push_ready(tile_push_ready),
      .push_data (in_tile),
      .pop_valid (tile_head_valid),
      .pop_ready (tile_pop),
      .pop_data  (tile_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tiles_held <= '0;
    end else begin
      tiles_held <= tiles_held + TileCountW'(claim) - TileCountW'(tile_pop);
    end
  end

  assign tile_room = 32'(tiles_held) < RowDepth;

  // row maximum, four lanes at a time and then across the tile
  localparam int unsigned Groups = Lanes / 4;

  if (Groups != 4) begin : g_group_check
    $error("mel_norm_fp8: the tile maximum is built for four groups of lanes");
  end

  logic key_valid;
  logic key_last;
  row_info_t key_info;
  key_t group_key[Groups];
  key_t acc_key;
  key_t tile_key;
  key_t row_key;
  logic row_push;
  logic row_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid <= 1'b0;
      key_last  <= 1'b0;
    end else begin
      key_valid <= in_valid;
      key_last  <= in_last;
    end
  end

  always_ff @(posedge clk) begin
    key_info <= in_info;
    for (int group = 0; group < Groups; group++) begin
      group_key[group] <= key_max(
          key_max(
              lane_key(in_tile[4*group][30:0]), lane_key(in_tile[4*group+1][30:0])
          ),
          key_max(
              lane_key(in_tile[4*group+2][30:0]), lane_key(in_tile[4*group+3][30:0]))
      );
    end
  end

  assign tile_key = key_max(
      key_max(group_key[0], group_key[1]), key_max(group_key[2], group_key[3])
  );

  assign row_key = key_max(acc_key, tile_key);
  assign row_push = key_valid && key_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_key <= '0;
    end else if (key_valid) begin
      acc_key <= key_last ? '0 : row_key;
    end
  end

  logic row_head_valid;
  row_t row_head;
  logic row_pop;

  /* verilator lint_off PINCONNECTEMPTY */  // rows are bounded by the tiles held
  mel_fifo #(
      .T    (row_t),
      .DEPTH(RowsHeld)
  ) u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(row_push),
      .push_ready(row_push_ready),
      .push_data ('{info: key_info, key: row_key}),
      .pop_valid (row_head_valid),
      .pop_ready (row_pop),
      .pop_data  (row_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A scale beat stays open only while a later pass of its page is in flight. The last pass of
  // a head, or of a page that stops early, therefore writes it before that pass reports done.
  logic [InflightW-1:0] inflight[NUM_PAGES];
  logic decide;

  // row sequencer
  state_e state;
  row_info_t current;
  logic [7:0] current_scale;
  logic [2:0] tile_index;
  logic [2:0] last_tile;
  logic convert_busy;
  logic [NUM_PAGES-1:0] gather_valid;
  gather_t gather[NUM_PAGES];
  logic open_valid;
  gather_t open_beat;
  gather_t merged;
  line_t current_line;
  logic [WordW-1:0] current_word;
  logic pre_flush;
  logic post_flush;
  logic flush_go;
  logic flush_fire;
  gather_t flush_beat;
  logic row_req_fire;

  assign current_line = current.scale_addr[MEL_ADDR_W-1:LineW];
  assign current_word = current.scale_addr[LineW-1:2];
  assign open_valid = gather_valid[current.page];
  assign open_beat = gather[current.page];
  assign last_tile = current.dim128 ? 3'd7 : 3'd3;
  assign pre_flush = open_valid && open_beat.line != current_line;
  assign post_flush = &open_beat.mask || current.head_last || inflight[current.page] < 2;
  assign flush_go = req_room && beat_room;

  always_comb begin
    merged = open_beat;
    if (pre_flush || !open_valid) merged.mask = '0;
    merged.line = current_line;
    merged.job = current.job;
    merged.mask[current_word] = 1'b1;
    merged.exponent[current_word] = current_scale;
  end

  assign row_pop = state == S_IDLE && row_head_valid;
  assign decide = state == S_POST && (!post_flush || flush_go);
  assign flush_fire = (state == S_PRE && pre_flush && flush_go) ||
      (state == S_POST && post_flush && flush_go);
  assign flush_beat = open_beat;
  assign tile_pop = state == S_ROW && tile_head_valid && beat_room &&
      (tile_index != '0 || req_room);
  assign row_req_fire = tile_pop && tile_index == '0;
  assign promise = tile_pop && tile_index[1:0] == 2'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      tile_index <= '0;
      gather_valid <= '0;
      for (int p = 0; p < NUM_PAGES; p++) inflight[p] <= '0;
    end else begin
      for (int p = 0; p < NUM_PAGES; p++) begin
        inflight[p] <= inflight[p] + InflightW'(start_valid && start_page == page_t'(p)) -
            InflightW'(decide && current.page == page_t'(p));
      end
      unique case (state)
        S_IDLE:  if (row_head_valid) state <= S_PRE;
        S_PRE: begin
          if (!pre_flush || flush_go) begin
            gather_valid[current.page] <= 1'b1;
            state <= S_POST;
          end
        end
        S_POST: begin
          if (decide) begin
            if (post_flush) gather_valid[current.page] <= 1'b0;
            tile_index <= '0;
            state <= S_ROW;
          end
        end
        S_ROW: begin
          if (tile_pop) begin
            tile_index <= tile_index + 3'd1;
            if (tile_index == last_tile) state <= S_DRAIN;
          end
        end
        S_DRAIN: if (!convert_busy) state <= S_IDLE;
        default: state <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (row_pop) begin
      current <= row_head.info;
      current_scale <= scale_exponent(row_head.key);
    end
    if (state == S_PRE && (!pre_flush || flush_go)) gather[current.page] <= merged;
  end

  // conversion, three stages
  logic stage_valid;
  logic [2:0] stage_index;
  logic stage_round_tz;
  mel_vec16_t stage_tile;
  logic norm_valid;
  logic [2:0] norm_index;
  logic norm_round_tz;
  lane_t norm_lane[Lanes];
  logic prep_valid;
  logic [2:0] prep_index;
  logic prep_round_tz;
  prep_t prep[Lanes];
  logic [8*Lanes-1:0] tile_bytes;
  logic [3*8*Lanes-1:0] held_bytes;
  logic beat_push;
  logic beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      norm_valid  <= 1'b0;
      prep_valid  <= 1'b0;
    end else begin
      stage_valid <= tile_pop;
      norm_valid  <= stage_valid;
      prep_valid  <= norm_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_tile <= tile_head;
    stage_index <= tile_index;
    stage_round_tz <= current.round_tz;
    norm_index <= stage_index;
    norm_round_tz <= stage_round_tz;
    prep_index <= norm_index;
    prep_round_tz <= norm_round_tz;
    for (int lane = 0; lane < Lanes; lane++) begin
      norm_lane[lane] <= lane_normalize(stage_tile[lane]);
      prep[lane] <= lane_prep(norm_lane[lane], current_scale);
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      tile_bytes[8*lane+:8] = lane_round(prep[lane], prep_round_tz);
    end
  end

  always_ff @(posedge clk) begin
    if (prep_valid) begin
      unique case (prep_index[1:0])
        2'd0: held_bytes[0+:8*Lanes] <= tile_bytes;
        2'd1: held_bytes[8*Lanes+:8*Lanes] <= tile_bytes;
        2'd2: held_bytes[16*Lanes+:8*Lanes] <= tile_bytes;
        default: ;
      endcase
    end
  end

  assign convert_busy = stage_valid || norm_valid || prep_valid;
  assign beat_push = prep_valid && prep_index[1:0] == 2'd3;
  assign beat_last = prep_index == last_tile;

  // output mux
  logic [MEL_AXI_STRB_W-1:0] flush_strobe;
  logic [MEL_AXI_DATA_W-1:0] flush_data;

  always_comb begin
    for (int word = 0; word < Words; word++) begin
      flush_strobe[4*word+:4] = {4{flush_beat.mask[word]}};
      flush_data[32*word+:32] = flush_beat.mask[word] ? {1'b0, flush_beat.exponent[word], 23'd0} :
          32'd0;
    end
  end

  always_comb begin
    req = '0;
    data = '0;
    req_valid = flush_fire || row_req_fire;
    req_pass_end = !flush_fire;
    data_valid = flush_fire || beat_push;
    data_last = beat_push && beat_last;
    data_promised = beat_push;
    if (flush_fire) begin
      req.addr  = {flush_beat.line, LineW'(0)};
      req.beats = MEL_BEATS_W'(1);
      req.job   = flush_beat.job;
      data.data = flush_data;
      data.strb = flush_strobe;
    end else begin
      req.addr  = current.out_addr;
      req.beats = current.dim128 ? MEL_BEATS_W'(2) : MEL_BEATS_W'(1);
      req.job   = current.job;
      data.data = {tile_bytes, held_bytes};
      data.strb = '1;
    end
  end

  assign quiet = tiles_held == '0 && state == S_IDLE && !convert_busy;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  int unsigned rows_decided;
  int unsigned words_flushed;
  int unsigned words_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_decided  <= 0;
      words_flushed <= 0;
    end else begin
      if (decide) rows_decided <= rows_decided + 1;
      if (flush_fire) words_flushed <= words_flushed + $countones(flush_beat.mask);
    end
  end

  always_comb begin
    words_open = 0;
    for (int p = 0; p < NUM_PAGES; p++) begin
      if (gather_valid[p]) words_open += $countones(gather[p].mask);
    end
  end

  a_tile_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> tile_push_ready)
  else $error("mel_norm_fp8: row buffer overrun");

  a_row_room :
  assert property (@(posedge clk) disable iff (!rst_n) row_push |-> row_push_ready)
  else $error("mel_norm_fp8: row maximum queue overrun");

  a_tiles_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(tiles_held) <= RowDepth)
  else $error("mel_norm_fp8: %0d tiles claimed for a buffer of %0d", tiles_held, RowDepth);

  a_row_ready :
  assert property (@(posedge clk) disable iff (!rst_n) state == S_ROW |-> tile_head_valid)
  else $error("mel_norm_fp8: row drained before its tiles were buffered");

  a_scale_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) flush_fire |-> open_valid &&
                   flush_beat.mask != '0 && data.strb == flush_strobe)
  else $error("mel_norm_fp8: scale beat without a word or with loose strobes");

  a_scale_once :
  assert property (@(posedge clk) disable iff (!rst_n) state == S_PRE && !pre_flush &&
                   open_valid |-> !open_beat.mask[current_word])
  else $error("mel_norm_fp8: scale word %h gathered twice", current.scale_addr);

  a_scale_count :
  assert property (@(posedge clk) disable iff (!rst_n) state != S_POST |->
                   rows_decided == words_flushed + words_open)
  else
    $error(
        "mel_norm_fp8: %0d rows decided, %0d scale words written and %0d open",
        rows_decided,
        words_flushed,
        words_open
    );

  a_scale_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) row_pop |->
                   row_head.info.scale_addr[1:0] == 2'b00)
  else $error("mel_norm_fp8: scale address %h not word aligned", row_head.info.scale_addr);

  a_push_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(flush_fire && (row_req_fire || beat_push)))
  else $error("mel_norm_fp8: scale beat in the cycle of a row write");

  a_pages_counted :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> inflight[current.page] != '0)
  else $error("mel_norm_fp8: row of page %0d with no pass counted", current.page);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_range
    a_e4m3_range :
    assert property (@(posedge clk) disable iff (!rst_n) prep_valid && !prep[lane].nan &&
                     !prep[lane].infinity |-> tile_bytes[8*lane+:7] <= 7'h7E)
    else $error("mel_norm_fp8: lane %0d rounded past 448", lane);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
