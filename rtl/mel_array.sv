module mel_array
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type pass_t = mel_pass_t,
    parameter type opnd_t = mel_opnd_t,
    parameter type readout_t = mel_readout_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // pass start
    output logic                        pass_ready,
    output logic      [           15:0] page_hold,
    input  logic                        pass_start,
    /* verilator lint_off UNUSEDSIGNAL */  // job, profile and output address are for mel_norm
    input  pass_t                       pass,
    /* verilator lint_on UNUSEDSIGNAL */
    // operand stream from mel_fmap
    input  logic                        opnd_valid,
    input  opnd_t                       opnd,
    // state buffer tile ports
    output logic                        sbuf_rd_valid,
    output logic      [ MEL_PAGE_W-1:0] sbuf_rd_page,
    output logic      [MEL_TWORD_W-1:0] sbuf_rd_word,
    input  mel_tile_t                   sbuf_rd_data,
    output logic                        sbuf_wr_valid,
    output logic      [ MEL_PAGE_W-1:0] sbuf_wr_page,
    output logic      [MEL_TWORD_W-1:0] sbuf_wr_word,
    output mel_tile_t                   sbuf_wr_data,
    // readout toward mel_norm
    output logic                        readout_valid,
    output readout_t                    readout,
    output logic                        pass_done_valid,
    output logic      [ MEL_PAGE_W-1:0] pass_done_page,
    output logic                        busy
);

  // pipeline stages, counted from the cycle the sequencer issues a tile
  localparam int unsigned OpndStage = MEL_OPND_LAT - 1;
  localparam int unsigned CellStage = OpndStage + 1;
  localparam int unsigned UpdateStage = CellStage + MEL_FP_MUL_LAT;
  localparam int unsigned ReadStage = UpdateStage - 2;
  localparam int unsigned WriteStage = UpdateStage + MEL_FP_FMA_LAT;
  localparam int unsigned TreeStage = WriteStage + MEL_FP_MUL_LAT;
  localparam int unsigned SumStage = TreeStage + 4 * MEL_FP_ADD_LAT;
  localparam int unsigned ReadoutStage = SumStage + MEL_FP_ADD_LAT;
  localparam int unsigned Depth = ReadoutStage + 1;

  localparam int unsigned RwLatency = WriteStage - ReadStage;
  localparam int unsigned HoldWidth = 4;
  localparam int unsigned NumPages = CFG.num_pages;

  // the row-tile sum keeps each column tile's running value for d/16 cycles
  localparam int unsigned SumHold64 = 4 - MEL_FP_ADD_LAT;
  localparam int unsigned SumHold128 = 8 - MEL_FP_ADD_LAT;

  localparam fp32_t NegativeZero = 32'h8000_0000;

  typedef logic [MEL_PAGE_W-1:0] page_t;

  typedef struct packed {
    page_t                  page;
    logic [MEL_TWORD_W-1:0] word;
    logic [2:0]             row_tile;
    logic [2:0]             col_tile;
    logic                   dim128;
    logic                   first;
    logic                   last;
  } tile_tag_t;

  if (RwLatency >= 16) begin : g_latency_check
    $error("mel_array: read-to-write latency %0d must stay below 16", RwLatency);
  end

  if (SumHold64 < 1) begin : g_sum_check
    $error("mel_array: the row-tile sum needs an adder latency below 4");
  end

  // tile sequencer
  logic seq_valid;
  page_t seq_page;
  logic seq_dim128;
  logic [2:0] seq_row;
  logic [2:0] seq_col;
  logic [2:0] seq_max;
  logic seq_last;

  assign seq_max = seq_dim128 ? 3'd7 : 3'd3;
  assign seq_last = (seq_row == seq_max) && (seq_col == seq_max);
  assign pass_ready = !seq_valid || seq_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_valid <= 1'b0;
      seq_page <= '0;
      seq_dim128 <= 1'b0;
      seq_row <= '0;
      seq_col <= '0;
    end else if (pass_start) begin
      seq_valid <= 1'b1;
      seq_page <= pass.page;
      seq_dim128 <= pass.dim128;
      seq_row <= '0;
      seq_col <= '0;
    end else if (seq_valid) begin
      if (seq_last) begin
        seq_valid <= 1'b0;
      end else if (seq_col == seq_max) begin
        seq_col <= '0;
        seq_row <= seq_row + 3'd1;
      end else begin
        seq_col <= seq_col + 3'd1;
      end
    end
  end

  // tile tags down the pipeline
  tile_tag_t seq_tag;
  logic stage_valid[1:Depth-1];
  tile_tag_t stage_tag[1:Depth-1];

  assign seq_tag = '{
          page: seq_page,
          word: seq_dim128 ? {seq_row, seq_col} : {2'b00, seq_row[1:0], seq_col[1:0]},
          row_tile: seq_row,
          col_tile: seq_col,
          dim128: seq_dim128,
          first: (seq_row == 3'd0) && (seq_col == 3'd0),
          last: seq_last
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage < Depth; stage++) begin
        stage_valid[stage] <= 1'b0;
      end
    end else begin
      stage_valid[1] <= seq_valid;
      for (int stage = 2; stage < Depth; stage++) begin
        stage_valid[stage] <= stage_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[1] <= seq_tag;
    for (int stage = 2; stage < Depth; stage++) begin
      stage_tag[stage] <= stage_tag[stage-1];
    end
  end

  assign busy = stage_valid[OpndStage];

  // wavefront hold per page
  logic [HoldWidth-1:0] hold_count[NumPages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int page = 0; page < NumPages; page++) begin
        hold_count[page] <= '0;
      end
    end else begin
      for (int page = 0; page < NumPages; page++) begin
        if (pass_start && (32'(pass.page) == page)) begin
          hold_count[page] <= HoldWidth'(RwLatency);
        end else if (hold_count[page] != '0) begin
          hold_count[page] <= hold_count[page] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    page_hold = '0;
    for (int page = 0; page < NumPages; page++) begin
      page_hold[page] = (hold_count[page] != '0);
    end
  end

  // operand registers
  localparam int unsigned GroupSize = 4;
  localparam int unsigned Groups = MEL_TILE / GroupSize;
  localparam int unsigned DecayDepth = UpdateStage - CellStage;
  localparam int unsigned QueryDepth = WriteStage - CellStage;

  if (MEL_TILE % GroupSize != 0 || DecayDepth < 2) begin : g_group_check
    $error("mel_array: the operand copies need whole groups and two decay stages");
  end

  // Every broadcast operand has one kept copy per group of four rows (v) or columns (k, a, q), so
  // that one register drives the first multiply stage of four cells and not of sixteen.
  mel_vec16_t cell_a;
  mel_vec16_t cell_q;
  mel_vec16_t a_delay[DecayDepth-1];
  mel_vec16_t q_delay[QueryDepth-1];
  (* keep *) mel_vec16_t cell_k[Groups];
  (* keep *) mel_vec16_t cell_v[Groups];
  (* keep *) mel_vec16_t a_group[Groups];
  (* keep *) mel_vec16_t q_group[Groups];

  always_ff @(posedge clk) begin
    for (int group = 0; group < Groups; group++) begin
      cell_k[group] <= opnd.k;
      cell_v[group] <= opnd.v;
    end
    cell_a <= opnd.a;
    cell_q <= opnd.q;
  end

  // decay and query wait for the state and the update
  always_ff @(posedge clk) begin
    a_delay[0] <= cell_a;
    for (int stage = 1; stage < DecayDepth - 1; stage++) begin
      a_delay[stage] <= a_delay[stage-1];
    end
    q_delay[0] <= cell_q;
    for (int stage = 1; stage < QueryDepth - 1; stage++) begin
      q_delay[stage] <= q_delay[stage-1];
    end
    for (int group = 0; group < Groups; group++) begin
      a_group[group] <= a_delay[DecayDepth-2];
      q_group[group] <= q_delay[QueryDepth-2];
    end
  end

  // state read and write back
  mel_tile_t state;
  mel_tile_t state_next;

  assign sbuf_rd_valid = stage_valid[ReadStage];
  assign sbuf_rd_page  = stage_tag[ReadStage].page;
  assign sbuf_rd_word  = stage_tag[ReadStage].word;

  always_ff @(posedge clk) begin
    state <= sbuf_rd_data;
  end

  assign sbuf_wr_valid = stage_valid[WriteStage];
  assign sbuf_wr_page  = stage_tag[WriteStage].page;
  assign sbuf_wr_word  = stage_tag[WriteStage].word;
  assign sbuf_wr_data  = state_next;

  // cells
  logic [31:0] product[MEL_TILE][MEL_TILE];

  for (genvar row = 0; row < MEL_TILE; row++) begin : g_row
    for (genvar col = 0; col < MEL_TILE; col++) begin : g_col
      mel_array_cell u_cell (
          .clk   (clk),
          .k     (cell_k[col/GroupSize][row]),
          .v     (cell_v[row/GroupSize][col]),
          .a     (a_group[col/GroupSize][row]),
          .s     (state[row][col]),
          .q     (q_group[col/GroupSize][row]),
          .s_next(state_next[row][col]),
          .p     (product[col][row])
      );
    end
  end

  // readout tree and row-tile sum per column
  mel_vec16_t partial;
  mel_vec16_t running;
  mel_vec16_t sum_hold[SumHold128];

  // The row-tile selects are registered a stage early, one kept copy per column, so that no net
  // drives the carried sum of all sixteen columns ahead of their adders.
  (* keep *) logic sum_first[MEL_TILE];
  (* keep *) logic sum_dim128[MEL_TILE];

  always_ff @(posedge clk) begin
    for (int col = 0; col < MEL_TILE; col++) begin
      sum_first[col]  <= (stage_tag[SumStage-1].row_tile == 3'd0);
      sum_dim128[col] <= stage_tag[SumStage-1].dim128;
    end
  end

  for (genvar col = 0; col < MEL_TILE; col++) begin : g_column
    logic [31:0] carried;

    mel_array_tree u_tree (
        .clk(clk),
        .x  (product[col]),
        .y  (partial[col])
    );

    // row tile 0 adds -0, which returns the partial unchanged
    always_comb begin
      if (sum_first[col]) begin
        carried = NegativeZero;
      end else if (sum_dim128[col]) begin
        carried = sum_hold[SumHold128-1][col];
      end else begin
        carried = sum_hold[SumHold64-1][col];
      end
    end

    mel_fp_add u_sum (
        .clk(clk),
        .a  (carried),
        .b  (partial[col]),
        .y  (running[col])
    );
  end

  always_ff @(posedge clk) begin
    sum_hold[0] <= running;
    for (int stage = 1; stage < SumHold128; stage++) begin
      sum_hold[stage] <= sum_hold[stage-1];
    end
  end

  // readout after the last row tile
  logic [2:0] readout_row_max;

  assign readout_row_max = stage_tag[ReadoutStage].dim128 ? 3'd7 : 3'd3;
  assign readout_valid = stage_valid[ReadoutStage] &&
      (stage_tag[ReadoutStage].row_tile == readout_row_max);

  always_comb begin
    readout = '0;
    readout.page = stage_tag[ReadoutStage].page;
    readout.col_tile = stage_tag[ReadoutStage].col_tile;
    readout.last = stage_tag[ReadoutStage].last;
    readout.sum = running;
  end

  // pass done once the last tile is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_done_valid <= 1'b0;
      pass_done_page  <= '0;
    end else begin
      pass_done_valid <= stage_valid[WriteStage] && stage_tag[WriteStage].last;
      pass_done_page  <= stage_tag[WriteStage].page;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> pass_ready)
  else $error("mel_array: pass_start while not ready");

  a_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !page_hold[pass.page])
  else $error("mel_array: pass_start on held page %0d", pass.page);

  a_start_page :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> 32'(pass.page) < NumPages)
  else $error("mel_array: pass_start on page %0d past the last page", pass.page);

  a_opnd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) opnd_valid == stage_valid[OpndStage])
  else $error("mel_array: operand beat out of step with the tile sequence");

  a_opnd_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
                   opnd_valid |-> opnd.page == stage_tag[OpndStage].page &&
                   opnd.row_tile == stage_tag[OpndStage].row_tile &&
                   opnd.col_tile == stage_tag[OpndStage].col_tile &&
                   opnd.first == stage_tag[OpndStage].first &&
                   opnd.last == stage_tag[OpndStage].last)
  else $error("mel_array: operand beat for another tile");

  a_no_rw_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sbuf_rd_valid && sbuf_wr_valid |->
                   sbuf_rd_page != sbuf_wr_page || sbuf_rd_word != sbuf_wr_word)
  else
    $error("mel_array: tile %0d of page %0d read while it is written", sbuf_rd_word, sbuf_rd_page);

  // no tile may be read while an older pass still has its write in flight
  logic wavefront_clash;

  always_comb begin
    wavefront_clash = 1'b0;
    for (int stage = ReadStage + 1; stage <= WriteStage; stage++) begin
      if (stage_valid[stage] && stage_tag[stage].page == sbuf_rd_page &&
          stage_tag[stage].word == sbuf_rd_word) begin
        wavefront_clash = 1'b1;
      end
    end
  end

  a_wavefront :
  assert property (@(posedge clk) disable iff (!rst_n) sbuf_rd_valid |-> !wavefront_clash)
  else
    $error(
        "mel_array: tile %0d of page %0d read before its write back", sbuf_rd_word, sbuf_rd_page
    );

  // case equality, because the copies hold unknowns until the first operands arrive
  for (genvar group = 1; group < Groups; group++) begin : g_copy_check
    a_operand_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cell_k[group] === cell_k[0] && cell_v[group] === cell_v[0] &&
                     a_group[group] === a_group[0] && q_group[group] === q_group[0])
    else $error("mel_array: operand copies of group %0d differ from group 0", group);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
