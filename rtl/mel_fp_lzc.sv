module mel_fp_lzc #(
    parameter int unsigned WIDTH = 28,
    localparam int unsigned CountWidth = $clog2(WIDTH + 1)
) (
    input logic [WIDTH-1:0] value,
    output logic [CountWidth-1:0] count
);

  // pad the low end with ones, so an all-zero value counts WIDTH without a special case
  localparam int unsigned Levels = $clog2(WIDTH);
  localparam int unsigned PaddedWidth = 2 ** Levels;

  logic [PaddedWidth-1:0] padded;
  logic [Levels:0] tree_count[2*PaddedWidth];
  logic tree_zero[2*PaddedWidth];

  assign padded = {value, {(PaddedWidth - WIDTH) {1'b1}}};

  // leaves
  for (genvar i = 0; i < PaddedWidth; i++) begin : g_leaf
    assign tree_zero[PaddedWidth+i]  = ~padded[PaddedWidth-1-i];
    assign tree_count[PaddedWidth+i] = '0;
  end

  // node n joins children 2n (upper bits) and 2n+1
  for (genvar n = PaddedWidth - 1; n >= 1; n--) begin : g_node
    localparam int unsigned Depth = $clog2(n + 1) - 1;
    localparam int unsigned ChildBit = Levels - Depth - 1;

    assign tree_zero[n] = tree_zero[2*n] & tree_zero[2*n+1];
    assign tree_count[n] = tree_zero[2*n]
        ? (tree_count[2*n+1] | ((Levels + 1)'(1) << ChildBit))
        : tree_count[2*n];
  end

  assign tree_zero[0] = 1'b0;
  assign tree_count[0] = '0;

  assign count = tree_zero[1] ? CountWidth'(WIDTH) : CountWidth'(tree_count[1]);

endmodule
