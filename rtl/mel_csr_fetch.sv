module mel_csr_fetch
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type alloc_t = mel_alloc_t,
    parameter type rd_req_t = mel_rd_req_t,
    parameter type rd_done_t = mel_rd_done_t,
    parameter type rec_done_t = mel_rec_done_t,
    parameter type ext_req_t = mel_ext_req_t,
    parameter type ext_rsp_t = mel_ext_rsp_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            enable,
    input  logic                            quiesce,
    // register access
    /* verilator lint_off UNUSEDSIGNAL */  // word addresses, the low bits are zero
    input  logic      [MEL_AXIL_ADDR_W-1:0] reg_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [MEL_AXIL_DATA_W-1:0] reg_rdata,
    input  logic                            reg_wr_valid,
    input  logic      [MEL_AXIL_DATA_W-1:0] reg_wr_data,
    input  logic      [     MEL_RING_W-1:0] reg_wr_low,
    input  logic      [     MEL_RING_W-1:0] reg_wr_low_mask,
    // command queue head
    input  logic                            cmd_valid,
    input  mel_cmd_t                        cmd,
    output logic                            cmd_pop,
    // completion ring credits
    input  logic      [     MEL_NUM_CQ-1:0] credit_ready,
    input  logic      [     MEL_NUM_CQ-1:0] cq_faulted,
    output logic                            claim_valid,
    output logic      [                1:0] claim_cq,
    // job-table allocation
    input  logic                            alloc_ready,
    input  logic      [      MEL_JOB_W-1:0] alloc_idx,
    output logic                            alloc_valid,
    output alloc_t                          alloc,
    output logic      [     MEL_NUM_SQ-1:0] sq_halted,
    // extension slots of pairs
    input  logic                            ext_req_valid,
    input  ext_req_t                        ext_req,
    output logic                            ext_rsp_valid,
    output ext_rsp_t                        ext_rsp,
    input  logic                            drop_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // entries past the table size are never allocated
    input  logic      [      MEL_JOB_W-1:0] drop_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [                1:0] credit_return  [MEL_NUM_CQ],
    // descriptor reads
    output logic                            rd_req_valid,
    input  logic                            rd_req_ready,
    output rd_req_t                         rd_req,
    input  logic                            rd_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only descriptor errors matter here
    input  rd_done_t                        rd_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            rec_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the entry count needs only the job
    input  rec_done_t                       rec_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            busy
);

  localparam int unsigned Rings = MEL_NUM_SQ;
  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned IndexW = MEL_RING_W;
  localparam int unsigned EntryW = $clog2(NumJobs + 1);
  localparam int unsigned JobIdxW = $clog2(NumJobs);
  localparam int unsigned DescFetches = 2;
  // one place beyond the fetches for an extension read, rounded up to a power of two
  localparam int unsigned DescDepth = 4;
  localparam logic [MEL_AXIL_ADDR_W-1:0] RegionBase = 16'h0100;
  localparam int unsigned LowW = 32;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [EntryW-1:0] entry_count_t;

  function automatic index_t ring_mask(input logic [3:0] size_log2);
    return (size_log2 > 4'd12) ? '1 : index_t'((13'd1 << size_log2) - 1'b1);
  endfunction

  // register offsets within a ring
  localparam logic [4:0] OffBaseLo = 5'h00;
  localparam logic [4:0] OffBaseHi = 5'h04;
  localparam logic [4:0] OffSize = 5'h08;
  localparam logic [4:0] OffTail = 5'h0C;
  localparam logic [4:0] OffHead = 5'h10;
  localparam logic [4:0] OffWeight = 5'h14;
  localparam logic [4:0] OffCtrl = 5'h18;
  localparam logic [4:0] OffStatus = 5'h1C;

  logic         [     63:6] base            [Rings];
  logic         [      3:0] size_log2       [Rings];
  index_t                   tail            [Rings];
  index_t                   head            [Rings];
  logic         [      7:0] weight          [Rings];
  logic         [      7:0] quota           [Rings];
  logic         [Rings-1:0] ring_enable;
  logic         [Rings-1:0] halted;
  logic         [Rings-1:0] restart_pending;
  entry_count_t             entries         [Rings];
  logic         [      1:0] last_pick;
  logic         [ LowW-6:0] desc_low_q      [Rings];
  logic         [Rings-1:0] addr_written;

  // register decode
  logic                     in_region;
  logic         [      1:0] reg_ring;
  logic         [      4:0] reg_offset;
  logic         [Rings-1:0] write_ring;

  assign in_region  = reg_addr[MEL_AXIL_ADDR_W-1:7] == RegionBase[MEL_AXIL_ADDR_W-1:7];
  assign reg_ring   = reg_addr[6:5];
  assign reg_offset = {reg_addr[4:2], 2'b00};

  always_comb begin
    write_ring = '0;
    if (reg_wr_valid && in_region) begin
      write_ring[reg_ring] = 1'b1;
    end
  end

  // job to ring, written at allocation
  logic   [1:0] job_ring    [NumJobs];
  logic         job_is_cmd  [NumJobs];

  // offer register, held until the job table takes it
  logic         offer_valid;
  alloc_t       offer;
  logic         offer_fire;

  assign alloc_valid = offer_valid;
  assign alloc       = offer;
  assign offer_fire  = offer_valid && alloc_ready;

  // descriptor address of the offer, before the carry into the upper half
  logic [63:LowW] offer_high;
  logic [LowW-6:0] offer_low;

  // descriptor read queue
  rd_req_t desc_push;
  logic    desc_push_ready;
  logic [$clog2(DescDepth+1)-1:0] desc_count;
  logic    desc_room;
  logic    offer_push;
  logic    ext_rd_valid;
  rd_req_t ext_rd;
  logic    ext_push;
  rd_req_t queue_push;

  // A fetch leaves room for one extension read, so an extension never waits on the
  // descriptor fetches that follow it.
  assign desc_room  = 32'(desc_count) < DescFetches;
  assign offer_push = offer_fire && !offer.is_cmd;
  assign ext_push   = ext_rd_valid && !offer_push && desc_push_ready;
  assign queue_push = ext_push ? ext_rd : desc_push;

  always_comb begin
    desc_push         = '0;
    desc_push.addr    = {offer_high + (64 - LowW)'(offer_low[LowW-6]), offer_low[LowW-7:0], 6'b0};
    desc_push.beats   = MEL_BEATS_W'(1);
    desc_push.dst     = MEL_RD_DESC;
    desc_push.dst_idx = MEL_DSTIDX_W'(alloc_idx);
    desc_push.dst_off = '0;
    desc_push.job     = alloc_idx;
  end

  mel_fifo #(
      .T    (rd_req_t),
      .DEPTH(DescDepth)
  ) u_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(offer_push || ext_push),
      .push_ready(desc_push_ready),
      .push_data (queue_push),
      .pop_valid (rd_req_valid),
      .pop_ready (rd_req_ready),
      .pop_data  (rd_req),
      .count     (desc_count)
  );

  // eligibility
  index_t             mask       [Rings];
  index_t             mask_next  [Rings];
  index_t             tail_next  [Rings];
  index_t             head_next  [Rings];
  logic   [Rings-1:0] has_work;
  logic   [Rings-1:0] has_work_q;
  logic   [Rings-1:0] eligible;
  logic               run;
  logic               cmd_go;

  // The fetch path pauses for the cycle of an extension decision, which keeps SQ_HEAD and the
  // offer still while they are compared, and leaves the round as it is.
  assign run    = enable && !quiesce && !offer_valid && !ext_req_valid;
  assign cmd_go = run && cmd_valid && credit_ready[cmd.cq] && !cq_faulted[cmd.cq];

  // write bytes at register width
  logic [MEL_AXIL_DATA_W-1:0] low_wide;
  logic [MEL_AXIL_DATA_W-1:0] low_mask_wide;

  assign low_wide      = MEL_AXIL_DATA_W'(reg_wr_low);
  assign low_mask_wide = MEL_AXIL_DATA_W'(reg_wr_low_mask);

  // The written size, tail and head are merged from the ring's own registers and the strobed
  // write bytes, to keep the register file's read-modify-write out of the work compare.
  always_comb begin
    for (int n = 0; n < Rings; n++) begin
      mask[n] = ring_mask(size_log2[n]);
      mask_next[n] = mask[n];
      tail_next[n] = tail[n];
      head_next[n] = head[n];
      if (write_ring[n] && reg_offset == OffSize) begin
        mask_next[n] =
            ring_mask(4'(mel_merge_bytes(MEL_AXIL_DATA_W'(size_log2[n]), low_wide, low_mask_wide)));
      end
      if (write_ring[n] && reg_offset == OffTail) begin
        tail_next[n] =
            index_t'(mel_merge_bytes(MEL_AXIL_DATA_W'(tail[n]), low_wide, low_mask_wide));
      end
      if (write_ring[n] && reg_offset == OffHead && (!ring_enable[n] || halted[n])) begin
        head_next[n] =
            index_t'(mel_merge_bytes(MEL_AXIL_DATA_W'(head[n]), low_wide, low_mask_wide)) & mask[n];
      end
      addr_written[n] = write_ring[n] &&
          (reg_offset == OffBaseLo || reg_offset == OffBaseHi || reg_offset == OffHead);
      has_work[n] = (tail[n] & mask[n]) != head[n];
      eligible[n] = run && desc_room && ring_enable[n] && !halted[n] && has_work_q[n]
          && credit_ready[n] && !cq_faulted[n];
    end
  end

  // weighted round-robin, quotas reloaded from the weights when a round ends
  logic [Rings-1:0] with_quota;
  logic             new_round;
  logic [      7:0] round_quota  [Rings];
  logic [Rings-1:0] candidates;
  logic [      1:0] search_start;
  logic [      1:0] pick;
  logic             pick_valid;
  logic             sq_go;

  always_comb begin
    for (int n = 0; n < Rings; n++) begin
      with_quota[n] = eligible[n] && quota[n] != '0;
    end
    new_round = with_quota == '0 && eligible != '0;
    for (int n = 0; n < Rings; n++) begin
      round_quota[n] = new_round ? ((weight[n] == '0) ? 8'd1 : weight[n]) : quota[n];
    end
    candidates   = new_round ? eligible : with_quota;
    search_start = new_round ? last_pick + 2'd1 : last_pick;
    pick         = '0;
    pick_valid   = 1'b0;
    for (int step = Rings - 1; step >= 0; step--) begin
      logic [1:0] ring;
      ring = search_start + 2'(step);
      if (candidates[ring]) begin
        pick       = ring;
        pick_valid = 1'b1;
      end
    end
    sq_go = pick_valid && !cmd_go;
  end

  assign cmd_pop     = cmd_go;
  assign claim_valid = cmd_go || sq_go;
  assign claim_cq    = cmd_go ? cmd.cq : pick;

  // extension of a pair
  logic [JobIdxW-1:0] job_next        [NumJobs];
  logic [NumJobs-1:0] job_next_valid;
  logic [JobIdxW-1:0] ring_last       [  Rings];
  logic [  Rings-1:0] ring_last_valid;
  logic [JobIdxW-1:0] ext_first;
  logic [        1:0] ext_ring;
  logic               ext_offer;
  logic               ext_cancel;
  logic [  Rings-1:0] ext_read;
  logic [  Rings-1:0] ext_dropped;
  logic [  Rings-1:0] drop_hit;
  logic [JobIdxW-1:0] drop_entry;

  logic [       63:0] ext_addr;

  assign ext_addr = {
    base[ext_ring][63:LowW] + (64 - LowW)'(desc_low_q[ext_ring][LowW-6]),
    desc_low_q[ext_ring][LowW-7:0],
    6'b0
  };
  assign ext_first = ext_req.job[JobIdxW-1:0];
  assign ext_ring = ext_req.sq;
  assign ext_offer = offer_valid && !offer.is_cmd && offer.sq == ext_ring;
  assign drop_entry = drop_job[JobIdxW-1:0];

  // Slot i + 1 is in the table when a later fetch of the ring was allocated behind the first
  // slot, in the offer when it waits for an entry, and otherwise still at SQ_HEAD. An offer
  // that has no entry yet is withdrawn and read as the extension, because the entry it waits
  // for may be the one that the pair frees.
  always_comb begin
    ext_rsp_valid = ext_req_valid;
    ext_rsp       = '0;
    ext_cancel    = 1'b0;
    ext_read      = '0;
    if (ext_req_valid) begin
      if (job_next_valid[ext_first]) begin
        ext_rsp.way = MEL_EXT_TAKE;
        ext_rsp.job = MEL_JOB_W'(job_next[ext_first]);
      end else if (ext_offer && alloc_ready) begin
        ext_rsp.way = MEL_EXT_TAKE;
        ext_rsp.job = alloc_idx;
      end else if (ext_offer) begin
        ext_rsp.way = MEL_EXT_READ;
        ext_cancel  = 1'b1;
      end else if ((tail[ext_ring] & mask[ext_ring]) != head[ext_ring]) begin
        ext_rsp.way        = MEL_EXT_READ;
        ext_read[ext_ring] = 1'b1;
      end else begin
        ext_rsp.way = MEL_EXT_MISSING;
      end
    end
  end

  always_comb begin
    for (int n = 0; n < Rings; n++) begin
      ext_dropped[n]   = ext_cancel && offer.sq == 2'(n);
      drop_hit[n]      = drop_valid && job_ring[drop_entry] == 2'(n);
      credit_return[n] = 2'(ext_dropped[n]) + 2'(drop_hit[n]);
    end
  end

  // ring state
  logic [  Rings-1:0] sq_fetch;
  logic [  Rings-1:0] entry_done;
  logic [  Rings-1:0] desc_error;
  logic               done_in_range;
  logic               rd_in_range;
  logic [JobIdxW-1:0] done_job;
  logic [JobIdxW-1:0] rd_job;
  logic [JobIdxW-1:0] alloc_job;

  assign done_in_range = 32'(rec_done.job) < NumJobs;
  assign rd_in_range   = 32'(rd_done.job) < NumJobs;
  assign done_job      = rec_done.job[JobIdxW-1:0];
  assign rd_job        = rd_done.job[JobIdxW-1:0];
  assign alloc_job     = alloc_idx[JobIdxW-1:0];

  always_comb begin
    for (int n = 0; n < Rings; n++) begin
      sq_fetch[n] = sq_go && pick == 2'(n);
      entry_done[n] = rec_done_valid && done_in_range && !job_is_cmd[done_job]
          && job_ring[done_job] == 2'(n);
      desc_error[n] = rd_done_valid && rd_done.dst == MEL_RD_DESC && rd_done.err
          && rd_in_range && job_ring[rd_job] == 2'(n);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < Rings; n++) begin
        base[n]      <= '0;
        size_log2[n] <= '0;
        tail[n]      <= '0;
        head[n]      <= '0;
        weight[n]    <= 8'd1;
        quota[n]     <= '0;
        entries[n]   <= '0;
      end
      ring_enable     <= '0;
      halted          <= '0;
      restart_pending <= '0;
      has_work_q      <= '0;
      last_pick       <= 2'(Rings - 1);
    end else begin
      for (int n = 0; n < Rings; n++) begin
        // Work is registered ahead of arbitration from the next ring registers. A fetch clears
        // it for one cycle, in which the offer holds the fetch path anyway. A write of the base
        // or head clears it too, because the descriptor address follows a cycle behind them.
        has_work_q[n] <= ((tail_next[n] & mask_next[n]) != head_next[n]) && !sq_fetch[n] &&
            !ext_read[n] && !addr_written[n];

        // host writes
        if (write_ring[n]) begin
          unique case (reg_offset)
            OffBaseLo: base[n][31:6] <= reg_wr_data[31:6];
            OffBaseHi: base[n][63:32] <= reg_wr_data;
            OffSize:   size_log2[n] <= reg_wr_data[3:0];
            OffTail:   tail[n] <= reg_wr_data[IndexW-1:0];
            OffHead:   head[n] <= head_next[n];
            OffWeight: weight[n] <= reg_wr_data[7:0];
            OffCtrl: begin
              ring_enable[n] <= reg_wr_data[0];
              if (reg_wr_data[1]) begin
                restart_pending[n] <= 1'b1;
              end
            end
            default:   ;
          endcase
        end

        // quotas of the current round
        if (sq_go) begin
          quota[n] <= round_quota[n] - 8'(sq_fetch[n]);
        end

        // fetch
        if (sq_fetch[n] || ext_read[n]) begin
          head[n] <= (head[n] + 1'b1) & mask[n];
        end
        entries[n] <= entries[n] + entry_count_t'(sq_fetch[n]) - entry_count_t'(entry_done[n]) -
            entry_count_t'(ext_dropped[n]) - entry_count_t'(drop_hit[n]);

        // halt and restart
        if (restart_pending[n] && entries[n] == '0) begin
          halted[n]          <= 1'b0;
          restart_pending[n] <= 1'b0;
        end else if (desc_error[n]) begin
          halted[n] <= 1'b1;
        end
      end
      if (sq_go) begin
        last_pick <= pick;
      end
    end
  end

  // The descriptor address is summed in two halves. Bits 31 to 6 and their carry are registered
  // a cycle behind the base and head, and the upper half takes the carry as the offer is pushed
  // into the read queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < Rings; n++) begin
        desc_low_q[n] <= '0;
      end
    end else begin
      for (int n = 0; n < Rings; n++) begin
        desc_low_q[n] <= {1'b0, base[n][LowW-1:6]} + (LowW - 5)'(head[n]);
      end
    end
  end

  // offer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
      offer       <= '0;
      offer_high  <= '0;
      offer_low   <= '0;
    end else if (offer_fire || ext_cancel) begin
      offer_valid <= 1'b0;
    end else if (cmd_go) begin
      offer_valid  <= 1'b1;
      offer        <= '0;
      offer.is_cmd <= 1'b1;
      offer.cq     <= cmd.cq;
      offer.cmd    <= cmd;
      offer_high   <= '0;
      offer_low    <= '0;
    end else if (sq_go) begin
      offer_valid    <= 1'b1;
      offer          <= '0;
      offer.sq       <= pick;
      offer.sq_index <= head[pick];
      offer.cq       <= pick;
      offer_high     <= base[pick][63:LowW];
      offer_low      <= desc_low_q[pick];
    end
  end

  // job table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < NumJobs; j++) begin
        job_ring[j]   <= '0;
        job_is_cmd[j] <= 1'b0;
      end
    end else if (offer_fire && 32'(alloc_idx) < NumJobs) begin
      job_ring[alloc_job]   <= offer.sq;
      job_is_cmd[alloc_job] <= offer.is_cmd;
    end
  end

  // The extension read takes the first slot's entry and an offset of one beat, which is how the
  // job table tells it from a descriptor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_rd_valid <= 1'b0;
      ext_rd       <= '0;
    end else if (ext_push) begin
      ext_rd_valid <= 1'b0;
    end else if (ext_cancel || ext_read != '0) begin
      ext_rd_valid   <= 1'b1;
      ext_rd         <= '0;
      ext_rd.addr    <= ext_cancel ? desc_push.addr : ext_addr;
      ext_rd.beats   <= MEL_BEATS_W'(1);
      ext_rd.dst     <= MEL_RD_DESC;
      ext_rd.dst_idx <= MEL_DSTIDX_W'(ext_req.job);
      ext_rd.dst_off <= MEL_DSTOFF_W'(1);
      ext_rd.job     <= ext_req.job;
    end
  end

  // next fetch of the same ring behind each entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_next_valid  <= '0;
      ring_last_valid <= '0;
      for (int j = 0; j < NumJobs; j++) begin
        job_next[j] <= '0;
      end
      for (int n = 0; n < Rings; n++) begin
        ring_last[n] <= '0;
      end
    end else if (offer_fire && 32'(alloc_idx) < NumJobs) begin
      job_next_valid[alloc_job] <= 1'b0;
      for (int n = 0; n < Rings; n++) begin
        if (ring_last[n] == alloc_job) begin
          ring_last_valid[n] <= 1'b0;
        end
      end
      if (!offer.is_cmd) begin
        if (ring_last_valid[offer.sq] && ring_last[offer.sq] != alloc_job) begin
          job_next_valid[ring_last[offer.sq]] <= 1'b1;
          job_next[ring_last[offer.sq]]       <= alloc_job;
        end
        ring_last[offer.sq]       <= alloc_job;
        ring_last_valid[offer.sq] <= 1'b1;
      end
    end
  end

  assign sq_halted = halted;
  assign busy      = offer_valid || desc_count != '0 || ext_rd_valid;

  // register read
  always_comb begin
    reg_rdata = '0;
    if (in_region) begin
      unique case (reg_offset)
        OffBaseLo: reg_rdata = {base[reg_ring][31:6], 6'b0};
        OffBaseHi: reg_rdata = base[reg_ring][63:32];
        OffSize:   reg_rdata = {28'b0, size_log2[reg_ring]};
        OffTail:   reg_rdata = {20'b0, tail[reg_ring]};
        OffHead:   reg_rdata = {20'b0, head[reg_ring]};
        OffWeight: reg_rdata = {24'b0, weight[reg_ring]};
        OffCtrl:   reg_rdata = {31'b0, ring_enable[reg_ring]};
        OffStatus: reg_rdata = {16'b0, 8'(entries[reg_ring]), 7'b0, halted[reg_ring]};
        default:   reg_rdata = '0;
      endcase
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  logic claim_hit_ext;

  assign claim_hit_ext = claim_valid && !cmd_go && claim_cq == ext_ring;

  a_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_ready && !ext_cancel |=> alloc_valid && $stable(
      alloc
  ))
  else $error("mel_csr_fetch: allocation dropped or changed while waiting");

  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_fire && !offer.is_cmd |-> desc_push_ready)
  else $error("mel_csr_fetch: descriptor queue full at allocation");

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ))
  else $error("mel_csr_fetch: descriptor read dropped or changed while waiting");

  a_ext_single :
  assert property (@(posedge clk) disable iff (!rst_n) ext_req_valid |-> !ext_rd_valid)
  else $error("mel_csr_fetch: extension asked while the last one is still unread");

  a_ext_no_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      ext_req_valid |-> !sq_fetch[ext_ring] && !claim_hit_ext)
  else $error("mel_csr_fetch: ring %0d fetched while its extension was decided", ext_ring);

  // the extension is slot i + 1, so SQ_HEAD ends two past the first slot
  a_ext_read_next :
  assert property (@(posedge clk) disable iff (!rst_n) ext_read != '0 |->
                   head[ext_ring] == ((ext_req.sq_index + 1'b1) & mask[ext_ring]))
  else
    $error(
        "mel_csr_fetch: ring %0d extension read at %03h after slot %03h",
        ext_ring,
        head[ext_ring],
        ext_req.sq_index
    );

  // A waiting offer answers the ask only when no later fetch of the ring is linked behind the
  // first slot. With slot i + 1 linked, the offer is a later slot and plays no part.
  a_ext_offer_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      ext_req_valid && ext_offer && !job_next_valid[ext_first] |->
      offer.sq_index == ((ext_req.sq_index + 1'b1) & mask[ext_ring]))
  else
    $error(
        "mel_csr_fetch: ring %0d offer %03h is not the slot after %03h",
        ext_ring,
        offer.sq_index,
        ext_req.sq_index
    );

  a_one_claim :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmd_go && sq_go))
  else $error("mel_csr_fetch: command and ring fetched in one cycle");

  a_alloc_index :
  assert property (@(posedge clk) disable iff (!rst_n) offer_fire |-> 32'(alloc_idx) < NumJobs)
  else $error("mel_csr_fetch: job index %0d past the table", alloc_idx);

  for (genvar n = 0; n < Rings; n++) begin : g_check
    // the count includes an offer that is loaded but not yet taken by the job table
    a_entries_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(entries[n]) <= NumJobs + 1)
    else $error("mel_csr_fetch: ring %0d counts more entries than the table holds", n);

    a_entry_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_done[n] && !sq_fetch[n] |-> entries[n] != '0)
    else $error("mel_csr_fetch: ring %0d entry done with none counted", n);

    logic   [3:0] size_written;
    index_t       tail_written;
    index_t       head_written;

    assign size_written = 4'(mel_merge_bytes(
        MEL_AXIL_DATA_W'(size_log2[n]), low_wide, low_mask_wide
    ));
    assign tail_written = index_t'(mel_merge_bytes(
        MEL_AXIL_DATA_W'(tail[n]), low_wide, low_mask_wide
    ));
    assign head_written = index_t'(mel_merge_bytes(
        MEL_AXIL_DATA_W'(head[n]), low_wide, low_mask_wide
    ));

    a_size_merge :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_ring[n] && reg_offset == OffSize |-> reg_wr_data[3:0] == size_written)
    else $error("mel_csr_fetch: ring %0d size merged as %0d", n, size_written);

    a_tail_merge :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_ring[n] && reg_offset == OffTail |-> reg_wr_data[IndexW-1:0] == tail_written)
    else $error("mel_csr_fetch: ring %0d tail merged as %03h", n, tail_written);

    a_head_merge :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_ring[n] && reg_offset == OffHead |-> reg_wr_data[IndexW-1:0] == head_written)
    else $error("mel_csr_fetch: ring %0d head merged as %03h", n, head_written);

    a_fetch_has_work :
    assert property (@(posedge clk) disable iff (!rst_n)
        sq_fetch[n] |-> (tail[n] & mask[n]) != head[n] && !halted[n] && ring_enable[n])
    else $error("mel_csr_fetch: ring %0d fetched with no work", n);

    // The full sum is registered at the fetch rather than taken with $past, because one
    // simulator gave every ring the $past of ring 0 for a net declared in this loop.
    logic        fetched;
    logic [63:6] fetch_addr;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetched    <= 1'b0;
        fetch_addr <= '0;
      end else begin
        fetched <= sq_fetch[n];
        if (sq_fetch[n]) begin
          fetch_addr <= base[n] + 58'(head[n]);
        end
      end
    end

    a_desc_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        fetched |-> desc_push.addr[63:6] == fetch_addr)
    else $error("mel_csr_fetch: ring %0d fetched before its descriptor address settled", n);

    a_work_current :
    assert property (@(posedge clk) disable iff (!rst_n) has_work_q[n] |-> has_work[n])
    else $error("mel_csr_fetch: ring %0d shows work it no longer has", n);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
