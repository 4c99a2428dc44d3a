module mel_array_tree (
    input  logic        clk,
    input  logic [31:0] x  [16],
    output logic [31:0] y
);

  logic [31:0] level1[8];
  logic [31:0] level2[4];
  logic [31:0] level3[2];

  for (genvar m = 0; m < 8; m++) begin : g_level1
    mel_fp_add u_add (
        .clk(clk),
        .a  (x[2*m]),
        .b  (x[2*m+1]),
        .y  (level1[m])
    );
  end

  for (genvar m = 0; m < 4; m++) begin : g_level2
    mel_fp_add u_add (
        .clk(clk),
        .a  (level1[2*m]),
        .b  (level1[2*m+1]),
        .y  (level2[m])
    );
  end

  for (genvar m = 0; m < 2; m++) begin : g_level3
    mel_fp_add u_add (
        .clk(clk),
        .a  (level2[2*m]),
        .b  (level2[2*m+1]),
        .y  (level3[m])
    );
  end

  mel_fp_add u_level4 (
      .clk(clk),
      .a  (level3[0]),
      .b  (level3[1]),
      .y  (y)
  );

endmodule
