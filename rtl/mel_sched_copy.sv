module mel_sched_copy
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    // migrations waiting for the sequencer
    input  logic            [                               CFG.num_jobs-1:0] waiting,
    input  logic            [                               CFG.num_jobs-1:0] job_stop,
    output logic            [$clog2(CFG.num_jobs > 1 ? CFG.num_jobs : 2)-1:0] claim_job,
    /* verilator lint_off UNUSEDSIGNAL */  // host tag, state and counts are not copied
    input  mel_ctx_fields_t                                                   claim_fields,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [                                 MEL_ADDR_W-1:0] claim_dest,
    output logic                                                              release_valid,
    output logic            [                                  MEL_JOB_W-1:0] release_job,
    // copy tasks towards the page pool
    output logic                                                              copy_valid,
    input  logic                                                              copy_ready,
    output logic            [                                  MEL_JOB_W-1:0] copy_job,
    output logic            [                                 MEL_HEAD_W-1:0] copy_head,
    output logic                                                              copy_dim128,
    output logic            [                                 MEL_ADDR_W-1:0] copy_fill_area,
    output logic            [                                 MEL_ADDR_W-1:0] copy_spill_area
);

  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned EntryW = NumJobs > 1 ? $clog2(NumJobs) : 1;
  localparam int unsigned NumHeads = MEL_MAX_HEADS;

  typedef logic [EntryW-1:0] job_idx_t;

  logic                      owner_valid_q;
  job_idx_t                  owner_q;
  logic     [  NumHeads-1:0] todo_q;
  logic     [  NumHeads-1:0] select_q;
  logic                      dim128_q;
  logic     [MEL_ADDR_W-1:0] area_a_q;
  logic     [MEL_ADDR_W-1:0] area_b_q;
  logic     [MEL_ADDR_W-1:0] dest_q;
  job_idx_t                  claim_ptr_q;
  logic                      claim_any;
  job_idx_t                  claim_idx;

  // claim, round robin over waiting migrations
  mel_sched_rr #(
      .N(NumJobs),
      .W(EntryW)
  ) u_claim_rr (
      .request(waiting),
      .pointer(claim_ptr_q),
      .any    (claim_any),
      .grant  (claim_idx)
  );

  logic claim_valid;

  assign claim_valid = !owner_valid_q && claim_any;
  assign claim_job   = claim_idx;

  // heads with a state to copy
  logic [NumHeads-1:0] claim_todo;

  assign claim_todo = NumHeads'((33'd1 << claim_fields.head_count) - 33'd1) & ~claim_fields.fresh;

  // next head, lowest first
  logic [MEL_HEAD_W-1:0] next_head;

  always_comb begin
    next_head = '0;
    for (int h = NumHeads - 1; h >= 0; h--) begin
      if (todo_q[h]) begin
        next_head = MEL_HEAD_W'(h);
      end
    end
  end

  logic owner_stop;
  logic copy_fire;

  assign owner_stop      = job_stop[owner_q];
  assign copy_valid      = owner_valid_q && todo_q != '0 && !owner_stop;
  assign copy_fire       = copy_valid && copy_ready;
  assign copy_job        = MEL_JOB_W'(owner_q);
  assign copy_head       = next_head;
  assign copy_dim128     = dim128_q;
  assign copy_fill_area  = select_q[next_head] ? area_b_q : area_a_q;
  assign copy_spill_area = dest_q;
  assign release_valid   = owner_valid_q && (todo_q == '0 || owner_stop);
  assign release_job     = MEL_JOB_W'(owner_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid_q <= 1'b0;
      owner_q       <= '0;
      todo_q        <= '0;
      claim_ptr_q   <= '0;
    end else if (claim_valid) begin
      owner_valid_q <= 1'b1;
      owner_q       <= claim_idx;
      todo_q        <= claim_todo;
      claim_ptr_q   <= claim_idx + 1'b1;
    end else if (release_valid) begin
      owner_valid_q <= 1'b0;
      todo_q        <= '0;
    end else if (copy_fire) begin
      todo_q[next_head] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (claim_valid) begin
      select_q <= claim_fields.select;
      dim128_q <= claim_fields.dim128;
      area_a_q <= claim_fields.area_a;
      area_b_q <= claim_fields.area_b;
      dest_q   <= claim_dest;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  a_owner_waits :
  assert property (@(posedge clk) disable iff (!rst_n) owner_valid_q |-> waiting[owner_q])
  else $error("mel_sched: copy owner %0d left the copy state", owner_q);

  a_copy_head_todo :
  assert property (@(posedge clk) disable iff (!rst_n) copy_valid |-> todo_q[copy_head])
  else $error("mel_sched: copy of head %0d not pending", copy_head);

  a_release_not_copy :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> !copy_fire)
  else $error("mel_sched: copy granted in the release cycle");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
