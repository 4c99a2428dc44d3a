module mel_burst_split
  import mel_pkg::*;
#(
    parameter int unsigned LenW = $clog2(MEL_MAX_BURST)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // request load and burst step
    input  logic                   load,
    /* verilator lint_off UNUSEDSIGNAL */  // requests are line aligned
    input  logic [ MEL_ADDR_W-1:0] load_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [MEL_BEATS_W-1:0] load_beats,
    input  logic                   step,
    // next burst
    output logic                   active,
    output logic [ MEL_ADDR_W-1:0] addr,
    output logic [         LenW:0] beats,
    output logic                   last
);

  localparam int unsigned LineW = $clog2(MEL_AXI_DATA_W / 8);
  localparam int unsigned PageBitsW = 12;

  typedef logic [LenW:0] burst_beats_t;

  logic [MEL_ADDR_W-1:LineW] line;
  logic [MEL_BEATS_W-1:0] remaining;
  burst_beats_t load_to_boundary;
  logic load_last;
  logic [MEL_BEATS_W-1:0] step_remaining;
  logic step_last;

  // the length and last flag of the next burst are kept in flops, so an issue decision
  // does not wait on the page arithmetic
  assign load_to_boundary = burst_beats_t'(MEL_MAX_BURST) - burst_beats_t'(load_addr[PageBitsW-1:LineW]);
  assign load_last = load_beats <= MEL_BEATS_W'(load_to_boundary);
  assign step_remaining = remaining - MEL_BEATS_W'(beats);
  assign step_last = step_remaining <= MEL_BEATS_W'(MEL_MAX_BURST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (load) begin
      active <= 1'b1;
    end else if (step && last) begin
      active <= 1'b0;
    end
  end

  // bursts after the first start on a 4 KiB boundary
  always_ff @(posedge clk) begin
    if (load) begin
      line <= load_addr[MEL_ADDR_W-1:LineW];
      remaining <= load_beats;
      last <= load_last;
      beats <= load_last ? burst_beats_t'(load_beats) : load_to_boundary;
    end else if (step) begin
      line <= {line[MEL_ADDR_W-1:PageBitsW] + 1'b1, (PageBitsW - LineW)'(0)};
      remaining <= step_remaining;
      last <= step_last;
      beats <= step_last ? burst_beats_t'(step_remaining) : burst_beats_t'(MEL_MAX_BURST);
    end
  end

  assign addr = {line, LineW'(0)};

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  a_step_active :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> active)
  else $error("mel_burst_split: step with no burst waiting");

  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !active || (step && last))
  else $error("mel_burst_split: load over a request still splitting");

  a_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> beats != '0
      && 32'(beats) + 32'(addr[PageBitsW-1:LineW]) <= MEL_MAX_BURST
      && (last == (MEL_BEATS_W'(beats) == remaining)))
  else $error("mel_burst_split: burst of %0d beats crosses 4 KiB or ends early", beats);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
