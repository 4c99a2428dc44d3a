/* verilator lint_off UNUSEDSIGNAL */  // a checker takes whole role arrays and reads some entries
/* verilator lint_off SYNCASYNCNET */  // rst_n also gates the checks, which is no logic
module mel_prof_check
  import mel_pkg::*;
#(
    parameter int unsigned JOBS = 3,
    parameter int unsigned COUNT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [MEL_NUM_SLOTS-1:0] commit_hit,
    input logic [MEL_NUM_SLOTS-1:0] retire,
    input logic [MEL_NUM_SLOTS-1:0] committed,
    input logic [MEL_NUM_SLOTS-1:0] old_valid,
    input logic [MEL_NUM_SLOTS-1:0] pend_valid,
    input logic [1:0] current[MEL_NUM_SLOTS],
    input logic [1:0] old[MEL_NUM_SLOTS],
    input logic [1:0] pending[MEL_NUM_SLOTS],
    input logic [1:0] stage[MEL_NUM_SLOTS],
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
  localparam int unsigned HeldW = COUNT_W + 2;

  // references held by jobs, wider than the unit's counts so that a wrap shows
  logic [HeldW-1:0] held[Bufs];
  logic [HeldW-1:0] held_total;
  logic [9:0] held_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < Bufs; b++) begin
        held[b] <= '0;
      end
      held_total <= '0;
    end else begin
      for (int b = 0; b < Bufs; b++) begin
        held[b] <= held[b] + HeldW'(acq_take && acq_buf == MEL_BUF_W'(b))
            - HeldW'(rel_valid && rel_buf == MEL_BUF_W'(b));
      end
      held_total <= held_total + HeldW'(acq_take) - HeldW'(rel_valid);
    end
  end

  always_comb begin
    held_sum = '0;
    for (int b = 0; b < Bufs; b++) begin
      held_sum += 10'(held[b]);
    end
  end

  // jobs release only what they hold, and no more jobs than the scheduler has are admitted
  always_comb begin
    if (rst_n) begin
      if (acq_take) begin
        assume (int'(held_total) < JOBS);
      end
      if (rel_valid) begin
        assume (held[rel_buf] != '0);
      end
    end
  end

  // retirement watch
  logic [Slots-1:0] drained;
  logic [Slots-1:0] drained_seen;
  logic [Slots-1:0] quiet_after_drain;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      drained[s] = !old_valid[s] || count[s*PerSlot+int'(old[s])] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_seen <= '0;
      quiet_after_drain <= '0;
    end else begin
      drained_seen <= pend_valid & drained;
      quiet_after_drain <= drained_seen & ~commit_hit;
    end
  end

  logic staged_write;

  assign staged_write = param0_write || eps_write || table_write;

  // properties
  a_write_unheld :
  assert property (@(posedge clk) !rst_n || !staged_write ||
                   (count[write_buf] == '0 && !(acq_take && acq_buf == write_buf)));

  a_total_bound :
  assert property (@(posedge clk) !rst_n || (10'(held_total) == held_sum && int'(held_total) <= JOBS));

  for (genvar b = 0; b < Bufs; b++) begin : g_buf
    localparam int unsigned Slot = b / PerSlot;
    localparam logic [1:0] Role = 2'(b % PerSlot);

    a_held_role :
    assert property (@(posedge clk) !rst_n || count[b] == '0 ||
                     (committed[Slot] && current[Slot] == Role) ||
                     (old_valid[Slot] && old[Slot] == Role));

    a_count_exact :
    assert property (@(posedge clk) !rst_n || (HeldW'(count[b]) == held[b] && int'(held[b]) <= JOBS));
  end

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    a_retire_bound :
    assert property (@(posedge clk) !rst_n || !quiet_after_drain[s] || !pend_valid[s]);

    // lemmas that make the properties inductive
    a_roles_distinct :
    assert property (@(posedge clk) !rst_n ||
                     ((!committed[s] || current[s] != stage[s]) &&
                      (!pend_valid[s] || (pending[s] != stage[s] &&
                                          (!committed[s] || pending[s] != current[s]))) &&
                      (!old_valid[s] || (old[s] != stage[s] && old[s] != current[s] &&
                                         (!pend_valid[s] || old[s] != pending[s]) && committed[s]))));
  end

  c_drain_retire :
  cover property (@(posedge clk) rst_n && quiet_after_drain[0] && old_valid[0]);

endmodule

bind mel_prof mel_prof_check #(
    .JOBS(CFG.num_jobs),
    .COUNT_W(CountW)
) u_prof_check (
    .*
);
