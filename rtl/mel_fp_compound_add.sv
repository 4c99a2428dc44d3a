module mel_fp_compound_add #(
    parameter int unsigned WIDTH = 76
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    output logic [WIDTH-1:0] sum,
    output logic [WIDTH-1:0] sum_plus_one
);

  // Brent-Kung prefix tree, written out so that synthesis keeps a log-depth carry network with
  // at most a few loads per node instead of trading the stage's slack for a ripple chain
  localparam int unsigned Levels = $clog2(WIDTH);

  logic [WIDTH-1:0] half_sum;
  logic [WIDTH-1:0] up_generate[Levels+1];
  logic [WIDTH-1:0] up_propagate[Levels+1];
  logic [WIDTH-1:0] down_generate[Levels];
  logic [WIDTH-1:0] down_propagate[Levels];

  assign half_sum = a ^ b;
  assign up_generate[0] = a & b;
  assign up_propagate[0] = half_sum;

  // up-sweep: node i takes a span of 2^(level+1) bits where i + 1 is a multiple of it
  for (genvar level = 0; level < Levels; level++) begin : g_up
    localparam int unsigned Span = 2 ** level;

    for (genvar i = 0; i < WIDTH; i++) begin : g_node
      if (((i + 1) % (2 * Span) == 0) && (i >= Span)) begin : g_join
        assign up_generate[level+1][i] =
            up_generate[level][i] | (up_propagate[level][i] & up_generate[level][i-Span]);
        assign up_propagate[level+1][i] = up_propagate[level][i] & up_propagate[level][i-Span];
      end else begin : g_pass
        assign up_generate[level+1][i]  = up_generate[level][i];
        assign up_propagate[level+1][i] = up_propagate[level][i];
      end
    end
  end

  // down-sweep: node i completes its prefix from the full prefix just below its span
  assign down_generate[0]  = up_generate[Levels];
  assign down_propagate[0] = up_propagate[Levels];

  for (genvar step = 0; step + 1 < Levels; step++) begin : g_down
    localparam int unsigned Span = 2 ** (Levels - 2 - step);

    for (genvar i = 0; i < WIDTH; i++) begin : g_node
      if (((i + 1) % (2 * Span) == Span) && (i + 1 > 2 * Span)) begin : g_join
        assign down_generate[step+1][i] =
            down_generate[step][i] | (down_propagate[step][i] & down_generate[step][i-Span]);
        assign down_propagate[step+1][i] = down_propagate[step][i] & down_propagate[step][i-Span];
      end else begin : g_pass
        assign down_generate[step+1][i]  = down_generate[step][i];
        assign down_propagate[step+1][i] = down_propagate[step][i];
      end
    end
  end

  // carries without and with a carry in
  logic [WIDTH-1:0] carry;
  logic [WIDTH-1:0] carry_plus_one;

  assign carry = {down_generate[Levels-1][WIDTH-2:0], 1'b0};
  assign carry_plus_one = {
    down_generate[Levels-1][WIDTH-2:0] | down_propagate[Levels-1][WIDTH-2:0], 1'b1
  };

  assign sum = half_sum ^ carry;
  assign sum_plus_one = half_sum ^ carry_plus_one;

endmodule
