/* verilator lint_off UNUSEDSIGNAL */  // a monitor takes whole role arrays and reads some entries
module mel_prof_sva
  import mel_pkg::*;
#(
    parameter int unsigned COUNT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [MEL_NUM_SLOTS-1:0] commit_hit,
    input logic [MEL_NUM_SLOTS-1:0] committed,
    input logic [MEL_NUM_SLOTS-1:0] old_valid,
    input logic [MEL_NUM_SLOTS-1:0] pend_valid,
    input logic [1:0] current[MEL_NUM_SLOTS],
    input logic [1:0] old[MEL_NUM_SLOTS],
    input logic [COUNT_W-1:0] count[MEL_NUM_BUFS],
    input logic acq_take,
    input logic [MEL_BUF_W-1:0] acq_buf,
    input logic rel_valid,
    input logic [MEL_BUF_W-1:0] rel_buf,
    input logic param0_write,
    input logic eps_write,
    input logic table_write,
    input logic [MEL_BUF_W-1:0] write_buf
);

  localparam int unsigned Slots = MEL_NUM_SLOTS;
  localparam int unsigned Bufs = MEL_NUM_BUFS;
  localparam int unsigned PerSlot = MEL_BUFS_PER_SLOT;

  int held[Bufs];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < Bufs; b++) begin
        held[b] <= 0;
      end
    end else begin
      for (int b = 0; b < Bufs; b++) begin
        held[b] <= held[b] + int'(acq_take && acq_buf == MEL_BUF_W'(b))
            - int'(rel_valid && rel_buf == MEL_BUF_W'(b));
      end
    end
  end

  logic [Slots-1:0] drained;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      drained[s] = !old_valid[s] || count[s*PerSlot+int'(old[s])] == '0;
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  a_write_unheld :
  assert property (@(posedge clk) disable iff (!rst_n)
      param0_write || eps_write || table_write |->
      count[write_buf] == '0 && !(acq_take && acq_buf == write_buf))
  else $error("mel_prof_sva: staging write to buffer %0d, which is referenced", write_buf);

  for (genvar b = 0; b < Bufs; b++) begin : g_buf
    localparam int unsigned Slot = b / PerSlot;
    localparam logic [1:0] Role = 2'(b % PerSlot);

    a_held_role :
    assert property (@(posedge clk) disable iff (!rst_n)
        count[b] != '0 |->
        (committed[Slot] && current[Slot] == Role) || (old_valid[Slot] && old[Slot] == Role))
    else $error("mel_prof_sva: buffer %0d is referenced but neither current nor old", b);

    a_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        held[b] >= 0 && held[b] < 2 ** COUNT_W |-> int'(count[b]) == held[b])
    else $error("mel_prof_sva: buffer %0d count %0d, %0d references held", b, count[b], held[b]);
  end

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    a_retire_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        pend_valid[s] && drained[s] ##1 !commit_hit[s] |=> !pend_valid[s])
    else $error("mel_prof_sva: slot %0d commit pending two cycles after its old buffer drained", s);
  end
  /* verilator lint_on SYNCASYNCNET */

  c_retire_after_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      pend_valid[0] && old_valid[0] && !drained[0] ##1 drained[0] ##1 !pend_valid[0]);

endmodule

bind mel_prof mel_prof_sva #(.COUNT_W(CountW)) u_prof_sva (.*);
