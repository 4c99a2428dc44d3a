module mel_rst_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic meta;
  logic stable;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      meta   <= 1'b0;
      stable <= 1'b0;
    end else begin
      meta   <= 1'b1;
      stable <= meta;
    end
  end

  assign rst_n_out = stable;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the assertion samples rst_n_in, which is no logic
  a_release_after_two :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in, 1) && $past(rst_n_in, 2))
  else $error("mel_rst_sync: released without two clean cycles");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
