module mel_fmap_scale
  import mel_pkg::*;
#(
    parameter int unsigned PAGES  = 8,
    parameter int unsigned RING   = 2,
    parameter int unsigned PAGE_W = $clog2(PAGES),
    parameter int unsigned RING_W = $clog2(RING)
) (
    input  logic                   clk,
    // scale beats from the read engine
    input  logic                   wr_en,
    input  logic      [       1:0] wr_tensor,
    input  logic      [PAGE_W-1:0] wr_page,
    input  logic      [RING_W-1:0] wr_entry,
    input  mel_beat_t              wr_data,
    // q or k words for the lanes
    input  logic                   lane_rd_en,
    input  logic                   lane_rd_k,
    input  logic      [PAGE_W-1:0] lane_rd_page,
    input  logic      [RING_W-1:0] lane_rd_entry,
    input  logic      [       3:0] lane_rd_word,
    // v words
    input  logic                   v_rd_en,
    input  logic      [PAGE_W-1:0] v_rd_page,
    input  logic      [RING_W-1:0] v_rd_entry,
    input  logic      [       3:0] v_rd_word,
    // words, one cycle after the reads
    output fp32_t                  lane_scale,
    output fp32_t                  v_scale
);

  localparam int unsigned Depth = PAGES * RING;
  localparam int unsigned TensorQ = 0;
  localparam int unsigned TensorK = 1;
  localparam int unsigned TensorV = 2;

  // one ram per tensor
  logic [2:0] rd_en;
  logic [PAGE_W+RING_W-1:0] rd_addr[3];
  mel_beat_t rd_data[3];

  assign rd_en[TensorQ]   = lane_rd_en && !lane_rd_k;
  assign rd_en[TensorK]   = lane_rd_en && lane_rd_k;
  assign rd_en[TensorV]   = v_rd_en;
  assign rd_addr[TensorQ] = {lane_rd_page, lane_rd_entry};
  assign rd_addr[TensorK] = {lane_rd_page, lane_rd_entry};
  assign rd_addr[TensorV] = {v_rd_page, v_rd_entry};

  for (genvar tensor = 0; tensor < 3; tensor++) begin : g_ram
    mel_ram_1r1w #(
        .WIDTH(MEL_AXI_DATA_W),
        .DEPTH(Depth)
    ) u_scale (
        .clk(clk),
        .wr_en(wr_en && wr_tensor == 2'(tensor)),
        .wr_addr({wr_page, wr_entry}),
        .wr_data(wr_data),
        .rd_en(rd_en[tensor]),
        .rd_addr(rd_addr[tensor]),
        .rd_data(rd_data[tensor])
    );
  end

  // word select
  logic lane_k_q;
  logic [3:0] lane_word_q;
  logic [3:0] v_word_q;

  always_ff @(posedge clk) begin
    lane_k_q <= lane_rd_k;
    lane_word_q <= lane_rd_word;
    v_word_q <= v_rd_word;
  end

  assign lane_scale = lane_k_q ? rd_data[TensorK][32*lane_word_q+:32] :
      rd_data[TensorQ][32*lane_word_q+:32];
  assign v_scale = rd_data[TensorV][32*v_word_q+:32];

endmodule
