module mel_fmap_lane
  import mel_pkg::*;
(
    input  logic             clk,
    input  fp32_t            in_x,
    input  logic             in_scale_en,
    input  fp32_t            in_scale,
    input  logic             in_exp_op,
    input  mel_fmap_e        in_fmap,
    output logic             table_rd,
    output logic      [ 5:0] table_segment,
    input  logic      [95:0] quad_row,
    output fp32_t            y
);

  localparam int unsigned InputLat = MEL_FP_MUL_LAT + 1;
  localparam int unsigned Latency = InputLat + 17;
  localparam int unsigned FixedWidth = 38;
  localparam int unsigned FracBits = 30;
  localparam fp32_t Log2E = 32'h3FB8_AA3B;
  localparam fp32_t One = 32'h3F80_0000;
  localparam fp32_t CanonicalNan = 32'h7FC0_0000;
  localparam fp32_t PosInf = 32'h7F80_0000;

  typedef enum logic [1:0] {
    SPECIAL_NONE,
    SPECIAL_NAN,
    SPECIAL_INF,
    SPECIAL_ZERO
  } special_e;

  // row scale of an e4m3 input
  fp32_t input_product;
  fp32_t input_raw[MEL_FP_MUL_LAT];
  logic [MEL_FP_MUL_LAT-1:0] input_scaled;
  logic [MEL_FP_MUL_LAT-1:0] input_exp_op;
  mel_fmap_e input_fmap[MEL_FP_MUL_LAT];
  fp32_t x;
  logic exp_op;
  mel_fmap_e fmap;

  mel_fp_mul u_input (
      .clk(clk),
      .a  (in_x),
      .b  (in_scale),
      .y  (input_product)
  );

  always_ff @(posedge clk) begin
    input_raw[0]  <= in_x;
    input_fmap[0] <= in_fmap;
    input_scaled  <= {input_scaled[MEL_FP_MUL_LAT-2:0], in_scale_en};
    input_exp_op  <= {input_exp_op[MEL_FP_MUL_LAT-2:0], in_exp_op};
    for (int stage = 1; stage < MEL_FP_MUL_LAT; stage++) begin
      input_raw[stage]  <= input_raw[stage-1];
      input_fmap[stage] <= input_fmap[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    x <= input_scaled[MEL_FP_MUL_LAT-1] ? input_product : input_raw[MEL_FP_MUL_LAT-1];
    exp_op <= input_exp_op[MEL_FP_MUL_LAT-1];
    fmap <= input_fmap[MEL_FP_MUL_LAT-1];
  end

  // input decode
  logic x_nan;
  logic x_positive;
  logic quad_op;
  logic elu_positive;

  assign x_nan = (x[30:23] == 8'hFF) && (x[22:0] != 23'd0);
  assign x_positive = !x[31] && (x[30:0] != 31'd0) && !x_nan;
  assign quad_op = !exp_op && (fmap == MEL_FMAP_QUAD);
  assign elu_positive = !exp_op && (fmap == MEL_FMAP_ELU1) && x_positive;

  // quadratic segment
  logic [4:0] quarter_floor;
  logic quarter_sticky;
  logic [5:0] segment;
  logic [23:0] x_mantissa;
  logic [23:0] shifted_out;
  logic [4:0] shift_amount;

  assign x_mantissa = {1'b1, x[22:0]};

  always_comb begin
    quarter_floor = '0;
    quarter_sticky = 1'b0;
    shift_amount = '0;
    shifted_out = '0;
    if (x[30:23] >= 8'd130) begin
      segment = x[31] ? 6'd0 : 6'd63;
    end else begin
      if (x[30:23] < 8'd125) begin
        quarter_sticky = (x[30:0] != 31'd0);
      end else begin
        shift_amount = 5'(8'd148 - x[30:23]);
        quarter_floor = 5'(x_mantissa >> shift_amount);
        shifted_out = x_mantissa & ((24'd1 << shift_amount) - 24'd1);
        quarter_sticky = (shifted_out != 24'd0);
      end
      if (x[31]) begin
        segment = 6'(7'd32 - 7'(quarter_floor) - 7'(quarter_sticky));
      end else begin
        segment = 6'(7'd32 + 7'(quarter_floor));
      end
    end
  end

  // segment offset 8 - s/4
  logic [5:0] offset_magnitude;
  logic [2:0] offset_msb;
  fp32_t segment_offset;

  assign offset_magnitude = (segment >= 6'd32) ? (segment - 6'd32) : (6'd32 - segment);

  always_comb begin
    offset_msb = '0;
    for (int bit_index = 0; bit_index < 6; bit_index++) begin
      if (offset_magnitude[bit_index]) offset_msb = 3'(bit_index);
    end
    if (offset_magnitude == '0) begin
      segment_offset = 32'd0;
    end else begin
      segment_offset[31] = (segment > 6'd32);
      segment_offset[30:23] = 8'(8'd125 + 8'(offset_msb));
      segment_offset[22:0] = 23'(32'(offset_magnitude) << (5'd23 - 5'(offset_msb)));
    end
  end

  // scale for exp, offset add for quad and elu
  fp32_t scaled;
  fp32_t offset_sum;

  mel_fp_mul u_scale (
      .clk(clk),
      .a  (x),
      .b  (Log2E),
      .y  (scaled)
  );

  mel_fp_add u_offset (
      .clk(clk),
      .a  (x),
      .b  (quad_op ? segment_offset : One),
      .y  (offset_sum)
  );

  // side band to the end of the add
  logic [MEL_FP_ADD_LAT-1:0] early_quad;
  logic [MEL_FP_ADD_LAT-1:0] early_elu_positive;
  logic [MEL_FP_ADD_LAT-1:0] early_exp;
  logic [MEL_FP_ADD_LAT-1:0][5:0] early_segment;
  fp32_t early_direct[MEL_FP_ADD_LAT];
  fp32_t direct_value;

  always_comb begin
    if (x_nan) begin
      direct_value = CanonicalNan;
    end else if (fmap == MEL_FMAP_RELU && !x_positive) begin
      direct_value = 32'd0;
    end else begin
      direct_value = x;
    end
  end

  always_ff @(posedge clk) begin
    early_quad <= {early_quad[MEL_FP_ADD_LAT-2:0], quad_op};
    early_elu_positive <= {early_elu_positive[MEL_FP_ADD_LAT-2:0], elu_positive};
    early_exp <= {early_exp[MEL_FP_ADD_LAT-2:0], exp_op || (fmap == MEL_FMAP_ELU1 && !x_positive)};
    early_segment <= {early_segment[MEL_FP_ADD_LAT-2:0], segment};
    early_direct[0] <= direct_value;
    for (int stage = 1; stage < MEL_FP_ADD_LAT; stage++) begin
      early_direct[stage] <= early_direct[stage-1];
    end
  end

  logic at_add_quad;
  logic at_add_elu_positive;
  logic at_add_exp;
  logic [5:0] at_add_segment;
  fp32_t at_add_direct;

  assign at_add_quad = early_quad[MEL_FP_ADD_LAT-1];
  assign at_add_elu_positive = early_elu_positive[MEL_FP_ADD_LAT-1];
  assign at_add_exp = early_exp[MEL_FP_ADD_LAT-1];
  assign at_add_segment = early_segment[MEL_FP_ADD_LAT-1];
  assign at_add_direct = at_add_elu_positive ? offset_sum : early_direct[MEL_FP_ADD_LAT-1];

  // exp step 1: classify y, fixed point, n and f
  logic [FixedWidth-1:0] y_fixed;
  logic [7:0] n_rounded;
  logic signed [FracBits:0] f_fixed;
  special_e y_special;
  logic y_small;

  always_comb begin
    y_fixed   = '0;
    y_small   = 1'b0;
    y_special = SPECIAL_NONE;
    if (scaled[30:23] == 8'hFF && scaled[22:0] != 23'd0) begin
      y_special = SPECIAL_NAN;
    end else if (!scaled[31] && scaled[30:23] >= 8'd134) begin
      y_special = SPECIAL_INF;
    end else if (scaled[31] && (scaled[30:23] > 8'd134 ||
                                (scaled[30:23] == 8'd134 && scaled[22:0] > 23'h16_0000))) begin
      y_special = SPECIAL_ZERO;
    end else if (scaled[30:23] < 8'd120) begin
      y_small = 1'b1;
    end else begin
      y_fixed = FixedWidth'({1'b1, scaled[22:0]}) << (scaled[30:23] - 8'd120);
    end
  end

  assign n_rounded = 8'((y_fixed + (FixedWidth'(1) << (FracBits - 1))) >> FracBits);
  assign f_fixed   = (FracBits + 1)'(y_fixed) - (FracBits + 1)'({n_rounded, {FracBits{1'b0}}});

  logic s1_quad;
  logic s1_exp;
  logic [5:0] s1_segment;
  fp32_t s1_direct;
  fp32_t s1_offset_sum;
  fp32_t s1_y;
  logic s1_small;
  special_e s1_special;
  logic [7:0] s1_n;
  logic signed [FracBits:0] s1_f;

  always_ff @(posedge clk) begin
    s1_quad <= at_add_quad;
    s1_exp <= at_add_exp;
    s1_segment <= at_add_segment;
    s1_direct <= at_add_direct;
    s1_offset_sum <= offset_sum;
    s1_y <= scaled;
    s1_small <= y_small;
    s1_special <= y_special;
    s1_n <= n_rounded;
    s1_f <= f_fixed;
  end

  // the table row is read in step 1 and arrives with step 2
  assign table_rd = s1_quad;
  assign table_segment = s1_segment;

  // exp step 2: i and t
  logic f_negative;
  logic [FracBits-1:0] f_magnitude;
  logic [5:0] i_rounded;
  logic signed [24:0] t_fixed;
  logic [23:0] t_magnitude;

  assign f_negative = s1_f[FracBits];
  assign f_magnitude = FracBits'(f_negative ? -s1_f : s1_f);
  assign i_rounded = 6'((f_magnitude + (FracBits'(1) << 23)) >> 24);
  assign t_fixed = 25'(f_magnitude) - 25'({i_rounded, 24'd0});
  assign t_magnitude = 24'(t_fixed[24] ? -t_fixed : t_fixed);

  logic s2_quad;
  logic s2_exp;
  fp32_t s2_direct;
  fp32_t s2_offset_sum;
  fp32_t s2_y;
  logic s2_small;
  special_e s2_special;
  logic signed [8:0] s2_n;
  logic signed [6:0] s2_i;
  logic s2_t_sign;
  logic [23:0] s2_t_magnitude;

  always_ff @(posedge clk) begin
    s2_quad <= s1_quad;
    s2_exp <= s1_exp;
    s2_direct <= s1_direct;
    s2_offset_sum <= s1_offset_sum;
    s2_y <= s1_y;
    s2_small <= s1_small;
    s2_special <= s1_special;
    s2_n <= s1_y[31] ? -9'(s1_n) : 9'(s1_n);
    s2_i <= (s1_y[31] ^ f_negative) ? -7'(i_rounded) : 7'(i_rounded);
    s2_t_sign <= s1_y[31] ^ f_negative ^ t_fixed[24];
    s2_t_magnitude <= t_magnitude;
  end

  // exp step 3: t to fp32 and the coefficients
  logic [4:0] t_lead;
  fp32_t t_exp;
  logic [6:0] row;

  mel_fp_lzc #(
      .WIDTH(24)
  ) u_t_lzc (
      .value(s2_t_magnitude),
      .count(t_lead)
  );

  always_comb begin
    if (s2_small) begin
      t_exp = s2_y;
    end else if (s2_t_magnitude == '0) begin
      t_exp = 32'd0;
    end else begin
      t_exp[31] = s2_t_sign;
      t_exp[30:23] = 8'(8'd120 - 8'(t_lead));
      t_exp[22:0] = 23'(s2_t_magnitude << t_lead);
    end
  end

  assign row = 7'(s2_i + 7'sd32);

  // rows past 64 are never addressed, and the zero fill keeps every read inside the array
  fp32_t e0_rows[128];
  fp32_t e1_rows[128];
  fp32_t e2_rows[128];

  for (genvar n = 0; n < 128; n++) begin : g_rows
    if (n < 65) begin : g_row
      assign e0_rows[n] = mel_tables_pkg::MEL_EXP_E0[n];
      assign e1_rows[n] = mel_tables_pkg::MEL_EXP_E1[n];
      assign e2_rows[n] = mel_tables_pkg::MEL_EXP_E2[n];
    end else begin : g_pad
      assign e0_rows[n] = '0;
      assign e1_rows[n] = '0;
      assign e2_rows[n] = '0;
    end
  end

  fp32_t s3_t;
  fp32_t s3_c2;
  fp32_t s3_c1;
  fp32_t s3_c0;
  logic s3_quad;
  logic s3_exp;
  fp32_t s3_direct;
  special_e s3_special;
  logic signed [8:0] s3_n;

  always_ff @(posedge clk) begin
    s3_quad <= s2_quad;
    s3_exp <= s2_exp;
    s3_direct <= s2_direct;
    s3_special <= s2_special;
    s3_n <= s2_small ? 9'sd0 : s2_n;
    if (s2_quad) begin
      s3_t  <= s2_offset_sum;
      s3_c0 <= quad_row[31:0];
      s3_c1 <= quad_row[63:32];
      s3_c2 <= quad_row[95:64];
    end else begin
      s3_t  <= t_exp;
      s3_c0 <= e0_rows[row];
      s3_c1 <= e1_rows[row];
      s3_c2 <= e2_rows[row];
    end
  end

  // polynomial
  fp32_t inner;
  fp32_t poly;
  fp32_t poly_t [MEL_FP_FMA_LAT];
  fp32_t poly_c0[MEL_FP_FMA_LAT];

  mel_fp_fma u_inner (
      .clk(clk),
      .a  (s3_c2),
      .b  (s3_t),
      .c  (s3_c1),
      .y  (inner)
  );

  always_ff @(posedge clk) begin
    poly_t[0]  <= s3_t;
    poly_c0[0] <= s3_c0;
    for (int stage = 1; stage < MEL_FP_FMA_LAT; stage++) begin
      poly_t[stage]  <= poly_t[stage-1];
      poly_c0[stage] <= poly_c0[stage-1];
    end
  end

  mel_fp_fma u_outer (
      .clk(clk),
      .a  (inner),
      .b  (poly_t[MEL_FP_FMA_LAT-1]),
      .c  (poly_c0[MEL_FP_FMA_LAT-1]),
      .y  (poly)
  );

  // side band across the polynomial
  localparam int unsigned PolyLat = 2 * MEL_FP_FMA_LAT;

  logic [PolyLat-1:0] late_quad;
  logic [PolyLat-1:0] late_exp;
  special_e late_special[PolyLat];
  logic signed [8:0] late_n[PolyLat];
  fp32_t late_direct[PolyLat];

  always_ff @(posedge clk) begin
    late_quad <= {late_quad[PolyLat-2:0], s3_quad};
    late_exp <= {late_exp[PolyLat-2:0], s3_exp};
    late_special[0] <= s3_special;
    late_n[0] <= s3_n;
    late_direct[0] <= s3_direct;
    for (int stage = 1; stage < PolyLat; stage++) begin
      late_special[stage] <= late_special[stage-1];
      late_n[stage] <= late_n[stage-1];
      late_direct[stage] <= late_direct[stage-1];
    end
  end

  // scale by 2^n and pick the result
  logic signed [9:0] scaled_exponent;
  fp32_t exp_result;

  assign scaled_exponent = 10'(poly[30:23]) + 10'(late_n[PolyLat-1]);

  always_comb begin
    case (late_special[PolyLat-1])
      SPECIAL_NAN:  exp_result = CanonicalNan;
      SPECIAL_INF:  exp_result = PosInf;
      SPECIAL_ZERO: exp_result = 32'd0;
      default: begin
        if (scaled_exponent <= 10'sd0) begin
          exp_result = 32'd0;
        end else if (scaled_exponent >= 10'sd255) begin
          exp_result = PosInf;
        end else begin
          exp_result = {poly[31], scaled_exponent[7:0], poly[22:0]};
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (late_exp[PolyLat-1]) begin
      y <= exp_result;
    end else if (late_quad[PolyLat-1]) begin
      y <= poly;
    end else begin
      y <= late_direct[PolyLat-1];
    end
  end

`ifndef SYNTHESIS
  if (Latency != InputLat + MEL_FP_ADD_LAT + 3 + PolyLat + 1) begin : g_latency_check
    $error("mel_fmap_lane latency is %0d", InputLat + MEL_FP_ADD_LAT + 3 + PolyLat + 1);
  end

  if (MEL_FP_ADD_LAT != MEL_FP_MUL_LAT) begin : g_align_check
    $error("mel_fmap_lane needs equal add and multiply latencies");
  end
`endif

endmodule
