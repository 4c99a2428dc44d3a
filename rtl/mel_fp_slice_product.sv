module mel_fp_slice_product (
    input  logic [23:0] a,
    input  logic [ 3:0] b,
    output logic [27:0] product
);

  localparam int unsigned Rows = 4;
  localparam int unsigned Width = 28;

  typedef logic [Width-1:0] word_t;

  logic  [23:0] row_bits[Rows];
  word_t        row     [Rows];

  for (genvar i = 0; i < Rows; i++) begin : g_row
    assign row_bits[i] = a & {24{b[i]}};
    assign row[i] = word_t'(row_bits[i]) << i;
  end

  // The rows are summed in kept compressors, because a slice written as a product was built as a
  // ripple chain of full adders that missed the clock behind a broadcast operand.
  word_t level1_sum;
  word_t level1_carry;
  word_t level2_sum;
  word_t level2_carry;

  // two levels of 3:2 compressors
  mel_fp_csa #(
      .WIDTH(Width)
  ) u_level1 (
      .a    (row[0]),
      .b    (row[1]),
      .c    (row[2]),
      .sum  (level1_sum),
      .carry(level1_carry)
  );

  mel_fp_csa #(
      .WIDTH(Width)
  ) u_level2 (
      .a    (level1_sum),
      .b    (level1_carry),
      .c    (row[3]),
      .sum  (level2_sum),
      .carry(level2_carry)
  );

  // prefix adder
  mel_fp_compound_add #(
      .WIDTH(Width)
  ) u_add (
      .a           (level2_sum),
      .b           (level2_carry),
      .sum         (product),
      /* verilator lint_off PINCONNECTEMPTY */  // no rounding increment here
      .sum_plus_one()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
