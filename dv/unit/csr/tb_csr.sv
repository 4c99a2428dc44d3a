module tb_csr;
  import mel_pkg::*;

  localparam mel_cfg_t CFG = MEL_CFG_DEFAULT;
  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned Rings = 4;

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 2000000;
  int unsigned errors = 0;
  string test_name = "regs";

  always #5 clk = ~clk;

  // dut ports
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  mel_ctrl_t ctrl;
  logic fatal = 1'b0;
  logic rd_idle = 1'b1;
  logic wr_idle = 1'b1;
  logic sched_idle = 1'b1;
  logic perf_array_busy = 1'b0;
  logic perf_r_beat = 1'b0;
  logic perf_w_beat = 1'b0;
  logic [3:0] irq;
  logic alloc_ready = 1'b0;
  logic [MEL_JOB_W-1:0] alloc_idx = '0;
  logic alloc_valid;
  mel_alloc_t alloc;
  logic [3:0] sq_halted;
  logic ext_req_valid = 1'b0;
  mel_ext_req_t ext_req = '0;
  logic ext_rsp_valid;
  mel_ext_rsp_t ext_rsp;
  logic drop_valid = 1'b0;
  logic [MEL_JOB_W-1:0] drop_job = '0;
  logic rd_req_valid;
  logic rd_req_ready = 1'b0;
  mel_rd_req_t rd_req;
  logic rd_done_valid = 1'b0;
  mel_rd_done_t rd_done = '0;
  mel_cq_slot_t cq_slot[MEL_NUM_CQ];
  logic cq_take_valid = 1'b0;
  logic [1:0] cq_take = '0;
  logic rec_done_valid = 1'b0;
  mel_rec_done_t rec_done = '0;
  logic profw_valid;
  mel_profw_t profw;
  logic prof_commit_valid;
  logic [MEL_SLOT_W-1:0] prof_commit_slot;
  mel_prof_status_t prof_status[MEL_NUM_SLOTS];
  mel_prof_params_t prof_staging[MEL_NUM_SLOTS];

  mel_csr #(
      .CFG(CFG)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (3'b000),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (3'b000),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .ctrl             (ctrl),
      .fatal            (fatal),
      .rd_idle          (rd_idle),
      .wr_idle          (wr_idle),
      .sched_idle       (sched_idle),
      .perf_array_busy  (perf_array_busy),
      .perf_r_beat      (perf_r_beat),
      .perf_w_beat      (perf_w_beat),
      .irq              (irq),
      .alloc_ready      (alloc_ready),
      .alloc_idx        (alloc_idx),
      .alloc_valid      (alloc_valid),
      .alloc            (alloc),
      .sq_halted        (sq_halted),
      .ext_req_valid    (ext_req_valid),
      .ext_req          (ext_req),
      .ext_rsp_valid    (ext_rsp_valid),
      .ext_rsp          (ext_rsp),
      .drop_valid       (drop_valid),
      .drop_job         (drop_job),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .rd_req           (rd_req),
      .rd_done_valid    (rd_done_valid),
      .rd_done          (rd_done),
      .cq_slot          (cq_slot),
      .cq_take_valid    (cq_take_valid),
      .cq_take          (cq_take),
      .rec_done_valid   (rec_done_valid),
      .rec_done         (rec_done),
      .profw_valid      (profw_valid),
      .profw            (profw),
      .prof_commit_valid(prof_commit_valid),
      .prof_commit_slot (prof_commit_slot),
      .prof_status      (prof_status),
      .prof_staging     (prof_staging)
  );

  // register map as software sees it
  localparam bit [15:0] RegId = 16'h000;
  localparam bit [15:0] RegConfig = 16'h004;
  localparam bit [15:0] RegCtrl = 16'h008;
  localparam bit [15:0] RegStatus = 16'h00C;
  localparam bit [15:0] RegCtxBaseLo = 16'h010;
  localparam bit [15:0] RegCtxBaseHi = 16'h014;
  localparam bit [15:0] RegWatchdog = 16'h018;
  localparam bit [15:0] RegPerfCycles = 16'h020;
  localparam bit [15:0] RegPerfCtrl = 16'h030;
  localparam bit [15:0] RegSq = 16'h100;
  localparam bit [15:0] RegCq = 16'h200;
  localparam bit [15:0] RegCmdCtx = 16'h300;
  localparam bit [15:0] RegCmdPost = 16'h31C;
  localparam bit [15:0] RegCmdStatus = 16'h320;
  localparam bit [15:0] RegProfSlot = 16'h400;
  localparam bit [15:0] RegProfParam0 = 16'h404;
  localparam bit [15:0] RegProfEps = 16'h408;
  localparam bit [15:0] RegProfTableIndex = 16'h40C;
  localparam bit [15:0] RegProfTableData = 16'h410;
  localparam bit [15:0] RegProfCommit = 16'h414;
  localparam bit [15:0] RegProfStatus = 16'h440;
  localparam bit [15:0] SqBaseLo = 16'h00, SqBaseHi = 16'h04, SqSize = 16'h08, SqTail = 16'h0C;
  localparam bit [15:0] SqHead = 16'h10, SqWeight = 16'h14, SqCtrl = 16'h18, SqStatus = 16'h1C;
  localparam bit [15:0] CqBaseLo = 16'h00, CqBaseHi = 16'h04, CqSize = 16'h08, CqTail = 16'h0C;
  localparam bit [15:0] CqHead = 16'h10, CqIrqCount = 16'h14, CqIrqTimer = 16'h18;
  localparam bit [15:0] CqStatus = 16'h1C;

  function automatic void fail(input string msg);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $error("%s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // axi-lite driver, address and data in random order with random gaps
  int unsigned axil_gap = 3;

  task automatic axil_write(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp,
                            input bit [3:0] strb = 4'hF);
    fork
      begin
        repeat ($urandom_range(0, axil_gap)) @(posedge clk);
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr  <= addr;
        do @(posedge clk); while (!s_axil_awready);
        s_axil_awvalid <= 1'b0;
      end
      begin
        repeat ($urandom_range(0, axil_gap)) @(posedge clk);
        s_axil_wvalid <= 1'b1;
        s_axil_wdata  <= data;
        s_axil_wstrb  <= strb;
        do @(posedge clk); while (!s_axil_wready);
        s_axil_wvalid <= 1'b0;
      end
    join
    repeat ($urandom_range(0, axil_gap)) @(posedge clk);
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic axil_read(input bit [15:0] addr, output bit [31:0] data);
    repeat ($urandom_range(0, axil_gap)) @(posedge clk);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= addr;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    repeat ($urandom_range(0, axil_gap)) @(posedge clk);
    s_axil_rready <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    if (s_axil_rresp != MEL_RESP_OKAY)
      fail($sformatf("read of %h answered %0d", addr, s_axil_rresp));
    s_axil_rready <= 1'b0;
  endtask

  task automatic wr(input bit [15:0] addr, input bit [31:0] data);
    bit [1:0] resp;
    axil_write(addr, data, resp);
    if (resp != MEL_RESP_OKAY) fail($sformatf("write of %h answered %0d", addr, resp));
  endtask

  task automatic expect_reg(input bit [15:0] addr, input bit [31:0] value,
                            input bit [31:0] mask = '1);
    bit [31:0] data;
    axil_read(addr, data);
    if ((data & mask) != (value & mask))
      fail($sformatf("register %h reads %h, expected %h (mask %h)", addr, data, value, mask));
  endtask

  // job table, descriptor reads, record slots and completions as sched, rd and err would
  typedef enum int {
    Free,
    WaitDesc,
    WaitRecord,
    Recorded,
    WaitExt,
    Held
  } job_state_e;

  job_state_e job_state[NumJobs];
  mel_alloc_t job_alloc[NumJobs];
  bit job_desc_err[NumJobs];
  longint unsigned job_ready_at[NumJobs];

  int unsigned alloc_percent = 100;
  int unsigned rd_percent = 100;
  int unsigned desc_err_percent = 0;
  int unsigned rec_err_percent = 0;
  int unsigned record_delay = 4;
  bit hold_records = 1'b0;
  int alloc_budget = -1;
  bit first_err = 1'b0;

  typedef struct {
    int unsigned job;
    longint unsigned due;
  } timed_t;
  timed_t desc_dones[$];
  timed_t responses[Rings][$];

  // fetch log
  typedef struct {
    bit is_cmd;
    int unsigned sq;
    int unsigned index;
    longint unsigned offered;
    mel_cmd_t cmd;
  } fetch_t;
  fetch_t fetches[$];
  longint unsigned offer_since;

  // sq model for descriptor addresses
  longint unsigned sq_base[Rings];
  int unsigned sq_log2[Rings];
  int unsigned sq_next[Rings];

  // pairs, with the extension handshake answered as the job table would
  int unsigned pair_first[Rings][$];
  bit pending_second[Rings];
  int unsigned second_index[Rings];
  bit job_first[NumJobs];
  bit job_second[NumJobs];
  bit job_absorbed[NumJobs];
  int unsigned ext_index[NumJobs];
  bit ext_expected[NumJobs];
  int unsigned first_done_delay = 0;
  bit ext_err_next = 1'b0;
  int unsigned ext_ask[$];
  int unsigned drops[$];
  timed_t ext_dones[$];
  bit ext_done_err[NumJobs];

  typedef struct {
    int unsigned job;
    mel_ext_way_e way;
    int unsigned other;
  } ext_log_t;
  ext_log_t ext_log[$];
  longint unsigned ext_reads[$];
  bit offer_seen = 1'b0;

  // completion ring model
  int unsigned cq_log2[Rings];
  longint unsigned cq_base[Rings];
  int unsigned model_wptr[Rings];
  bit model_wphase[Rings];
  int unsigned model_tail[Rings];
  int unsigned host_head[Rings];
  bit model_faulted[Rings];
  bit model_tphase[Rings];
  longint unsigned fault_cycle[Rings];
  longint unsigned last_take[Rings];
  int unsigned model_dropped[Rings];
  int unsigned claims[Rings];
  int unsigned taken[Rings];
  int unsigned sq_entries[Rings];
  int unsigned records_ok = 0;
  int unsigned records_dropped = 0;
  int unsigned desc_errors = 0;
  int unsigned record_faults = 0;

  function automatic int unsigned ring_mask(input int unsigned log2);
    return (1 << log2) - 1;
  endfunction

  task automatic neighbours_reset();
    foreach (job_state[j]) job_state[j] = Free;
    desc_dones.delete();
    foreach (responses[n]) responses[n].delete();
    fetches.delete();
    offer_seen = 1'b0;
    ext_ask.delete();
    drops.delete();
    ext_dones.delete();
    ext_log.delete();
    ext_reads.delete();
    ext_err_next = 1'b0;
    first_done_delay = 0;
    alloc_budget = -1;
    first_err = 1'b0;
    foreach (pair_first[n]) pair_first[n].delete();
    foreach (pending_second[n]) pending_second[n] = 1'b0;
    foreach (job_first[j]) begin
      job_first[j] = 1'b0;
      job_second[j] = 1'b0;
      job_absorbed[j] = 1'b0;
      ext_expected[j] = 1'b0;
    end
    ext_req_valid <= 1'b0;
    drop_valid <= 1'b0;
    foreach (model_wptr[n]) begin
      model_wptr[n] = 0;
      model_wphase[n] = 1'b1;
      model_tail[n] = 0;
      host_head[n] = 0;
      model_faulted[n] = 1'b0;
      model_tphase[n] = 1'b1;
      fault_cycle[n] = 0;
      last_take[n] = 0;
      model_dropped[n] = 0;
      claims[n] = 0;
      taken[n] = 0;
      sq_entries[n] = 0;
      cq_log2[n] = 0;
      cq_base[n] = 0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ready <= 1'b0;
      rd_req_ready <= 1'b0;
      rd_done_valid <= 1'b0;
      cq_take_valid <= 1'b0;
      rec_done_valid <= 1'b0;
    end else begin
      int free_job;
      bit bus_used;

      // allocation
      if (alloc_valid && !offer_seen) begin
        offer_since = cycle;
        offer_seen  = 1'b1;
      end
      if (alloc_valid && alloc_ready) begin
        fetch_t f;
        int unsigned c;
        c = alloc.cq;
        if (job_state[alloc_idx] != Free) fail($sformatf("job %0d allocated twice", alloc_idx));
        job_state[alloc_idx] = alloc.is_cmd ? WaitRecord : WaitDesc;
        job_alloc[alloc_idx] = alloc;
        job_ready_at[alloc_idx] = cycle + $urandom_range(1, record_delay);
        f.is_cmd = alloc.is_cmd;
        f.sq = alloc.sq;
        f.index = alloc.sq_index;
        f.offered = offer_since;
        f.cmd = alloc.cmd;
        fetches.push_back(f);
        offer_seen = 1'b0;
        job_first[alloc_idx] = 1'b0;
        job_second[alloc_idx] = 1'b0;
        job_absorbed[alloc_idx] = 1'b0;
        ext_expected[alloc_idx] = 1'b0;
        if (!alloc.is_cmd) begin
          int unsigned n;
          n = alloc.sq;
          if (alloc.cq != alloc.sq) fail("job allocated to a ring other than its own");
          sq_entries[alloc.sq]++;
          if (pending_second[n] && alloc.sq_index == MEL_RING_W'(second_index[n])) begin
            job_second[alloc_idx] = 1'b1;
          end
          if (pair_first[n].size() != 0 && alloc.sq_index == MEL_RING_W'(pair_first[n][0])) begin
            job_first[alloc_idx] = 1'b1;
            pending_second[n] = 1'b1;
            second_index[n] = (pair_first[n][0] + 1) & ring_mask(sq_log2[n]);
            void'(pair_first[n].pop_front());
          end
        end
        // a ring of 2^k entries holds at most 2^k - 1 records
        claims[c]++;
        if (claims[c] + ((model_tail[c] - host_head[c]) & ring_mask(
                cq_log2[c]
            )) > ring_mask(
                cq_log2[c]
            ))
          fail($sformatf(
               "ring %0d over-committed: %0d claims, tail %0d head %0d",
               c,
               claims[c],
               model_tail[c],
               host_head[c]
               ));
      end
      free_job = -1;
      foreach (job_state[j])
      if (free_job < 0 && job_state[j] == Free && $urandom_range(0, 1)) free_job = j;
      foreach (job_state[j]) if (free_job < 0 && job_state[j] == Free) free_job = j;
      if (alloc_valid && alloc_ready && alloc_budget > 0) alloc_budget--;
      alloc_ready <= free_job >= 0 && $urandom_range(0, 99) < alloc_percent && alloc_budget != 0;
      if (free_job >= 0) alloc_idx <= MEL_JOB_W'(free_job);

      // descriptor reads
      if (rd_req_valid && rd_req_ready && rd_req.dst_off != 0) begin
        int unsigned j;
        longint unsigned expected;
        j = rd_req.job;
        expected = sq_base[job_alloc[j].sq] + 64 * longint'(ext_index[j]);
        if (job_state[j] != WaitExt || !ext_expected[j])
          fail($sformatf("extension read for job %0d not asked", j));
        else if (rd_req.beats != 1 || rd_req.dst != MEL_RD_DESC || rd_req.dst_idx != MEL_DSTIDX_W'(j)
                 || rd_req.dst_off != 1)
          fail($sformatf("extension read fields %p", rd_req));
        if (rd_req.addr != expected)
          fail($sformatf("job %0d extension at %h, expected %h", j, rd_req.addr, expected));
        ext_expected[j] = 1'b0;
        ext_reads.push_back(rd_req.addr);
        ext_done_err[j] = ext_err_next;
        ext_dones.push_back('{job: j, due: cycle + $urandom_range(1, 20)});
      end else if (rd_req_valid && rd_req_ready) begin
        int unsigned j;
        j = rd_req.job;
        if (job_state[j] != WaitDesc) fail($sformatf("descriptor read for job %0d not waiting", j));
        else if (rd_req.beats != 1 || rd_req.dst != MEL_RD_DESC || rd_req.dst_idx != MEL_DSTIDX_W'(j)
                 || rd_req.dst_off != 0)
          fail($sformatf("descriptor read fields %p", rd_req));
        desc_dones.push_back('{job: j, due: cycle + $urandom_range(1, 20) +
                              (job_first[j] ? first_done_delay : 0)});
        job_desc_err[j] = $urandom_range(0, 99) < desc_err_percent || (job_first[j] && first_err);
        check_desc_addr(j, rd_req.addr);
      end
      rd_req_ready  <= $urandom_range(0, 99) < rd_percent;
      rd_done_valid <= 1'b0;
      foreach (desc_dones[i])
      if (desc_dones[i].due <= cycle) begin
        int unsigned j;
        j = desc_dones[i].job;
        rd_done_valid <= 1'b1;
        rd_done.dst <= MEL_RD_DESC;
        rd_done.dst_idx <= MEL_DSTIDX_W'(j);
        rd_done.dst_off <= '0;
        rd_done.job <= MEL_JOB_W'(j);
        rd_done.err <= job_desc_err[j];
        rd_done.resp <= job_desc_err[j] ? MEL_RESP_SLVERR : MEL_RESP_OKAY;
        if (job_desc_err[j]) desc_errors++;
        job_state[j] = WaitRecord;
        job_ready_at[j] = cycle + $urandom_range(1, record_delay);
        // a failed first slot shows no EXT, so its pair is not taken
        if (job_first[j] && job_desc_err[j]) begin
          pending_second[job_alloc[j].sq] = 1'b0;
        end else if (job_first[j]) begin
          job_state[j] = WaitExt;
          ext_ask.push_back(j);
        end
        if (job_absorbed[j]) begin
          job_state[j] = Held;
          drops.push_back(j);
        end else if (job_second[j] && pending_second[job_alloc[j].sq]) begin
          job_state[j] = Held;
        end
        desc_dones.delete(i);
        break;
      end
      if (!rd_done_valid || desc_dones.size() == 0)
        foreach (ext_dones[i])
        if (ext_dones[i].due <= cycle) begin
          int unsigned j;
          j = ext_dones[i].job;
          rd_done_valid <= 1'b1;
          rd_done.dst <= MEL_RD_DESC;
          rd_done.dst_idx <= MEL_DSTIDX_W'(j);
          rd_done.dst_off <= MEL_DSTOFF_W'(1);
          rd_done.job <= MEL_JOB_W'(j);
          rd_done.err <= ext_done_err[j];
          rd_done.resp <= ext_done_err[j] ? MEL_RESP_SLVERR : MEL_RESP_OKAY;
          if (ext_done_err[j]) desc_errors++;
          job_state[j] = WaitRecord;
          job_ready_at[j] = cycle + $urandom_range(1, record_delay);
          ext_dones.delete(i);
          break;
        end

      // extension handshake, answered in the cycle it is asked
      if (ext_req_valid) begin
        int unsigned h;
        int unsigned n;
        h = ext_req.job;
        n = ext_req.sq;
        ext_req_valid <= 1'b0;
        if (!ext_rsp_valid) fail("extension not answered in the cycle it was asked");
        ext_log.push_back('{job: h, way: ext_rsp.way, other: ext_rsp.job});
        unique case (ext_rsp.way)
          MEL_EXT_TAKE: begin
            int unsigned k;
            k = ext_rsp.job;
            if (!job_second[k] || job_alloc[k].sq != 2'(n) ||
                job_alloc[k].sq_index != MEL_RING_W'(second_index[n]))
              fail($sformatf("job %0d took job %0d, which is not slot %0d", h, k, second_index[n]));
            else if (job_state[k] == Held) drops.push_back(k);
            else job_absorbed[k] = 1'b1;
            job_state[h] = WaitRecord;
            job_ready_at[h] = cycle + $urandom_range(1, record_delay);
          end
          MEL_EXT_READ: begin
            foreach (job_second[k])
            if (job_second[k] && job_state[k] != Free && job_alloc[k].sq == 2'(n))
              fail($sformatf("slot %0d read as extension and fetched as job %0d",
                             second_index[n], k));
            ext_expected[h] = 1'b1;
            ext_index[h] = second_index[n];
          end
          MEL_EXT_MISSING: begin
            job_state[h] = WaitRecord;
            job_ready_at[h] = cycle + $urandom_range(1, record_delay);
          end
          default: fail("extension answer with no way");
        endcase
        pending_second[n] = 1'b0;
        foreach (job_second[k])
        if (job_second[k] && job_state[k] == Held && !job_absorbed[k] &&
            !(ext_rsp.way == MEL_EXT_TAKE && ext_rsp.job == MEL_JOB_W'(k))) begin
          job_state[k] = WaitRecord;
          job_ready_at[k] = cycle + 1;
        end
      end else if (ext_ask.size() != 0) begin
        int unsigned h;
        h = ext_ask.pop_front();
        ext_req_valid <= 1'b1;
        ext_req.job <= MEL_JOB_W'(h);
        ext_req.sq <= job_alloc[h].sq;
        ext_req.sq_index <= job_alloc[h].sq_index;
      end

      // an entry taken over as an extension leaves with no record
      drop_valid <= 1'b0;
      if (drops.size() != 0) begin
        int unsigned k;
        int unsigned c;
        k = drops.pop_front();
        c = job_alloc[k].cq;
        drop_valid <= 1'b1;
        drop_job <= MEL_JOB_W'(k);
        claims[c]--;
        sq_entries[job_alloc[k].sq]--;
        job_state[k] = Free;
      end

      // record responses in order per ring, then drops
      bus_used = 1'b0;
      rec_done_valid <= 1'b0;
      foreach (responses[n])
      if (!bus_used && responses[n].size() != 0 && responses[n][0].due <= cycle) begin
        int unsigned j;
        bit err;
        j   = responses[n][0].job;
        err = $urandom_range(0, 99) < rec_err_percent;
        rec_done_valid <= 1'b1;
        rec_done.job <= MEL_JOB_W'(j);
        rec_done.cq <= 2'(n);
        rec_done.err <= err;
        rec_done.dropped <= 1'b0;
        void'(responses[n].pop_front());
        bus_used = 1'b1;
        record_done(j, n, err, 1'b0);
      end

      // a cleared fault restarts the ring at the tail
      foreach (model_faulted[c])
      if (model_faulted[c] && cycle > fault_cycle[c] + 2 && !cq_slot[c].halted) begin
        if (taken[c] != 0)
          fail($sformatf("ring %0d restarted with %0d records in flight", c, taken[c]));
        model_faulted[c] = 1'b0;
        model_dropped[c] = 0;
        model_wptr[c] = model_tail[c];
        model_wphase[c] = model_tphase[c];
      end

      // record slot take
      cq_take_valid <= 1'b0;
      if (!hold_records)
        foreach (job_state[j]) begin
          int unsigned c;
          if (job_state[j] != WaitRecord || job_ready_at[j] > cycle) continue;
          c = job_alloc[j].cq;
          // the slot is sampled a cycle before the take is seen, so a ring takes every other cycle
          if (cycle <= last_take[c] + 1) continue;
          // a fault injected at the last edge is not in the slot yet, so the model is asked too
          if (cq_slot[c].halted || model_faulted[c]) begin
            if (bus_used) continue;
            rec_done_valid <= 1'b1;
            rec_done.job <= MEL_JOB_W'(j);
            rec_done.cq <= 2'(c);
            rec_done.err <= 1'b0;
            rec_done.dropped <= 1'b1;
            bus_used = 1'b1;
            record_done(j, c, 1'b0, 1'b1);
          end else begin
            if (cq_slot[c].index != MEL_RING_W'(model_wptr[c]) || cq_slot[c].phase != model_wphase[c]
                || cq_slot[c].addr != cq_base[c] + 64'(16 * model_wptr[c]))
              fail($sformatf(
                   "ring %0d slot %0d/%0d at %h, expected %0d/%0d",
                   c,
                   cq_slot[c].index,
                   cq_slot[c].phase,
                   cq_slot[c].addr,
                   model_wptr[c],
                   model_wphase[c]
                   ));
            cq_take_valid <= 1'b1;
            cq_take <= 2'(c);
            last_take[c] = cycle;
            taken[c]++;
            model_wptr[c] = (model_wptr[c] + 1) & ring_mask(cq_log2[c]);
            if (model_wptr[c] == 0) model_wphase[c] = !model_wphase[c];
            responses[c].push_back('{job: j, due: cycle + $urandom_range(2, 25)});
            job_state[j] = Recorded;
          end
          break;
        end
    end
  end

  task automatic check_desc_addr(input int unsigned j, input longint unsigned addr);
    int unsigned n = job_alloc[j].sq;
    longint unsigned expected = sq_base[n] + 64 * longint'(job_alloc[j].sq_index);
    if (addr != expected)
      fail($sformatf("job %0d descriptor at %h, expected %h", j, addr, expected));
  endtask

  task automatic record_done(input int unsigned j, input int unsigned c, input bit err,
                             input bit dropped);
    if (model_faulted[c]) model_dropped[c]++;
    else if (err) begin
      model_faulted[c] = 1'b1;
      fault_cycle[c]   = cycle;
      record_faults++;
    end else if (!dropped) begin
      model_tail[c] = (model_tail[c] + 1) & ring_mask(cq_log2[c]);
      if (model_tail[c] == 0) model_tphase[c] = !model_tphase[c];
      records_ok++;
    end
    if (dropped) records_dropped++;
    if (!dropped) taken[c]--;
    claims[c]--;
    if (!job_alloc[j].is_cmd) sq_entries[job_alloc[j].sq]--;
    job_state[j] = Free;
  endtask

  // host side
  task automatic setup_ring(input int n, input int unsigned sq_size_log2,
                            input int unsigned cq_size_log2, input bit [7:0] weight);
    sq_base[n] = 64'h2_0000_0000 + 64'(n) * 64'h100_0000;
    cq_base[n] = 64'h3_0000_0000 + 64'(n) * 64'h100_0000 + 64'(n) * 64'h40;
    sq_log2[n] = sq_size_log2;
    cq_log2[n] = cq_size_log2;
    wr(RegSq + 16'(32 * n) + SqBaseLo, sq_base[n][31:0]);
    wr(RegSq + 16'(32 * n) + SqBaseHi, sq_base[n][63:32]);
    wr(RegSq + 16'(32 * n) + SqSize, sq_size_log2);
    wr(RegSq + 16'(32 * n) + SqWeight, weight);
    wr(RegCq + 16'(32 * n) + CqBaseLo, cq_base[n][31:0]);
    wr(RegCq + 16'(32 * n) + CqBaseHi, cq_base[n][63:32]);
    wr(RegCq + 16'(32 * n) + CqSize, cq_size_log2);
    wr(RegSq + 16'(32 * n) + SqCtrl, 1);
  endtask

  task automatic doorbell(input int n, input int unsigned count);
    sq_next[n] = (sq_next[n] + count) & ring_mask(sq_log2[n]);
    wr(RegSq + 16'(32 * n) + SqTail, sq_next[n]);
  endtask

  // consume published records and check the tail and status against the model
  task automatic host_poll(input int n);
    bit [31:0] tail;
    bit [31:0] status;
    int unsigned tail_start = model_tail[n];
    axil_read(RegCq + 16'(32 * n) + CqTail, tail);
    // the model moves a cycle ahead of the register, so the read may trail it by a record
    begin
      int unsigned behind = (model_tail[n] - tail[11:0]) & ring_mask(cq_log2[n]);
      if (behind > ((model_tail[n] - tail_start) & ring_mask(cq_log2[n])) + 1)
        fail($sformatf("ring %0d tail %0d, model %0d..%0d", n, tail[11:0], tail_start, model_tail[n]
             ));
    end
    axil_read(RegCq + 16'(32 * n) + CqStatus, status);
    if (status[0] && !model_faulted[n]) fail($sformatf("ring %0d faulted, model is not", n));
    host_head[n] = tail[11:0];
    wr(RegCq + 16'(32 * n) + CqHead, tail[11:0]);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    wait_cycles(3);
    neighbours_reset();
    foreach (sq_next[n]) sq_next[n] = 0;
    rst_n <= 1'b1;
  endtask

  // an access presented in the first cycle after reset is held until the port opens
  task automatic first_access();
    int unsigned accepted_at;
    int unsigned released_at;
    @(posedge clk);
    rst_n <= 1'b0;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr <= RegId;
    wait_cycles(3);
    rst_n <= 1'b1;
    released_at = cycle;
    neighbours_reset();
    do @(posedge clk); while (!s_axil_arready);
    accepted_at = cycle;
    s_axil_arvalid <= 1'b0;
    // internal reset is the synchronized one, so the port opens one edge after it ends
    if (accepted_at - released_at != 2)
      fail($sformatf(
           "first read accepted %0d edges after reset, expected 2", accepted_at - released_at));
    s_axil_rready <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    if (s_axil_rdata != 32'h4D45_4C31) fail($sformatf("first read returns %h", s_axil_rdata));
    s_axil_rready <= 1'b0;
  endtask

  task automatic test_regs();
    bit [ 1:0] resp;
    bit [31:0] data;
    first_access();

    // reset values
    expect_reg(RegId, 32'h4D45_4C31);
    expect_reg(RegConfig, {8'(CFG.num_jobs), 8'(CFG.num_pages), 16'(CFG.num_ctx)});
    expect_reg(RegCtrl, 0);
    expect_reg(RegStatus, 32'hD);
    expect_reg(RegWatchdog, 32'h0010_0000);
    expect_reg(RegCmdStatus, 4);
    for (int n = 0; n < Rings; n++) begin
      expect_reg(RegSq + 16'(32 * n) + SqWeight, 1);
      expect_reg(RegSq + 16'(32 * n) + SqStatus, 0);
      expect_reg(RegCq + 16'(32 * n) + CqTail, 0);
      expect_reg(RegCq + 16'(32 * n) + CqStatus, 0);
    end

    // read/write masks by access type
    wr(RegCtxBaseLo, '1);
    expect_reg(RegCtxBaseLo, 32'hFFFF_FFC0);
    wr(RegCtxBaseHi, 32'h1234_5678);
    expect_reg(RegCtxBaseHi, 32'h1234_5678);
    if (ctrl.ctx_table_base != 64'h1234_5678_FFFF_FFC0) fail("ctx_table_base output");
    wr(RegWatchdog, 32'h55);
    if (ctrl.watchdog_limit != 32'h55) fail("watchdog_limit output");
    wr(RegId, 0);
    expect_reg(RegId, 32'h4D45_4C31);
    wr(16'h0F00, '1);
    expect_reg(16'h0F00, 0);
    wr(16'h31C0, '1);
    expect_reg(RegSq + SqBaseLo, 0);
    wr(RegSq + SqBaseLo, '1);
    expect_reg(RegSq + SqBaseLo, 32'hFFFF_FFC0);
    wr(RegSq + SqSize, '1);
    expect_reg(RegSq + SqSize, 32'hF);
    wr(RegSq + SqTail, '1);
    expect_reg(RegSq + SqTail, 32'hFFF);
    wr(RegSq + SqWeight, '1);
    expect_reg(RegSq + SqWeight, 32'hFF);
    wr(RegSq + SqCtrl, 32'h3);
    expect_reg(RegSq + SqCtrl, 32'h1);
    wr(RegSq + SqCtrl, 32'h0);
    wr(RegCq + CqBaseLo, '1);
    expect_reg(RegCq + CqBaseLo, 32'hFFFF_FFC0);
    wr(RegCq + CqTail, '1);
    expect_reg(RegCq + CqTail, 0);
    wr(RegCq + CqIrqCount, '1);
    expect_reg(RegCq + CqIrqCount, 32'hFFF);
    wr(RegCq + CqIrqTimer, '1);
    expect_reg(RegCq + CqIrqTimer, 32'h80FF_FFFF);
    wr(RegCq + CqStatus, '1);
    expect_reg(RegCq + CqStatus, 0);
    wr(RegCmdCtx + 16'h04, '1);
    expect_reg(RegCmdCtx + 16'h04, 32'hFFFF_F000);
    wr(RegCmdCtx + 16'h14, '1);
    expect_reg(RegCmdCtx + 16'h14, 32'h0F1F_F33F);
    wr(RegPerfCtrl, '1);
    expect_reg(RegPerfCtrl, 0);

    // byte strobes
    axil_write(RegCmdCtx + 16'h18, 32'hAABB_CCDD, resp, 4'b0101);
    expect_reg(RegCmdCtx + 16'h18, 32'h00BB_00DD);

    // perf counters
    perf_array_busy <= 1'b1;
    wr(RegPerfCtrl, 1);
    wait_cycles(10);
    axil_read(RegPerfCycles, data);
    if (data < 10 || data > 40) fail($sformatf("perf cycles %0d", data));
    axil_read(RegPerfCycles + 4, data);
    if (data < 10 || data > 40) fail($sformatf("perf array busy %0d", data));
    perf_array_busy <= 1'b0;
    expect_reg(RegPerfCycles + 8, 0);

    // status inputs
    rd_idle <= 1'b0;
    fatal   <= 1'b1;
    expect_reg(RegStatus, 32'hA);
    if (irq != 4'hF) fail("fatal did not raise every irq");
    rd_idle <= 1'b1;
    fatal   <= 1'b0;

    // profile staging, commit and status
    fork
      begin
        wr(RegProfSlot, 5);
        wr(RegProfParam0, 32'hF5);
        wr(RegProfEps, 32'h3A83_126F);
        wr(RegProfTableIndex, 190);
        wr(RegProfTableData, 32'h1111);
        wr(RegProfTableData, 32'h2222);
        wr(RegProfCommit, 32'h6);
      end
      begin
        mel_profw_t seen[$];
        int commits = 0;
        repeat (400) begin
          @(posedge clk);
          if (profw_valid) seen.push_back(profw);
          if (prof_commit_valid) begin
            commits++;
            if (prof_commit_slot != 6) fail("commit slot");
          end
        end
        if (seen.size() != 4 || commits != 1)
          fail($sformatf("%0d staging writes, %0d commits", seen.size(), commits));
        else begin
          if (seen[0].slot != 5 || seen[0].kind != MEL_PROFW_PARAM0 || seen[0].data != 32'hF5)
            fail("param0 write");
          if (seen[1].kind != MEL_PROFW_EPS || seen[1].data != 32'h3A83_126F) fail("eps write");
          if (seen[2].kind != MEL_PROFW_TABLE || seen[2].index != 190 || seen[3].index != 191)
            fail("table writes");
        end
      end
    join
    expect_reg(RegProfTableIndex, 192);
    prof_staging[5] = '{
        fp8_out: 1'b1,
        fp8_in: 1'b0,
        eps: 32'h4000_0000,
        round_tz: 1'b1,
        norm_en: 1'b0,
        gating: MEL_GATE_VECTOR,
        fmap: MEL_FMAP_QUAD,
        dim128: 1'b1
    };
    expect_reg(RegProfParam0, 32'h2AD);
    expect_reg(RegProfEps, 32'h4000_0000);
    prof_status[3] = '{
        version: 16'h1234,
        committed: 1'b1,
        pending: 1'b1,
        superseded: 4'h9,
        old_count: 8'h21
    };
    expect_reg(RegProfStatus + 12, 32'h2191_1234);
  endtask

  // weighted round-robin: every round gives each ring its weight, latched at the round start
  task automatic test_wrr();
    int unsigned weights[Rings] = '{3, 1, 2, 0};
    int unsigned new_weights[Rings] = '{1, 4, 2, 2};
    longint unsigned resumed_at;
    int unsigned pos;
    do_reset();
    wait_cycles(2);
    for (int n = 0; n < Rings; n++) setup_ring(n, 8, 12, 8'(weights[n]));
    for (int n = 0; n < Rings; n++) doorbell(n, 250);
    wr(RegCtrl, 1);
    wait_cycles(151);

    // new weights while fetch is paused, so the round in progress keeps the old ones
    wr(RegCtrl, 0);
    for (int n = 0; n < Rings; n++) wr(RegSq + 16'(32 * n) + SqWeight, new_weights[n]);
    wait_cycles(5);
    resumed_at = cycle;
    wr(RegCtrl, 1);
    while (fetches.size() < 500) begin
      wait_cycles(50);
      for (int n = 0; n < Rings; n++) host_poll(n);
    end
    wr(RegCtrl, 0);

    // split the fetch log into rounds
    pos = 0;
    while (pos + 14 < 480) begin
      int unsigned count[Rings] = '{0, 0, 0, 0};
      int unsigned expect_count[Rings];
      int unsigned length = 0;
      for (int n = 0; n < Rings; n++) begin
        int unsigned w = (fetches[pos].offered > resumed_at) ? new_weights[n] : weights[n];
        expect_count[n] = (w == 0) ? 1 : w;
        length += expect_count[n];
      end
      for (int i = 0; i < length; i++) count[fetches[pos+i].sq]++;
      for (int n = 0; n < Rings; n++)
      if (count[n] != expect_count[n])
        fail($sformatf(
             "round at fetch %0d gives ring %0d %0d fetches, weight allows %0d",
             pos,
             n,
             count[n],
             expect_count[n]
             ));
      pos += length;
    end
    for (int n = 0; n < Rings; n++) begin
      int unsigned next = 0;
      foreach (fetches[i])
      if (fetches[i].sq == n) begin
        if (fetches[i].index != next)
          fail($sformatf("ring %0d fetched index %0d, expected %0d", n, fetches[i].index, next));
        next++;
      end
    end
  endtask

  // equal weights and every ring busy, so the rings take turns in ring order
  task automatic test_wrr_order();
    do_reset();
    wait_cycles(2);
    for (int n = 0; n < Rings; n++) setup_ring(n, 8, 12, 8'd1);
    for (int n = 0; n < Rings; n++) doorbell(n, 200);
    wr(RegCtrl, 1);
    while (fetches.size() < 160) begin
      wait_cycles(50);
      for (int n = 0; n < Rings; n++) host_poll(n);
    end
    wr(RegCtrl, 0);
    for (int i = 1; i < 160; i++) begin
      if (fetches[i].sq != (fetches[i-1].sq + 1) % Rings)
        fail($sformatf("fetch %0d from ring %0d follows ring %0d", i, fetches[i].sq, fetches[i-1].sq
             ));
    end
  endtask

  // Ring bases just below a 4 GiB boundary, so the descriptor address carries into bits 63 to 32
  // part way through each ring, and every ring wraps twice. A ring fetched alone must keep one
  // fetch every two cycles while the job table has room.
  task automatic test_desc_carry();
    longint unsigned bases[Rings] = '{
        64'h0000_0000_FFFF_F000,
        64'h7FFF_FFFF_FFFF_E000,
        64'hFFFF_FFFE_FFFF_FFC0,
        64'h0000_0001_FFFF_C000
    };
    int unsigned sizes[Rings] = '{7, 8, 6, 9};
    int unsigned posted[Rings] = '{0, 0, 0, 0};
    int unsigned fetched[Rings];
    bit done;
    do_reset();
    wait_cycles(2);
    record_delay = 2;
    for (int n = 0; n < Rings; n++) begin
      setup_ring(n, sizes[n], 12, 8'd2);
      sq_base[n] = bases[n];
      wr(RegSq + 16'(32 * n) + SqBaseLo, sq_base[n][31:0]);
      wr(RegSq + 16'(32 * n) + SqBaseHi, sq_base[n][63:32]);
    end

    // ring 0 alone first
    doorbell(0, 12);
    posted[0] = 12;
    wr(RegCtrl, 1);
    wait_cycles(100);
    if (fetches.size() != 12) fail($sformatf("%0d fetches of ring 0, expected 12", fetches.size()));
    for (int i = 1; i < 10 && i < fetches.size(); i++) begin
      if (fetches[i].offered - fetches[i-1].offered != 2)
        fail($sformatf("ring 0 fetch %0d offered %0d cycles after the one before", i,
                       fetches[i].offered - fetches[i-1].offered));
    end
    host_poll(0);

    // every ring through two wraps
    do begin
      done = 1'b1;
      for (int n = 0; n < Rings; n++) begin
        int unsigned size = 1 << sizes[n];
        fetched[n] = 0;
        foreach (fetches[i]) if (fetches[i].sq == n) fetched[n]++;
        if (posted[n] < 2 * size + 8 && posted[n] - fetched[n] < size / 2) begin
          doorbell(n, size / 4);
          posted[n] += size / 4;
        end
        if (fetched[n] < posted[n] || posted[n] < 2 * size + 8) done = 1'b0;
        host_poll(n);
      end
      wait_cycles(40);
    end while (!done && errors == 0);
    wr(RegCtrl, 0);

    for (int n = 0; n < Rings; n++) begin
      int unsigned next = 0;
      foreach (fetches[i])
      if (fetches[i].sq == n) begin
        if (fetches[i].index != next)
          fail($sformatf("ring %0d fetched index %0d, expected %0d", n, fetches[i].index, next));
        next = (next + 1) & ring_mask(sizes[n]);
      end
    end
    $display("desc_carry: %0d fetches", fetches.size());
  endtask

  // random traffic with descriptor and record errors, restarts, commands and credits
  task automatic test_traffic(input bit with_reset);
    bit [31:0] data;
    bit halted_before;
    int unsigned rounds = 60;
    do_reset();
    wait_cycles(2);
    alloc_percent = 60;
    rd_percent = 70;
    desc_err_percent = 3;
    rec_err_percent = 2;
    record_delay = 40;
    for (int n = 0; n < Rings; n++) setup_ring(n, 3 + n, 2 + n, 8'(1 + n));
    wr(RegCtrl, 1);
    for (int r = 0; r < rounds; r++) begin
      if (with_reset && r == rounds / 2) begin
        do_reset();
        // an access in the first cycle after reset
        expect_reg(RegCq + CqTail, 0);
        for (int n = 0; n < Rings; n++) setup_ring(n, 3 + n, 2 + n, 8'(1 + n));
        wr(RegCtrl, 1);
      end
      for (int n = 0; n < Rings; n++) begin
        doorbell(n, $urandom_range(0, 3));
        host_poll(n);
        // a halt can rise while the read is in flight, and only a restart clears it
        halted_before = sq_halted[n];
        axil_read(RegSq + 16'(32 * n) + SqStatus, data);
        if (halted_before && !data[0]) fail("SQ_STATUS.HALTED low on a halted ring");
        if (data[0] && !sq_halted[n]) fail("SQ_STATUS.HALTED high on a running ring");
        if (data[0]) wr(RegSq + 16'(32 * n) + SqCtrl, 3);
        axil_read(RegCq + 16'(32 * n) + CqStatus, data);
        if (data[0]) begin
          if (data[31:16] > model_dropped[n])
            fail($sformatf("ring %0d counts %0d drops, model %0d", n, data[31:16], model_dropped[n]
                 ));
          if ($urandom_range(0, 1)) wr(RegCq + 16'(32 * n) + CqStatus, 1);
        end
      end
      if ($urandom_range(0, 3) == 0) post_command($urandom_range(1, 6), $urandom_range(0, 3));
      wait_cycles($urandom_range(5, 60));
    end

    // drain and check that every restart came through
    desc_err_percent = 0;
    rec_err_percent  = 0;
    for (int k = 0; k < 40; k++) begin
      for (int n = 0; n < Rings; n++) begin
        axil_read(RegSq + 16'(32 * n) + SqStatus, data);
        if (data[0]) wr(RegSq + 16'(32 * n) + SqCtrl, 3);
        axil_read(RegCq + 16'(32 * n) + CqStatus, data);
        if (data[0]) wr(RegCq + 16'(32 * n) + CqStatus, 1);
        host_poll(n);
      end
      wait_cycles(100);
    end
    for (int n = 0; n < Rings; n++) begin
      axil_read(RegSq + 16'(32 * n) + SqHead, data);
      if (data[11:0] != 12'(sq_next[n]))
        fail($sformatf("ring %0d head %0d, tail %0d after drain", n, data[11:0], sq_next[n]));
      axil_read(RegSq + 16'(32 * n) + SqStatus, data);
      if (data != 0) fail($sformatf("ring %0d status %h after drain", n, data));
      if (claims[n] != 0) fail($sformatf("ring %0d has %0d claims after drain", n, claims[n]));
      axil_read(RegCq + 16'(32 * n) + CqTail, data);
      if (data[11:0] != 12'(model_tail[n]))
        fail($sformatf("ring %0d tail %0d, model %0d", n, data[11:0], model_tail[n]));
    end
    $display(
        "traffic: %0d fetches, %0d records, %0d dropped, %0d ring faults, %0d descriptor errors",
        fetches.size(), records_ok, records_dropped, record_faults, desc_errors);
    if (records_ok < 100 || desc_errors == 0 || record_faults == 0)
      fail("traffic did not reach records, ring faults and descriptor errors");
  endtask

  task automatic post_command(input int op, input int cq);
    bit [1:0] resp;
    wr(RegCmdCtx, $urandom_range(0, 4095));
    wr(RegCmdCtx + 16'h18, $urandom());
    axil_write(RegCmdPost, {23'b0, 1'b0, 2'b0, 2'(cq), 4'(op)}, resp);
    if (resp != MEL_RESP_OKAY && resp != MEL_RESP_SLVERR)
      fail($sformatf("CMD_POST answered %0d", resp));
  endtask

  // command queue: assembled fields, SLVERR when full, free count
  task automatic test_cmdq();
    bit [ 1:0] resp;
    bit [31:0] data;
    do_reset();
    wait_cycles(2);
    for (int n = 0; n < Rings; n++) setup_ring(n, 4, 4, 1);
    wr(RegCtrl, 1);
    alloc_percent = 0;
    wr(RegCmdCtx + 16'h04, 32'h1234_5000);
    wr(RegCmdCtx + 16'h08, 32'h9);
    wr(RegCmdCtx + 16'h0C, 32'hABCD_E000);
    wr(RegCmdCtx + 16'h10, 32'h7);
    wr(RegCmdCtx + 16'h14, 32'h0513_6320);
    for (int i = 0; i < 6; i++) begin
      wr(RegCmdCtx, 100 + i);
      wr(RegCmdCtx + 16'h18, 32'hC0DE_0000 + i);
      axil_write(RegCmdPost, {23'b0, 1'b1, 2'b0, 2'(i % 4), 4'(1 + i % 6)}, resp);
      // one command waits in the offer, four in the queue
      if (resp != (i < 5 ? MEL_RESP_OKAY : MEL_RESP_SLVERR))
        fail($sformatf("command %0d answered %0d", i, resp));
      axil_read(RegCmdStatus, data);
      if (data != (i < 1 ? 4 : 4 - (i < 5 ? i : 4)))
        fail($sformatf("CMD_STATUS %0d after %0d commands", data, i + 1));
    end
    alloc_percent = 100;
    wait_cycles(200);
    if (fetches.size() != 5) fail($sformatf("%0d commands allocated, expected 5", fetches.size()));
    foreach (fetches[i]) begin
      mel_cmd_t c = fetches[i].cmd;
      if (!fetches[i].is_cmd || c.ctx != 100 + i || c.tag != 32'hC0DE_0000 + i || c.cq != 2'(i % 4)
          || c.op != mel_cmd_op_e'(1 + i % 6) || !c.all || c.area_a != 64'h9_1234_5000
          || c.area_b != 64'h7_ABCD_E000 || c.head_count != 6'h20 || !c.dim128 || !c.new_areas
          || c.ring != 4'd6 || c.head0 != 5'h13 || c.positions != 4'd5)
        fail($sformatf("command %0d fields %p", i, c));
    end
    expect_reg(RegCmdStatus, 4);
  endtask

  // coalescing: threshold, timer and the head write
  task automatic test_irq();
    do_reset();
    wait_cycles(2);
    setup_ring(1, 6, 6, 1);
    wr(RegCq + 32 + CqIrqCount, 5);
    wr(RegCq + 32 + CqIrqTimer, 32'h8000_0000);
    wr(RegCtrl, 1);
    record_delay = 1;
    doorbell(1, 4);
    wait_cycles(200);
    if (model_tail[1] != 4) fail("four records expected");
    if (irq[1]) fail("irq below the threshold");
    doorbell(1, 1);
    wait_cycles(200);
    if (!irq[1]) fail("irq at the threshold");
    host_head[1] = 3;
    wr(RegCq + 32 + CqHead, 3);
    wait_cycles(2);
    if (irq[1]) fail("irq after the head write");
    // timer of 300 cycles with two records pending
    wr(RegCq + 32 + CqIrqTimer, 32'h8000_0000 | 300);
    wait_cycles(250);
    if (irq[1]) fail("timer irq too early");
    wait_cycles(80);
    if (!irq[1]) fail("timer irq missing");
    wr(RegCq + 32 + CqHead, 3);
    wait_cycles(2);
    if (irq[1]) fail("timer did not restart on the head write");
    wr(RegCq + 32 + CqIrqTimer, 300);
    wait_cycles(400);
    if (irq[1]) fail("irq while IRQ_ENABLE is clear");
    host_head[1] = 5;
    wr(RegCq + 32 + CqHead, 5);
    wr(RegCq + 32 + CqIrqTimer, 32'h8000_0000 | 10);
    wait_cycles(50);
    if (irq[1]) fail("irq on an empty ring");
  endtask

  // credits: a ring of 4 entries takes at most 3 records until the host consumes
  task automatic test_credits();
    bit [31:0] data;
    do_reset();
    wait_cycles(2);
    setup_ring(2, 5, 2, 1);
    wr(RegCtrl, 1);
    record_delay = 1;
    doorbell(2, 10);
    wait_cycles(300);
    if (fetches.size() != 3)
      fail($sformatf("%0d fetches into a ring of 4, expected 3", fetches.size()));
    axil_read(RegCq + 64 + CqTail, data);
    if (data != 3) fail($sformatf("tail %0d", data));
    host_head[2] = 2;
    wr(RegCq + 64 + CqHead, 2);
    wait_cycles(300);
    if (fetches.size() != 5)
      fail($sformatf("%0d fetches after freeing two slots, expected 5", fetches.size()));
    // quiesce stops fetch
    wr(RegCtrl, 3);
    host_poll(2);
    wait_cycles(300);
    if (fetches.size() != 5) fail("fetch while quiesced");
    wr(RegCtrl, 1);
    for (int k = 0; k < 10; k++) begin
      host_poll(2);
      wait_cycles(100);
    end
    if (fetches.size() != 10)
      fail($sformatf("%0d fetches at the end, expected 10", fetches.size()));
  endtask

  // pairs
  task automatic expect_sq(input int n, input int unsigned head, input bit halted,
                           input string label);
    bit [31:0] data;
    axil_read(RegSq + 16'(32 * n) + SqHead, data);
    if (data != head) fail($sformatf("%s: SQ_HEAD %0d, expected %0d", label, data, head));
    axil_read(RegSq + 16'(32 * n) + SqStatus, data);
    if (data[0] != halted) fail($sformatf("%s: HALTED %0d, expected %0d", label, data[0], halted));
    if (data[15:8] != 0) fail($sformatf("%s: %0d entries left in the table", label, data[15:8]));
  endtask

  task automatic expect_pair(input mel_ext_way_e way, input int unsigned fetched,
                             input int unsigned records, input int n, input string label);
    if (ext_log.size() != 1) fail($sformatf("%s: %0d extension answers", label, ext_log.size()));
    else if (ext_log[0].way != way)
      fail($sformatf("%s: extension taken as %s, expected %s", label, ext_log[0].way.name(),
                     way.name()));
    if (fetches.size() != fetched)
      fail($sformatf("%s: %0d fetches, expected %0d", label, fetches.size(), fetched));
    if (model_tail[n] != records)
      fail($sformatf("%s: %0d records, expected %0d", label, model_tail[n], records));
    if (way != MEL_EXT_READ && ext_reads.size() != 0) fail($sformatf("%s: extension read", label));
  endtask

  task automatic expect_ext_read(input int n, input int unsigned index, input string label);
    if (ext_reads.size() != 1)
      fail($sformatf("%s: %0d extension reads, expected 1", label, ext_reads.size()));
    else if (ext_reads[0] != sq_base[n] + 64 * longint'(index))
      fail($sformatf("%s: extension read at %h", label, ext_reads[0]));
  endtask

  task automatic test_pairs();
    bit [31:0] data;

    // slot i + 1 published under quiesce, read at SQ_HEAD
    do_reset();
    setup_ring(0, 4, 4, 1);
    wr(RegCtrl, 1);
    pair_first[0].push_back(0);
    first_done_delay = 150;
    doorbell(0, 1);
    wait_cycles(40);
    wr(RegCtrl, 3);
    doorbell(0, 1);
    wait_cycles(500);
    expect_pair(MEL_EXT_READ, 1, 1, 0, "quiesce");
    expect_ext_read(0, 1, "quiesce");
    expect_sq(0, 2, 0, "quiesce");
    axil_read(RegStatus, data);
    if (!data[0]) fail("quiesce: not idle after the pair");

    // slot i + 1 already in the table
    do_reset();
    setup_ring(1, 4, 3, 1);
    wr(RegCtrl, 1);
    pair_first[1].push_back(0);
    first_done_delay = 100;
    doorbell(1, 2);
    wait_cycles(400);
    expect_pair(MEL_EXT_TAKE, 2, 1, 1, "take-over");
    expect_sq(1, 2, 0, "take-over");
    // the returned credit leaves room for six more records in a ring of 8
    doorbell(1, 6);
    wait_cycles(600);
    if (model_tail[1] != 7) fail($sformatf("take-over: %0d records after six more", model_tail[1]));

    // slot i + 1 in the table while a later slot waits for an entry
    do_reset();
    setup_ring(1, 4, 3, 1);
    wr(RegCtrl, 1);
    pair_first[1].push_back(0);
    first_done_delay = 100;
    alloc_budget = 2;
    doorbell(1, 3);
    wait_cycles(400);
    expect_pair(MEL_EXT_TAKE, 2, 1, 1, "take-over behind an offer");
    alloc_budget = -1;
    wait_cycles(300);
    if (fetches.size() != 3 || fetches[2].index != 2)
      fail("take-over behind an offer: slot 2 not fetched as a descriptor");
    if (model_tail[1] != 2)
      fail($sformatf("take-over behind an offer: %0d records, expected 2", model_tail[1]));
    expect_sq(1, 3, 0, "take-over behind an offer");

    // last credit used by the first slot, and no entry free
    do_reset();
    setup_ring(2, 4, 1, 1);
    wr(RegCtrl, 1);
    pair_first[2].push_back(0);
    first_done_delay = 60;
    alloc_budget = 1;
    doorbell(2, 2);
    wait_cycles(400);
    expect_pair(MEL_EXT_READ, 1, 1, 2, "last credit");
    expect_ext_read(2, 1, "last credit");
    expect_sq(2, 2, 0, "last credit");

    // slot i + 1 fetched but waiting for an entry
    do_reset();
    setup_ring(3, 4, 3, 1);
    wr(RegCtrl, 1);
    pair_first[3].push_back(0);
    first_done_delay = 60;
    alloc_budget = 1;
    doorbell(3, 2);
    wait_cycles(400);
    expect_pair(MEL_EXT_READ, 1, 1, 3, "waiting offer");
    expect_ext_read(3, 1, "waiting offer");
    expect_sq(3, 2, 0, "waiting offer");
    alloc_budget = -1;
    doorbell(3, 6);
    wait_cycles(600);
    if (model_tail[3] != 7)
      fail($sformatf("waiting offer: %0d records after six more", model_tail[3]));

    // tail between the slots, then the extension fetched as a descriptor of its own
    do_reset();
    setup_ring(0, 4, 4, 1);
    wr(RegCtrl, 1);
    pair_first[0].push_back(0);
    first_done_delay = 30;
    doorbell(0, 1);
    wait_cycles(300);
    expect_pair(MEL_EXT_MISSING, 1, 1, 0, "half published");
    expect_sq(0, 1, 0, "half published");
    doorbell(0, 1);
    wait_cycles(200);
    if (fetches.size() != 2 || fetches[1].index != 1)
      fail("half published: slot 1 not fetched as a descriptor");
    expect_sq(0, 2, 0, "half published, second slot");

    // across the wrap, taken over and read
    do_reset();
    setup_ring(1, 2, 4, 1);
    wr(RegCtrl, 1);
    doorbell(1, 3);
    wait_cycles(200);
    pair_first[1].push_back(3);
    first_done_delay = 100;
    doorbell(1, 2);
    wait_cycles(400);
    expect_pair(MEL_EXT_TAKE, 5, 4, 1, "wrap take-over");
    if (fetches[4].index != 0) fail("wrap take-over: slot 0 not fetched after slot 3");
    expect_sq(1, 1, 0, "wrap take-over");
    do_reset();
    setup_ring(1, 2, 4, 1);
    wr(RegCtrl, 1);
    doorbell(1, 3);
    wait_cycles(200);
    pair_first[1].push_back(3);
    first_done_delay = 150;
    doorbell(1, 1);
    wait_cycles(40);
    wr(RegCtrl, 3);
    doorbell(1, 1);
    wait_cycles(400);
    expect_pair(MEL_EXT_READ, 4, 4, 1, "wrap read");
    expect_ext_read(1, 0, "wrap read");
    expect_sq(1, 1, 0, "wrap read");

    // a ring of 2 slots never holds both slots
    do_reset();
    setup_ring(2, 1, 4, 1);
    wr(RegCtrl, 1);
    pair_first[2].push_back(0);
    first_done_delay = 30;
    doorbell(2, 1);
    wait_cycles(300);
    expect_pair(MEL_EXT_MISSING, 1, 1, 2, "two slots");
    expect_sq(2, 1, 0, "two slots");

    // SLVERR on the extension halts the ring past both slots
    do_reset();
    setup_ring(3, 4, 4, 1);
    wr(RegCtrl, 1);
    pair_first[3].push_back(0);
    first_done_delay = 150;
    ext_err_next = 1'b1;
    doorbell(3, 1);
    wait_cycles(40);
    wr(RegCtrl, 3);
    doorbell(3, 1);
    wait_cycles(400);
    expect_pair(MEL_EXT_READ, 1, 1, 3, "extension error");
    expect_sq(3, 2, 1, "extension error");

    // SLVERR on the first slot, then a restart with SQ_HEAD where it is
    do_reset();
    setup_ring(3, 4, 4, 1);
    wr(RegCtrl, 1);
    pair_first[3].push_back(0);
    first_err = 1'b1;
    doorbell(3, 1);
    wait_cycles(200);
    expect_sq(3, 1, 1, "first slot error");
    doorbell(3, 1);
    wait_cycles(100);
    if (fetches.size() != 1) fail("first slot error: fetched while halted");
    wr(RegSq + 16'(32 * 3) + SqCtrl, 3);
    wait_cycles(200);
    if (ext_log.size() != 0) fail("first slot error: extension asked");
    if (fetches.size() != 2 || fetches[1].index != 1)
      fail("first slot error: slot 1 not fetched after the restart");
    if (model_tail[3] != 2) fail($sformatf("first slot error: %0d records", model_tail[3]));
    expect_sq(3, 2, 0, "first slot error, restarted");
  endtask

  // one verdict, since code after $finish can still run in some simulators
  task automatic end_test();
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "test failed");
    end else begin
      $display("TEST PASSED");
      $finish;
    end
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    // a falling edge at the start, so the asynchronous reset also acts from a random state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    foreach (prof_status[s]) prof_status[s] = '0;
    foreach (prof_staging[s]) prof_staging[s] = '0;
    neighbours_reset();
    foreach (sq_next[n]) sq_next[n] = 0;
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(3);
    case (test_name)
      "regs": test_regs();
      "wrr": test_wrr();
      "wrr_order": test_wrr_order();
      "desc_carry": test_desc_carry();
      "traffic": test_traffic(1'b0);
      "reset": test_traffic(1'b1);
      "cmdq": test_cmdq();
      "irq": test_irq();
      "credits": test_credits();
      "pairs": test_pairs();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(5);
    end_test();
  end

endmodule
