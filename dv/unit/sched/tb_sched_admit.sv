module tb_sched_admit;
  import mel_pkg::*;

  localparam mel_cfg_t CFG = MEL_CFG_DEFAULT;
  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned EntryW = NumJobs > 1 ? $clog2(NumJobs) : 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  logic alloc_fire = 1'b0;
  logic [MEL_JOB_W-1:0] alloc_idx = '0;
  logic order_push_ready;
  logic [NumJobs-1:0] landed = '0;
  logic [NumJobs-1:0] desc_err = '0;
  logic [NumJobs-1:0] is_cmd = '0;
  logic [NumJobs-1:0] cmd_rsvd = '0;
  mel_alloc_t alloc_q[NumJobs];
  mel_desc_t desc_q[NumJobs];
  mel_prof_acq_t prof_acq;
  logic [MEL_NUM_SQ-1:0] sq_halted = '0;
  logic [NumJobs-1:0] ext_landed = '0;
  logic [NumJobs-1:0] ext_err = '0;
  mel_ext_desc_t ext_q[NumJobs];
  logic ext_req_valid;
  mel_ext_req_t ext_req;
  logic ext_rsp_valid;
  mel_ext_rsp_t ext_rsp;
  logic ext_copy_valid;
  logic [EntryW-1:0] ext_copy_from;
  logic drop_valid;
  logic [EntryW-1:0] drop_idx;
  logic prof_acq_valid;
  logic [MEL_SLOT_W-1:0] prof_acq_slot;
  logic ctx_lookup_valid;
  mel_ctx_lookup_t ctx_lookup;
  logic adm_fire;
  logic [EntryW-1:0] adm_idx;
  mel_err_e adm_code;
  logic adm_needs_lookup;
  logic adm_acquire;
  logic adm_global;
  logic adm_aborts;
  logic [15:0] adm_ctx;

  mel_sched_admit #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_fire      (alloc_fire),
      .alloc_idx       (alloc_idx),
      .order_push_ready(order_push_ready),
      .landed          (landed),
      .desc_err        (desc_err),
      .is_cmd          (is_cmd),
      .cmd_rsvd        (cmd_rsvd),
      .alloc_q         (alloc_q),
      .desc_q          (desc_q),
      .prof_acq        (prof_acq),
      .sq_halted       (sq_halted),
      .ext_landed      (ext_landed),
      .ext_err         (ext_err),
      .ext_q           (ext_q),
      .ext_req_valid   (ext_req_valid),
      .ext_req         (ext_req),
      .ext_rsp_valid   (ext_rsp_valid),
      .ext_rsp         (ext_rsp),
      .ext_copy_valid  (ext_copy_valid),
      .ext_copy_from   (ext_copy_from),
      .drop_valid      (drop_valid),
      .drop_idx        (drop_idx),
      .prof_acq_valid  (prof_acq_valid),
      .prof_acq_slot   (prof_acq_slot),
      .ctx_lookup_valid(ctx_lookup_valid),
      .ctx_lookup_ready(1'b1),
      .ctx_lookup      (ctx_lookup),
      .adm_fire        (adm_fire),
      .adm_idx         (adm_idx),
      .adm_code        (adm_code),
      .adm_needs_lookup(adm_needs_lookup),
      .adm_acquire     (adm_acquire),
      .adm_global      (adm_global),
      .adm_aborts      (adm_aborts),
      .adm_ctx         (adm_ctx)
  );

  // profile slots as the profile unit answers them
  bit slot_committed[MEL_NUM_SLOTS];
  bit slot_fp8_in[MEL_NUM_SLOTS];
  bit slot_fp8_out[MEL_NUM_SLOTS];

  always_comb begin
    prof_acq = '0;
    prof_acq.committed = slot_committed[prof_acq_slot];
    prof_acq.version = slot_committed[prof_acq_slot] ? MEL_VER_W'(7) : '0;
    prof_acq.params.fp8_in = slot_fp8_in[prof_acq_slot];
    prof_acq.params.fp8_out = slot_fp8_out[prof_acq_slot];
  end

  // the fetch side answers in the cycle it is asked
  mel_ext_way_e answer_way = MEL_EXT_READ;
  int answer_job = 0;

  assign ext_rsp_valid = ext_req_valid;
  assign ext_rsp = '{way: answer_way, job: MEL_JOB_W'(answer_job)};

  // what the dut did
  typedef struct {
    int unsigned idx;
    mel_err_e code;
    bit acquire;
  } adm_t;
  adm_t admitted[$];
  int unsigned dropped[$];
  mel_ext_req_t asked[$];
  int unsigned copied[$];

  // asks answered with an entry that is allocated in the same cycle and still holds the
  // allocation of another ring or of a posted command
  int unsigned taken_in_alloc = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ext_req_valid && ext_rsp.way == MEL_EXT_TAKE && alloc_fire && alloc_idx == ext_rsp.job &&
          (alloc_q[int'(ext_rsp.job)].sq != ext_req.sq || alloc_q[int'(ext_rsp.job)].is_cmd))
        taken_in_alloc++;
      if (adm_fire) admitted.push_back('{idx: adm_idx, code: adm_code, acquire: adm_acquire});
      if (adm_fire && prof_acq_valid != adm_acquire) fail("profile taken apart from admission");
      if (drop_valid) dropped.push_back(drop_idx);
      if (ext_req_valid) asked.push_back(ext_req);
      if (ext_copy_valid) copied.push_back(ext_copy_from);
    end
  end

  function automatic void fail(input string msg);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $error("%s", msg);
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // stimulus
  function automatic mel_desc_t job_desc(input int slot, input bit ext);
    mel_desc_t d;
    d = '0;
    d.ctx = 16'd5;
    d.slot = 3'(slot);
    d.head0 = 5'd0;
    d.head_count = 6'd4;
    d.tokens = 13'd16;
    d.host_tag = 32'h1234;
    d.ext = ext;
    d.q_addr = 64'h1_0000_0000;
    d.k_addr = 64'h2_0000_0000;
    d.v_addr = 64'h3_0000_0000;
    d.g_addr = 64'h4_0000_0000;
    d.o_addr = 64'h5_0000_0000;
    d.head_stride = 32'h1000;
    d.token_stride = 32'h100;
    return d;
  endfunction

  function automatic mel_ext_desc_t good_ext();
    mel_ext_desc_t e;
    e = '0;
    e.opcode = MEL_OPCODE_EXT;
    e.q_scale = 64'h6_0000_0000;
    e.k_scale = 64'h6_0001_0000;
    e.v_scale = 64'h6_0002_0000;
    e.o_scale = 64'h6_0003_0000;
    e.fp8_head_stride = 32'h800;
    e.fp8_token_stride = 32'h80;
    return e;
  endfunction

  // the entry flags that a new allocation clears
  task automatic clear_entry(input int j);
    landed[j] <= 1'b0;
    desc_err[j] <= 1'b0;
    is_cmd[j] <= 1'b0;
    cmd_rsvd[j] <= 1'b0;
    ext_landed[j] <= 1'b0;
    ext_err[j] <= 1'b0;
  endtask

  function automatic mel_alloc_t ring_alloc(input int sq, input int index);
    return '{is_cmd: 1'b0, sq: 2'(sq), sq_index: MEL_RING_W'(index), cq: 2'(sq), cmd: '0};
  endfunction

  task automatic alloc(input int j, input int sq, input int index);
    @(posedge clk);
    alloc_fire <= 1'b1;
    alloc_idx  <= MEL_JOB_W'(j);
    clear_entry(j);
    alloc_q[j] <= ring_alloc(sq, index);
    @(posedge clk);
    alloc_fire <= 1'b0;
  endtask

  // a posted command lands with its allocation
  task automatic post_cmd(input int j, input mel_cmd_op_e op);
    @(posedge clk);
    alloc_fire <= 1'b1;
    alloc_idx  <= MEL_JOB_W'(j);
    clear_entry(j);
    landed[j] <= 1'b1;
    is_cmd[j] <= 1'b1;
    alloc_q[j] <= '0;
    alloc_q[j].is_cmd <= 1'b1;
    alloc_q[j].cmd.op <= op;
    alloc_q[j].cmd.ctx <= 16'd5;
    desc_q[j] <= '0;
    @(posedge clk);
    alloc_fire <= 1'b0;
  endtask

  // The allocation is driven from the falling edge of the cycle in which the extension is
  // asked, and the entry is written at the rising edge that ends it, as the job table does.
  task automatic alloc_in_ask(input int j, input mel_alloc_t a);
    int waited = 0;
    @(negedge clk);
    while (!ext_req_valid && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    if (!ext_req_valid) begin
      fail($sformatf("no extension asked while entry %0d waited for its allocation", j));
      return;
    end
    alloc_fire <= 1'b1;
    alloc_idx  <= MEL_JOB_W'(j);
    @(posedge clk);
    alloc_fire <= 1'b0;
    clear_entry(j);
    alloc_q[j] <= a;
  endtask

  task automatic land(input int j, input mel_desc_t d, input bit err);
    @(posedge clk);
    desc_q[j]   <= d;
    desc_err[j] <= err;
    landed[j]   <= 1'b1;
  endtask

  task automatic land_ext(input int j, input mel_ext_desc_t e, input bit err);
    @(posedge clk);
    ext_q[j] <= e;
    ext_err[j] <= err;
    ext_landed[j] <= 1'b1;
  endtask

  task automatic expect_admit(input int j, input mel_err_e code, input bit acquire,
                              input string label);
    int waited = 0;
    while (admitted.size() == 0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (admitted.size() == 0) begin
      fail($sformatf("%s: entry %0d not admitted", label, j));
      return;
    end
    if (admitted[0].idx != j || admitted[0].code != code || admitted[0].acquire != acquire)
      fail($sformatf(
           "%s: entry %0d admitted with %s%s, expected entry %0d with %s%s",
           label,
           admitted[0].idx,
           admitted[0].code.name(),
           admitted[0].acquire ? " and a profile" : "",
           j,
           code.name(),
           acquire ? " and a profile" : ""
           ));
    void'(admitted.pop_front());
  endtask

  task automatic expect_quiet(input string label);
    wait_cycles(20);
    if (admitted.size() != 0)
      fail($sformatf("%s: entry %0d admitted early", label, admitted[0].idx));
  endtask

  // ask number k names the entry and ring slot of the first slot
  task automatic check_ask(input string label, input int k, input int j, input int sq,
                           input int index);
    if (asked[k].job != MEL_JOB_W'(j) || asked[k].sq != 2'(sq) ||
        asked[k].sq_index != MEL_RING_W'(index))
      fail($sformatf("%s: extension asked for %p", label, asked[k]));
  endtask

  // one descriptor read at SQ_HEAD and landed without error
  task automatic read_single(input int j, input int sq, input int index, input mel_desc_t d,
                             input mel_err_e code, input bit acquire, input string label);
    alloc(j, sq, index);
    land(j, d, 1'b0);
    expect_admit(j, code, acquire, label);
  endtask

  // one pair read at SQ_HEAD, with the extension given
  task automatic read_pair(input int j, input int sq, input int index, input mel_desc_t d,
                           input mel_ext_desc_t e, input bit ext_fail, input mel_err_e code,
                           input bit acquire, input string label);
    int unsigned asks;
    asks = asked.size();
    answer_way = MEL_EXT_READ;
    alloc(j, sq, index);
    land(j, d, 1'b0);
    expect_quiet(label);
    if (asked.size() != asks + 1)
      fail($sformatf("%s: extension asked %0d times", label, asked.size() - asks));
    else check_ask(label, asks, j, sq, index);
    land_ext(j, e, ext_fail);
    expect_admit(j, code, acquire, label);
  endtask

  task automatic test_checks();
    mel_desc_t d;
    mel_ext_desc_t e;

    slot_committed[1] = 1'b1;
    slot_committed[2] = 1'b1;
    slot_fp8_in[2] = 1'b1;
    slot_committed[3] = 1'b1;
    slot_fp8_out[3] = 1'b1;

    // a job without EXT on a BF16 profile asks nothing
    read_single(0, 0, 0, job_desc(1, 1'b0), MEL_ERR_OK, 1'b1, "bf16 job");
    if (asked.size() != 0) fail("bf16 job: extension asked");

    read_pair(1, 0, 1, job_desc(2, 1'b1), good_ext(), 1'b0, MEL_ERR_OK, 1'b1, "fp8 in pair");
    read_pair(2, 0, 3, job_desc(3, 1'b1), good_ext(), 1'b0, MEL_ERR_OK, 1'b1, "fp8 out pair");

    e = good_ext();
    e.opcode = 4'h0;
    read_pair(3, 1, 0, job_desc(2, 1'b1), e, 1'b0, MEL_ERR_BAD_DESC, 1'b0, "extension opcode");

    e = good_ext();
    e.rsvd0[40] = 1'b1;
    read_pair(4, 1, 2, job_desc(2, 1'b1), e, 1'b0, MEL_ERR_BAD_DESC, 1'b0, "extension reserved");

    e = good_ext();
    e.rsvd7[3] = 1'b1;
    read_pair(5, 1, 4, job_desc(2, 1'b1), e, 1'b0, MEL_ERR_BAD_DESC, 1'b0,
              "extension reserved tail");

    e = good_ext();
    e.v_scale = e.v_scale + 64'h20;
    read_pair(6, 1, 6, job_desc(2, 1'b1), e, 1'b0, MEL_ERR_BAD_ALIGN, 1'b0, "scale alignment");

    e = good_ext();
    e.fp8_token_stride = 32'h44;
    read_pair(7, 1, 8, job_desc(2, 1'b1), e, 1'b0, MEL_ERR_BAD_ALIGN, 1'b0, "stride alignment");

    // the first slot's own checks come ahead of the extension's alignment
    d = job_desc(2, 1'b1);
    d.head_count = 6'd0;
    e = good_ext();
    e.q_scale = e.q_scale + 64'h4;
    read_pair(0, 1, 10, d, e, 1'b0, MEL_ERR_BAD_HEADS, 1'b0, "heads before scale alignment");

    // and the extension's reserved bits ahead of the first slot's other checks
    d = job_desc(2, 1'b1);
    d.tokens = 13'd0;
    e = good_ext();
    e.rsvd3[0] = 1'b1;
    read_pair(1, 1, 12, d, e, 1'b0, MEL_ERR_BAD_DESC, 1'b0, "reserved before tokens");

    // EXT against the profile, after the commit check
    read_pair(2, 2, 0, job_desc(1, 1'b1), good_ext(), 1'b0, MEL_ERR_BAD_DESC, 1'b0,
              "ext on bf16 profile");
    read_single(3, 2, 2, job_desc(2, 1'b0), MEL_ERR_BAD_DESC, 1'b0, "fp8 profile without ext");
    read_single(4, 2, 3, job_desc(3, 1'b0), MEL_ERR_BAD_DESC, 1'b0, "fp8 out profile without ext");
    read_pair(5, 2, 4, job_desc(6, 1'b1), good_ext(), 1'b0, MEL_ERR_BAD_PROFILE, 1'b0,
              "ext on an uncommitted slot");

    // a half-published pair
    answer_way = MEL_EXT_MISSING;
    read_single(6, 3, 7, job_desc(2, 1'b1), MEL_ERR_BAD_DESC, 1'b0, "half published");

    // an extension slot and a command with EXT, fetched as descriptors
    alloc(7, 3, 8);
    @(posedge clk);
    is_cmd[7] <= 1'b1;
    alloc_q[7].cmd.op <= mel_cmd_op_e'(MEL_OPCODE_EXT);
    land(7, mel_desc_t'('0), 1'b0);
    expect_admit(7, MEL_ERR_BAD_DESC, 1'b0, "stray extension");
    alloc(0, 3, 9);
    @(posedge clk);
    is_cmd[0] <= 1'b1;
    cmd_rsvd[0] <= 1'b1;
    alloc_q[0].cmd.op <= MEL_CMD_SUSPEND;
    land(0, mel_desc_t'('0), 1'b0);
    expect_admit(0, MEL_ERR_BAD_DESC, 1'b0, "command with reserved bit");
    if (asked.size() != 12) fail($sformatf("%0d extensions asked, expected 12", asked.size()));
  endtask

  task automatic test_take();
    mel_ext_desc_t e;

    slot_committed[2] = 1'b1;
    slot_fp8_in[2] = 1'b1;

    // slot i + 1 already in the table, its descriptor still on the way
    alloc(0, 1, 5);
    alloc(1, 1, 6);
    alloc(2, 1, 7);
    land(0, job_desc(2, 1'b1), 1'b0);
    answer_way = MEL_EXT_TAKE;
    answer_job = 1;
    expect_quiet("take-over before arrival");
    if (asked.size() != 1) fail("take-over: extension not asked once");
    land(2, job_desc(2, 1'b0), 1'b0);
    expect_quiet("take-over, younger entry landed");
    e = good_ext();
    land(1, mel_desc_t'(e), 1'b0);
    expect_admit(0, MEL_ERR_OK, 1'b1, "take-over");
    // the taken entry leaves without admission and the next one follows
    expect_admit(2, MEL_ERR_BAD_DESC, 1'b0, "entry behind the take-over");
    if (dropped.size() != 1 || dropped[0] != 1)
      fail($sformatf("take-over: dropped %p, expected entry 1", dropped));
    if (copied.size() != 1 || copied[0] != 1)
      fail($sformatf("take-over: copied %p, expected entry 1", copied));

    // a failed read of the taken slot fails the pair with DESC_READ
    alloc(3, 2, 0);
    alloc(4, 2, 1);
    land(3, job_desc(2, 1'b1), 1'b0);
    answer_job = 4;
    land(4, mel_desc_t'(good_ext()), 1'b1);
    expect_admit(3, MEL_ERR_DESC_READ, 1'b0, "failed take-over");
    wait_cycles(5);
    if (dropped.size() != 2 || dropped[1] != 4) fail("failed take-over: entry 4 not dropped");

    // a failed extension read does too, and the ring's next entry sees the halt
    answer_way = MEL_EXT_READ;
    alloc(5, 3, 0);
    alloc(6, 3, 2);
    land(5, job_desc(2, 1'b1), 1'b0);
    expect_quiet("extension read error");
    @(posedge clk);
    sq_halted[3] <= 1'b1;
    land_ext(5, good_ext(), 1'b1);
    expect_admit(5, MEL_ERR_DESC_READ, 1'b0, "extension read error");
    land(6, job_desc(2, 1'b1), 1'b0);
    expect_admit(6, MEL_ERR_SQ_HALTED, 1'b0, "behind the extension read error");
    if (asked.size() != 3) fail($sformatf("%0d extensions asked, expected 3", asked.size()));

    // a failed first slot shows no EXT
    @(posedge clk);
    sq_halted[0] <= 1'b1;
    alloc(7, 0, 4);
    land(7, job_desc(2, 1'b1), 1'b1);
    expect_admit(7, MEL_ERR_DESC_READ, 1'b0, "first slot read error");
    if (asked.size() != 3) fail("first slot read error: extension asked");
  endtask

  // slot i + 1 allocated into a reused entry in the cycle that slot i asks for it
  task automatic test_take_alloc();
    int unsigned drops;

    slot_committed[1] = 1'b1;
    slot_committed[2] = 1'b1;
    slot_fp8_in[2] = 1'b1;

    // entry 10 last held a job of ring 2, entry 12 a posted command
    read_single(10, 2, 5, job_desc(1, 1'b0), MEL_ERR_OK, 1'b1, "ring 2 job");
    post_cmd(12, MEL_CMD_SUSPEND);
    expect_admit(12, MEL_ERR_OK, 1'b0, "posted command");

    // ring 1 slot 8 goes to entry 10 as slot 7 in entry 8 asks for it
    answer_way = MEL_EXT_TAKE;
    answer_job = 10;
    alloc(8, 1, 7);
    land(8, job_desc(2, 1'b1), 1'b0);
    alloc_in_ask(10, ring_alloc(1, 8));
    expect_quiet("take-over of entry 10 before arrival");
    if (asked.size() != 1)
      fail($sformatf("take-over of entry 10: extension asked %0d times", asked.size()));
    else check_ask("take-over of entry 10", 0, 8, 1, 7);
    land(10, mel_desc_t'(good_ext()), 1'b0);
    expect_admit(8, MEL_ERR_OK, 1'b1, "take-over of entry 10");
    expect_quiet("take-over of entry 10, taken entry");
    if (dropped.size() != 1 || dropped[0] != 10)
      fail($sformatf("take-over of entry 10: dropped %p", dropped));
    if (copied.size() != 1 || copied[0] != 10)
      fail($sformatf("take-over of entry 10: copied %p", copied));

    // ring 3 slot 1 goes to entry 12, and the ring's next job follows the pair
    answer_job = 12;
    drops = dropped.size();
    alloc(9, 3, 0);
    land(9, job_desc(2, 1'b1), 1'b0);
    alloc_in_ask(12, ring_alloc(3, 1));
    alloc(13, 3, 2);
    land(13, job_desc(1, 1'b0), 1'b0);
    if (asked.size() != 2)
      fail($sformatf("take-over of entry 12: extension asked %0d times", asked.size() - 1));
    else check_ask("take-over of entry 12", 1, 9, 3, 0);
    land(12, mel_desc_t'(good_ext()), 1'b0);
    expect_admit(9, MEL_ERR_OK, 1'b1, "take-over of entry 12");
    expect_admit(13, MEL_ERR_OK, 1'b1, "job behind the take-over of entry 12");
    expect_quiet("take-over of entry 12, taken entry");
    if (dropped.size() != drops + 1 || dropped[$] != 12)
      fail($sformatf("take-over of entry 12: dropped %p", dropped));
    if (copied.size() != 2 || copied[1] != 12)
      fail($sformatf("take-over of entry 12: copied %p", copied));

    if (taken_in_alloc != 2)
      fail($sformatf(
           "%0d extensions taken in the cycle of their allocation, expected 2", taken_in_alloc));
  endtask

  string test_name = "checks";

  initial begin
    void'($value$plusargs("test=%s", test_name));
    foreach (alloc_q[j]) alloc_q[j] = '0;
    foreach (desc_q[j]) desc_q[j] = '0;
    foreach (ext_q[j]) ext_q[j] = '0;
    foreach (slot_committed[s]) begin
      slot_committed[s] = 1'b0;
      slot_fp8_in[s] = 1'b0;
      slot_fp8_out[s] = 1'b0;
    end
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);
    case (test_name)
      "checks": test_checks();
      "take": test_take();
      "take_alloc": test_take_alloc();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(5);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "test failed");
    end else begin
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
