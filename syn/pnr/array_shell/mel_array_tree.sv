// Layout stand-in for the readout tree of one column, which is laid out alone.
module mel_array_tree (
    input logic clk,
    input logic [31:0] x[16],
    output logic [31:0] y
);

  always_ff @(posedge clk) begin
    y <= x[0] ^ x[1] ^ x[2] ^ x[3] ^ x[4] ^ x[5] ^ x[6] ^ x[7] ^ x[8] ^ x[9] ^ x[10] ^ x[11] ^
        x[12] ^ x[13] ^ x[14] ^ x[15];
  end

endmodule
