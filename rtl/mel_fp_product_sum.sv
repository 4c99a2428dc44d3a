module mel_fp_product_sum #(
    parameter int unsigned SLICE_WIDTH   = 4,
    parameter int unsigned PARTIAL_WIDTH = 24 + SLICE_WIDTH
) (
    input  logic [PARTIAL_WIDTH-1:0] partial[6],
    output logic [             47:0] product
);

  localparam int unsigned Slices = 6;
  localparam int unsigned ProductWidth = 48;

  typedef logic [ProductWidth-1:0] product_t;

  function automatic product_t majority(product_t first, product_t second, product_t third);
    return ((first & second) | (first & third) | (second & third)) << 1;
  endfunction

  product_t term[Slices];

  for (genvar i = 0; i < Slices; i++) begin : g_term
    assign term[i] = product_t'(partial[i]) << (i * SLICE_WIDTH);
  end

  // The compressor levels are kept, because summed with + the partial products were built as
  // a ripple chain of full adders, the latest path of the array cells.
  (* keep *) product_t level1_sum[2];
  (* keep *) product_t level1_carry[2];
  (* keep *) product_t level2_sum;
  (* keep *) product_t level2_carry;
  (* keep *) product_t level3_sum;
  (* keep *) product_t level3_carry;

  // three levels of 3:2 compressors
  for (genvar group = 0; group < 2; group++) begin : g_level1
    assign level1_sum[group]   = term[3*group] ^ term[3*group+1] ^ term[3*group+2];
    assign level1_carry[group] = majority(term[3*group], term[3*group+1], term[3*group+2]);
  end

  assign level2_sum   = level1_sum[0] ^ level1_carry[0] ^ level1_sum[1];
  assign level2_carry = majority(level1_sum[0], level1_carry[0], level1_sum[1]);
  assign level3_sum   = level2_sum ^ level2_carry ^ level1_carry[1];
  assign level3_carry = majority(level2_sum, level2_carry, level1_carry[1]);

  // prefix adder
  mel_fp_compound_add #(
      .WIDTH(ProductWidth)
  ) u_add (
      .a           (level3_sum),
      .b           (level3_carry),
      .sum         (product),
      /* verilator lint_off PINCONNECTEMPTY */  // no rounding increment here
      .sum_plus_one()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
