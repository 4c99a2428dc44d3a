/* verilator lint_off UNUSEDSIGNAL */
module mel_cover_prof
  import mel_pkg::*;
#(
    parameter int unsigned COUNT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [MEL_NUM_SLOTS-1:0] commit_hit,
    input logic [MEL_NUM_SLOTS-1:0] retire,
    input logic [MEL_NUM_SLOTS-1:0] pend_valid,
    input logic [MEL_NUM_SLOTS-1:0] old_valid,
    input logic [1:0] old[MEL_NUM_SLOTS],
    input logic [COUNT_W-1:0] count[MEL_NUM_BUFS]
);

  logic waits_on_old;
  logic retires_after_drain;

  always_comb begin
    waits_on_old = 1'b0;
    retires_after_drain = 1'b0;
    for (int s = 0; s < MEL_NUM_SLOTS; s++) begin
      waits_on_old |= pend_valid[s] && old_valid[s]
          && count[s*MEL_BUFS_PER_SLOT+int'(old[s])] != '0;
      retires_after_drain |= retire[s] && old_valid[s];
    end
  end

  c_prof_supersede :
  cover property (@(posedge clk) rst_n && |(commit_hit & pend_valid));

  c_prof_waits_on_old :
  cover property (@(posedge clk) rst_n && waits_on_old);

  c_prof_retires_after_drain :
  cover property (@(posedge clk) rst_n && retires_after_drain);

endmodule

bind mel_prof mel_cover_prof #(.COUNT_W(CountW)) u_cover_prof (.*);
