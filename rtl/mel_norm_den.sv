module mel_norm_den
  import mel_pkg::*;
#(
    parameter int unsigned SLOT_W   = 3,
    parameter int unsigned CTRL_LAT = MEL_FP_FMA_LAT + MEL_FP_MUL_LAT
) (
    input logic clk,
    input logic rst_n,
    input logic row_valid,
    input logic row_first,
    input logic row_last,
    input logic [SLOT_W-1:0] row_slot,
    input mel_vec16_t u,
    output logic [SLOT_W-1:0] sum_slot,
    input fp32_t sum_eps,
    output logic recip_valid,
    output logic [SLOT_W-1:0] recip_slot,
    output fp32_t recip
);

  localparam int unsigned Lanes = MEL_TILE;
  localparam int unsigned TreeLat = 4 * MEL_FP_ADD_LAT;
  localparam int unsigned DenLat = CTRL_LAT + TreeLat;
  localparam int unsigned RecipLat = 1 + 4 * MEL_FP_FMA_LAT;

  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic [SLOT_W-1:0] slot;
  } row_ctrl_t;

  function automatic logic fp_less(input fp32_t a, input fp32_t b);
    logic a_zero;
    logic b_zero;
    a_zero = (a[30:0] == 31'd0);
    b_zero = (b[30:0] == 31'd0);
    if (a_zero && b_zero) return 1'b0;
    if (a[31] != b[31]) return a[31];
    if (a[31]) return a[30:0] > b[30:0];
    return a[30:0] < b[30:0];
  endfunction

  // denominator tree over the 16 rows
  fp32_t tree[5][16];
  row_ctrl_t den_line[DenLat];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_leaf
    assign tree[0][lane] = u[lane];
  end

  for (genvar level = 0; level < 4; level++) begin : g_level
    for (genvar node = 0; node < (8 >> level); node++) begin : g_node
      mel_fp_add u_add (
          .clk(clk),
          .a  (tree[level][2*node]),
          .b  (tree[level][2*node+1]),
          .y  (tree[level+1][node])
      );
    end
    for (genvar node = (8 >> level); node < 16; node++) begin : g_unused
      assign tree[level+1][node] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < DenLat; stage++) den_line[stage] <= '0;
    end else begin
      den_line[0] <= '{valid: row_valid, first: row_first, last: row_last, slot: row_slot};
      for (int stage = 1; stage < DenLat; stage++) den_line[stage] <= den_line[stage-1];
    end
  end

  // row-tile sum in order
  row_ctrl_t group_ctrl;
  fp32_t group_sum;
  fp32_t running;
  fp32_t running_next;
  logic [MEL_FP_ADD_LAT-1:0] acc_valid;
  logic [MEL_FP_ADD_LAT-1:0] acc_last;
  logic [SLOT_W-1:0] acc_slot[MEL_FP_ADD_LAT];

  assign group_ctrl = den_line[DenLat-1];
  assign group_sum  = tree[4][0];

  mel_fp_add u_accumulate (
      .clk(clk),
      .a  (running),
      .b  (group_sum),
      .y  (running_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid <= '0;
      acc_last  <= '0;
      for (int stage = 0; stage < MEL_FP_ADD_LAT; stage++) acc_slot[stage] <= '0;
    end else begin
      acc_valid <= {acc_valid[MEL_FP_ADD_LAT-2:0], group_ctrl.valid && !group_ctrl.first};
      acc_last <= {acc_last[MEL_FP_ADD_LAT-2:0], group_ctrl.last};
      acc_slot[0] <= group_ctrl.slot;
      for (int stage = 1; stage < MEL_FP_ADD_LAT; stage++) acc_slot[stage] <= acc_slot[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (group_ctrl.valid && group_ctrl.first) begin
      running <= group_sum;
    end else if (acc_valid[MEL_FP_ADD_LAT-1]) begin
      running <= running_next;
    end
  end

  // epsilon and the epsilon rule
  logic sum_done;
  fp32_t with_eps;
  logic [MEL_FP_ADD_LAT-1:0] eps_valid;
  logic [SLOT_W-1:0] eps_slot[MEL_FP_ADD_LAT];
  fp32_t eps_line[MEL_FP_ADD_LAT];
  fp32_t denominator;
  logic den_valid;
  logic [SLOT_W-1:0] den_slot;

  assign sum_done = acc_valid[MEL_FP_ADD_LAT-1] && acc_last[MEL_FP_ADD_LAT-1];
  assign sum_slot = acc_slot[MEL_FP_ADD_LAT-1];

  mel_fp_add u_eps (
      .clk(clk),
      .a  (running_next),
      .b  (sum_eps),
      .y  (with_eps)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eps_valid <= '0;
      for (int stage = 0; stage < MEL_FP_ADD_LAT; stage++) eps_slot[stage] <= '0;
      den_valid <= 1'b0;
      den_slot  <= '0;
    end else begin
      eps_valid   <= {eps_valid[MEL_FP_ADD_LAT-2:0], sum_done};
      eps_slot[0] <= sum_slot;
      for (int stage = 1; stage < MEL_FP_ADD_LAT; stage++) eps_slot[stage] <= eps_slot[stage-1];
      den_valid <= eps_valid[MEL_FP_ADD_LAT-1];
      den_slot  <= eps_slot[MEL_FP_ADD_LAT-1];
    end
  end

  always_ff @(posedge clk) begin
    eps_line[0] <= sum_eps;
    for (int stage = 1; stage < MEL_FP_ADD_LAT; stage++) eps_line[stage] <= eps_line[stage-1];
    if (!((with_eps[30:23] == 8'hFF) && (with_eps[22:0] != 23'd0)) && fp_less(
            with_eps, eps_line[MEL_FP_ADD_LAT-1]
        )) begin
      denominator <= eps_line[MEL_FP_ADD_LAT-1];
    end else begin
      denominator <= with_eps;
    end
  end

  // reciprocal
  logic [RecipLat-1:0] recip_line_valid;
  logic [  SLOT_W-1:0] recip_line_slot  [RecipLat];

  mel_norm_recip u_recip (
      .clk(clk),
      .d  (denominator),
      .r  (recip)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_line_valid <= '0;
      for (int stage = 0; stage < RecipLat; stage++) recip_line_slot[stage] <= '0;
    end else begin
      recip_line_valid   <= {recip_line_valid[RecipLat-2:0], den_valid};
      recip_line_slot[0] <= den_slot;
      for (int stage = 1; stage < RecipLat; stage++)
      recip_line_slot[stage] <= recip_line_slot[stage-1];
    end
  end

  assign recip_valid = recip_line_valid[RecipLat-1];
  assign recip_slot  = recip_line_slot[RecipLat-1];


endmodule
