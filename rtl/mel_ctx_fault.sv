module mel_ctx_fault
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter int unsigned SetPorts = 3
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [ SetPorts-1:0] set_valid,
    input  logic [MEL_CTX_W-1:0] set_ctx    [SetPorts],
    input  logic                 clear_valid,
    input  logic [MEL_CTX_W-1:0] clear_ctx,
    input  logic [MEL_CTX_W-1:0] read_ctx,
    output logic                 read_fault
);

  localparam int unsigned Contexts = CFG.num_ctx;
  localparam int unsigned IndexW = (Contexts > 1) ? $clog2(Contexts) : 1;

  typedef logic [IndexW-1:0] index_t;

  logic [Contexts-1:0] fault_bits;

  function automatic logic in_range(input logic [MEL_CTX_W-1:0] ctx);
    return 32'(ctx) < Contexts;
  endfunction

  // a set wins over a clear of the same context in one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_bits <= '0;
    end else begin
      if (clear_valid && in_range(clear_ctx)) begin
        fault_bits[index_t'(clear_ctx)] <= 1'b0;
      end
      for (int port = 0; port < SetPorts; port++) begin
        if (set_valid[port] && in_range(set_ctx[port])) begin
          fault_bits[index_t'(set_ctx[port])] <= 1'b1;
        end
      end
    end
  end

  // registered read, the bit as of the end of the request cycle
  logic [MEL_CTX_W-1:0] read_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ctx_q <= '0;
    end else begin
      read_ctx_q <= read_ctx;
    end
  end

  assign read_fault = in_range(read_ctx_q) && fault_bits[index_t'(read_ctx_q)];

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  for (genvar port = 0; port < SetPorts; port++) begin : g_set_check
    a_set_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) set_valid[port] |-> 32'(set_ctx[port]) < Contexts)
    else $error("mel_ctx_fault: set of context %0d outside the table", set_ctx[port]);
  end

  a_clear_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> 32'(clear_ctx) < Contexts)
  else $error("mel_ctx_fault: clear of context %0d outside the table", clear_ctx);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
