module mel_norm_recip
  import mel_pkg::*;
(
    input  logic  clk,
    input  fp32_t d,
    output fp32_t r
);

  localparam fp32_t One = 32'h3F80_0000;
  localparam fp32_t CanonicalNan = 32'h7FC0_0000;

  // special cases and seed
  logic d_nan;
  logic d_zero;
  logic d_inf;
  logic [8:0] seed_exponent;
  fp32_t seed;
  fp32_t special;

  assign d_nan = (d[30:23] == 8'hFF) && (d[22:0] != 23'd0);
  assign d_inf = (d[30:23] == 8'hFF) && (d[22:0] == 23'd0);
  assign d_zero = (d[30:23] == 8'd0);
  assign seed_exponent = 9'd253 - 9'(d[30:23]);

  always_comb begin
    if (seed_exponent[8] || seed_exponent == 9'd0) begin
      seed = {d[31], 31'd0};
    end else begin
      seed = {d[31], seed_exponent[7:0], mel_tables_pkg::MEL_RECIP_SEED[d[22:16]]};
    end
    if (d_nan) begin
      special = CanonicalNan;
    end else if (d_zero) begin
      special = {d[31], 8'hFF, 23'd0};
    end else begin
      special = {d[31], 31'd0};
    end
  end

  fp32_t s0_d;
  fp32_t s0_y;
  fp32_t s0_special;
  logic  s0_bypass;

  always_ff @(posedge clk) begin
    s0_d <= d;
    s0_y <= seed;
    s0_special <= special;
    s0_bypass <= d_nan || d_zero || d_inf;
  end

  // two newton steps, each h = fma(-d, y, 1) then y = fma(y, h, y)
  localparam int unsigned StepLat = 2 * MEL_FP_FMA_LAT;

  fp32_t step_d[2];
  fp32_t step_y[3];
  fp32_t step_h[2];
  fp32_t d_line[StepLat];
  fp32_t y_line[2][MEL_FP_FMA_LAT];
  logic [2*StepLat-1:0] bypass_line;
  fp32_t special_line[2*StepLat];

  assign step_d[0] = s0_d;
  assign step_d[1] = d_line[StepLat-1];
  assign step_y[0] = s0_y;

  always_ff @(posedge clk) begin
    d_line[0] <= s0_d;
    for (int stage = 1; stage < StepLat; stage++) d_line[stage] <= d_line[stage-1];
  end

  for (genvar step = 0; step < 2; step++) begin : g_newton
    mel_fp_fma u_residual (
        .clk(clk),
        .a  ({~step_d[step][31], step_d[step][30:0]}),
        .b  (step_y[step]),
        .c  (One),
        .y  (step_h[step])
    );

    always_ff @(posedge clk) begin
      y_line[step][0] <= step_y[step];
      for (int stage = 1; stage < MEL_FP_FMA_LAT; stage++) begin
        y_line[step][stage] <= y_line[step][stage-1];
      end
    end

    mel_fp_fma u_update (
        .clk(clk),
        .a  (y_line[step][MEL_FP_FMA_LAT-1]),
        .b  (step_h[step]),
        .c  (y_line[step][MEL_FP_FMA_LAT-1]),
        .y  (step_y[step+1])
    );
  end

  always_ff @(posedge clk) begin
    bypass_line <= {bypass_line[2*StepLat-2:0], s0_bypass};
    special_line[0] <= s0_special;
    for (int stage = 1; stage < 2 * StepLat; stage++) begin
      special_line[stage] <= special_line[stage-1];
    end
  end

  assign r = bypass_line[2*StepLat-1] ? special_line[2*StepLat-1] : step_y[2];

endmodule
