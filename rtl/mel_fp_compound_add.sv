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

  // The nodes of every level are kept, because a flattened build otherwise merged the tree of
  // some instances into a ripple chain of full adders that missed timing.
  (* keep *) logic [WIDTH-1:0] up_generate[Levels+1];
  (* keep *) logic [WIDTH-1:0] up_propagate[Levels+1];
  (* keep *) logic [WIDTH-1:0] down_generate[Levels];
  (* keep *) logic [WIDTH-1:0] down_propagate[Levels];

  assign half_sum = a ^ b;
  assign up_generate[0] = a & b;
  assign up_propagate[0] = half_sum;

  // joins of one level as a constant mask, so that each level is one word-wide step
  function automatic logic [WIDTH-1:0] up_joins(int unsigned span);
    logic [WIDTH-1:0] joins = '0;
    for (int unsigned i = span; i < WIDTH; i++) begin
      joins[i] = ((i + 1) % (2 * span) == 0);
    end
    return joins;
  endfunction

  function automatic logic [WIDTH-1:0] down_joins(int unsigned span);
    logic [WIDTH-1:0] joins = '0;
    for (int unsigned i = 2 * span; i < WIDTH; i++) begin
      joins[i] = ((i + 1) % (2 * span) == span);
    end
    return joins;
  endfunction

  // up-sweep: node i takes a span of 2^(level+1) bits where i + 1 is a multiple of it
  for (genvar level = 0; level < Levels; level++) begin : g_up
    localparam int unsigned Span = 2 ** level;
    localparam logic [WIDTH-1:0] Joins = up_joins(Span);

    assign up_generate[level+1] = up_generate[level] |
        (Joins & up_propagate[level] & (up_generate[level] << Span));
    assign up_propagate[level+1] = up_propagate[level] & (~Joins | (up_propagate[level] << Span));
  end

  // down-sweep: node i completes its prefix from the full prefix just below its span
  assign down_generate[0]  = up_generate[Levels];
  assign down_propagate[0] = up_propagate[Levels];

  for (genvar step = 0; step + 1 < Levels; step++) begin : g_down
    localparam int unsigned Span = 2 ** (Levels - 2 - step);
    localparam logic [WIDTH-1:0] Joins = down_joins(Span);

    assign down_generate[step+1] = down_generate[step] |
        (Joins & down_propagate[step] & (down_generate[step] << Span));
    assign down_propagate[step+1] =
        down_propagate[step] & (~Joins | (down_propagate[step] << Span));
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
