module mel_ctx
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type lookup_t = mel_ctx_lookup_t,
    parameter type lookup_rsp_t = mel_ctx_lookup_rsp_t,
    parameter type ctxu_t = mel_ctxu_t,
    parameter type ctxu_rsp_t = mel_ctxu_rsp_t,
    parameter type rd_req_t = mel_rd_req_t,
    parameter type rd_beat_t = mel_rd_beat_t,
    parameter type rd_done_t = mel_rd_done_t,
    parameter type wr_req_t = mel_wr_req_t,
    parameter type wr_data_t = mel_wr_data_t,
    parameter type wr_bevt_t = mel_wr_bevt_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  mel_ctrl_t                         ctrl,
    // lookup and pin
    input  logic                              lookup_valid,
    output logic                              lookup_ready,
    input  lookup_t                           lookup,
    output logic                              lookup_rsp_valid,
    output lookup_rsp_t                       lookup_rsp,
    // cached fields of one entry
    input  logic            [MEL_CSLOT_W-1:0] read_cslot,
    output mel_ctx_fields_t                   read_fields,
    output logic                              read_valid,
    // entry updates, written through
    input  logic                              ctxu_valid,
    output logic                              ctxu_ready,
    input  ctxu_t                             ctxu,
    output logic                              ctxu_rsp_valid,
    output ctxu_rsp_t                         ctxu_rsp,
    input  logic                              unpin_valid,
    input  logic            [MEL_CSLOT_W-1:0] unpin_cslot,
    // table reads
    output logic                              rd_req_valid,
    input  logic                              rd_req_ready,
    output rd_req_t                           rd_req,
    input  logic                              rd_beat_valid,
    input  rd_beat_t                          rd_beat,
    input  logic                              rd_done_valid,
    input  rd_done_t                          rd_done,
    // table writes
    output logic                              wr_req_valid,
    input  logic                              wr_req_ready,
    output wr_req_t                           wr_req,
    output logic                              wr_data_valid,
    input  logic                              wr_data_ready,
    output wr_data_t                          wr_data,
    input  logic                              bevt_valid,
    input  wr_bevt_t                          bevt,
    output logic                              idle
);

  localparam int unsigned Entries = MEL_CACHE_ENTRIES;
  localparam int unsigned Jobs = CFG.num_jobs;
  localparam int unsigned CountW = 6;
  localparam int unsigned JobIndexW = (Jobs > 1) ? $clog2(Jobs) : 1;

  typedef logic [MEL_CSLOT_W-1:0] cslot_t;
  typedef logic [MEL_JOB_W-1:0] job_t;
  typedef logic [JobIndexW-1:0] job_index_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [Entries-1:0] line_vec_t;
  typedef logic [Jobs-1:0] job_vec_t;

  typedef enum logic [1:0] {
    LINE_INVALID = 2'd0,
    LINE_FILLING = 2'd1,
    LINE_VALID   = 2'd2
  } line_state_e;

  // table entry layout
  function automatic mel_ctx_entry_t to_entry(input mel_ctx_fields_t fields);
    mel_ctx_entry_t entry;
    entry              = '0;
    entry.area_a       = fields.area_a;
    entry.area_b       = fields.area_b;
    entry.select       = fields.select;
    entry.fresh        = fields.fresh;
    entry.state        = fields.state;
    entry.head_count   = fields.head_count;
    entry.dim128       = fields.dim128;
    entry.fault_code   = fields.fault_code;
    entry.host_tag     = fields.host_tag;
    entry.commit_count = fields.commit_count;
    return entry;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // reserved bytes of the entry are ignored on a fill
  function automatic mel_ctx_fields_t from_entry(input mel_ctx_entry_t entry);
    mel_ctx_fields_t fields;
    fields.area_a       = entry.area_a;
    fields.area_b       = entry.area_b;
    fields.select       = entry.select;
    fields.fresh        = entry.fresh;
    fields.state        = entry.state;
    fields.head_count   = entry.head_count;
    fields.dim128       = entry.dim128;
    fields.fault_code   = entry.fault_code;
    fields.host_tag     = entry.host_tag;
    fields.commit_count = entry.commit_count;
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic mel_ctx_fields_t with_fault(input mel_ctx_fields_t fields, input logic fault);
    mel_ctx_fields_t shown;
    shown = fields;
    if (fault) begin
      shown.state = MEL_CTX_FAULTED;
    end
    return shown;
  endfunction

  // lowest set bit at or above start, wrapping
  function automatic logic [MEL_CSLOT_W:0] pick_line(input line_vec_t candidates,
                                                     input cslot_t start);
    logic [MEL_CSLOT_W:0] result;
    cslot_t index;
    result = '0;
    for (int step = Entries - 1; step >= 0; step--) begin
      index = start + cslot_t'(step);
      if (candidates[index]) begin
        result = {1'b1, index};
      end
    end
    return result;
  endfunction

  function automatic logic [MEL_JOB_W:0] pick_job(input job_vec_t candidates, input job_t start);
    logic [MEL_JOB_W:0] result;
    job_index_t index;
    result = '0;
    for (int step = Jobs - 1; step >= 0; step--) begin
      automatic int position = int'(start) + step;
      if (position >= int'(Jobs)) begin
        position = position - int'(Jobs);
      end
      index = job_index_t'(position);
      if (candidates[index]) begin
        result = {1'b1, job_t'(index)};
      end
    end
    return result;
  endfunction

  function automatic cslot_t line_index(input line_vec_t onehot);
    cslot_t index;
    index = '0;
    for (int line = 0; line < Entries; line++) begin
      if (onehot[line]) begin
        index = index | cslot_t'(line);
      end
    end
    return index;
  endfunction

  // cache lines
  line_state_e                     line_state     [Entries];
  logic            [MEL_CTX_W-1:0] line_tag       [Entries];
  count_t                          line_pins      [Entries];
  count_t                          line_waits     [Entries];
  job_t                            line_fill_job  [Entries];
  job_t                            line_refill_job[Entries];
  mel_ctx_fields_t                 line_fields    [Entries];
  line_vec_t                       line_write;
  line_vec_t                       line_fill_req;
  line_vec_t                       line_refill;
  line_vec_t                       line_fence;
  line_vec_t                       line_fault;
  cslot_t                          victim_ptr;

  // waiting lookups, one per job
  job_vec_t                        wait_valid;
  job_vec_t                        wait_ready;
  job_vec_t                        wait_err;
  cslot_t                          wait_cslot     [   Jobs];
  job_t                            wait_ptr;

  // table writes and update answers, one per job
  job_vec_t                        write_valid;
  job_vec_t                        write_clears;
  cslot_t                          write_cslot    [   Jobs];
  mel_ctx_fields_t                 write_fields   [   Jobs];
  job_vec_t                        answer_pending;
  job_vec_t                        answer_err;
  job_t                            answer_ptr;

  logic            [MEL_CSLOT_W:0] fill_pick;
  logic                            fill_take;
  cslot_t                          fill_line;
  logic                            write_push;
  logic                            all_busy;
  logic                            all_err;
  job_t                            all_job;
  logic                            active;

  // ports come up one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // line summaries
  line_vec_t tag_hit;
  line_vec_t line_filling;
  line_vec_t line_free;
  line_vec_t line_evictable;

  always_comb begin
    for (int line = 0; line < Entries; line++) begin
      tag_hit[line] = (line_state[line] != LINE_INVALID) && (line_tag[line] == lookup.ctx);
      line_filling[line] = (line_state[line] == LINE_FILLING);
      line_free[line] = (line_state[line] == LINE_INVALID) && (line_pins[line] == '0) &&
          !line_write[line];
      line_evictable[line] = (line_state[line] == LINE_VALID) && (line_pins[line] == '0) &&
          !line_write[line];
    end
  end

  // inbound events
  logic   done_line_valid;
  cslot_t done_line;
  logic   beat_line_valid;
  cslot_t beat_line;
  logic   bevt_table;
  job_t   bevt_job;
  cslot_t bevt_line;

  assign done_line_valid = rd_done_valid && (rd_done.dst == MEL_RD_CTXE);
  assign done_line = cslot_t'(rd_done.dst_idx);
  assign beat_line_valid = rd_beat_valid && (rd_beat.dst == MEL_RD_CTXE) && !rd_beat.err;
  assign beat_line = cslot_t'(rd_beat.dst_idx);
  assign bevt_table = bevt_valid && (bevt.src == MEL_WR_TABLE) && bevt.last;
  assign bevt_job = bevt.job;
  assign bevt_line = write_cslot[job_index_t'(bevt_job)];

  // update acceptance
  logic   ctxu_fire;
  logic   ctxu_is_write;
  logic   ctxu_is_refill;
  logic   ctxu_is_all;
  logic   ctxu_is_bad;
  cslot_t ctxu_line;
  logic   ctxu_line_done;

  assign ctxu_line = ctxu.cslot;
  assign ctxu_is_write = (ctxu.op == MEL_CTXU_COMMIT) || (ctxu.op == MEL_CTXU_FAULT) ||
      (ctxu.op == MEL_CTXU_WRITE);
  assign ctxu_is_refill = (ctxu.op == MEL_CTXU_REFILL);
  assign ctxu_is_all = (ctxu.op == MEL_CTXU_REFILL_ALL);
  assign ctxu_is_bad = !ctxu_is_write && !ctxu_is_refill && !ctxu_is_all;
  assign ctxu_line_done = done_line_valid && (done_line == ctxu_line);

  always_comb begin
    ctxu_ready = 1'b0;
    if (active && !all_busy) begin
      if (ctxu_is_write) begin
        ctxu_ready = (line_state[ctxu_line] != LINE_FILLING) && !line_write[ctxu_line];
      end else if (ctxu_is_refill) begin
        ctxu_ready = !line_write[ctxu_line] && !line_refill[ctxu_line] && !ctxu_line_done;
      end else if (ctxu_is_all) begin
        ctxu_ready = (line_write == '0) && !done_line_valid;
      end else begin
        ctxu_ready = 1'b1;
      end
    end
  end

  assign ctxu_fire  = ctxu_valid && ctxu_ready;

  // an update of a line lost to a failed refill is answered with an error and not written,
  // because the line holds no table entry to build it from
  assign write_push = ctxu_fire && ctxu_is_write && (line_state[ctxu_line] == LINE_VALID);

  // new entry value for a write
  mel_ctx_fields_t ctxu_old_fields;
  mel_ctx_fields_t ctxu_new_fields;

  assign ctxu_old_fields = with_fault(line_fields[ctxu_line], line_fault[ctxu_line]);

  always_comb begin
    ctxu_new_fields = ctxu_old_fields;
    case (ctxu.op)
      MEL_CTXU_COMMIT: begin
        ctxu_new_fields.select = ctxu_old_fields.select ^ ctxu.head_mask;
        ctxu_new_fields.fresh = ctxu_old_fields.fresh & ~ctxu.head_mask;
        ctxu_new_fields.host_tag = ctxu.host_tag;
        ctxu_new_fields.commit_count = ctxu_old_fields.commit_count + 32'd1;
      end
      MEL_CTXU_FAULT: begin
        ctxu_new_fields.state = MEL_CTX_FAULTED;
        ctxu_new_fields.fault_code = ctxu.fault_code;
      end
      MEL_CTXU_WRITE: begin
        ctxu_new_fields = ctxu.fields;
      end
      default: begin
      end
    endcase
  end

  // lookup hit, free line or victim
  logic hit_any;
  cslot_t hit_line;
  logic hit_filling;
  logic [MEL_CSLOT_W:0] free_pick;
  logic [MEL_CSLOT_W:0] evict_pick;
  logic victim_found;
  cslot_t victim_line;
  logic victim_evicts;
  logic lookup_fire;

  assign hit_any = |tag_hit;
  assign hit_line = line_index(tag_hit);
  assign hit_filling = line_filling[hit_line];
  assign free_pick = pick_line(line_free, '0);
  assign evict_pick = pick_line(line_evictable, victim_ptr);
  assign victim_found = free_pick[MEL_CSLOT_W] || evict_pick[MEL_CSLOT_W];
  assign victim_evicts = !free_pick[MEL_CSLOT_W];
  assign victim_line = free_pick[MEL_CSLOT_W] ? free_pick[MEL_CSLOT_W-1:0] :
      evict_pick[MEL_CSLOT_W-1:0];

  // a lookup waits out an update or a fill landing on its line in the same cycle, to keep
  // pins, waits and state to one source per cycle
  assign lookup_ready = active && !ctxu_fire &&
      (hit_any ? !(done_line_valid && (done_line == hit_line)) : victim_found);
  assign lookup_fire = lookup_valid && lookup_ready;

  // line state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < Entries; line++) begin
        line_state[line]      <= LINE_INVALID;
        line_tag[line]        <= '0;
        line_pins[line]       <= '0;
        line_waits[line]      <= '0;
        line_fill_job[line]   <= '0;
        line_refill_job[line] <= '0;
      end
      line_write    <= '0;
      line_fill_req <= '0;
      line_refill   <= '0;
      line_fence    <= '0;
      victim_ptr    <= '0;
      all_busy      <= 1'b0;
      all_err       <= 1'b0;
      all_job       <= '0;
    end else begin
      for (int line = 0; line < Entries; line++) begin
        automatic cslot_t index = cslot_t'(line);
        automatic count_t pins = line_pins[line];

        // lookup
        if (lookup_fire && hit_any && (hit_line == index)) begin
          if (hit_filling) begin
            line_waits[line] <= line_waits[line] + 1'b1;
          end else begin
            pins = pins + 1'b1;
          end
        end
        if (lookup_fire && !hit_any && (victim_line == index)) begin
          line_state[line]    <= LINE_FILLING;
          line_tag[line]      <= lookup.ctx;
          line_waits[line]    <= count_t'(1);
          line_fill_req[line] <= 1'b1;
          line_fill_job[line] <= lookup.job;
        end

        if (unpin_valid && (unpin_cslot == index)) begin
          pins = pins - 1'b1;
        end

        // fill lands
        if (done_line_valid && (done_line == index)) begin
          line_waits[line]  <= '0;
          line_refill[line] <= 1'b0;
          line_fence[line]  <= 1'b0;
          if (rd_done.err) begin
            line_state[line] <= LINE_INVALID;
          end else begin
            line_state[line] <= LINE_VALID;
            pins = pins + line_waits[line];
          end
        end

        // updates
        if (write_push && (ctxu_line == index)) begin
          line_write[line] <= 1'b1;
        end
        if (bevt_table && (bevt_line == index)) begin
          line_write[line] <= 1'b0;
        end
        if (ctxu_fire && ctxu_is_refill && (ctxu_line == index)) begin
          if (line_state[line] == LINE_VALID) begin
            line_state[line]    <= LINE_FILLING;
            line_fill_req[line] <= 1'b1;
            line_fill_job[line] <= ctxu.job;
          end
          if (line_state[line] != LINE_INVALID) begin
            line_refill[line]     <= 1'b1;
            line_refill_job[line] <= ctxu.job;
          end
        end
        if (ctxu_fire && ctxu_is_all) begin
          if (line_state[line] == LINE_VALID && line_pins[line] != '0) begin
            line_state[line]    <= LINE_FILLING;
            line_fill_req[line] <= 1'b1;
            line_fill_job[line] <= ctxu.job;
            line_fence[line]    <= 1'b1;
          end else if (line_state[line] == LINE_VALID) begin
            line_state[line] <= LINE_INVALID;
          end else if (line_state[line] == LINE_FILLING) begin
            line_fence[line] <= 1'b1;
          end
        end

        // fill request leaves
        if (fill_take && (fill_line == index)) begin
          line_fill_req[line] <= 1'b0;
        end

        line_pins[line] <= pins;
      end

      if (lookup_fire && !hit_any && victim_evicts) begin
        victim_ptr <= victim_line + 1'b1;
      end

      // refill of every line
      if (ctxu_fire && ctxu_is_all) begin
        all_busy <= 1'b1;
        all_err  <= 1'b0;
        all_job  <= ctxu.job;
      end else if (all_busy) begin
        if (done_line_valid && line_fence[done_line] && rd_done.err) begin
          all_err <= 1'b1;
        end
        if (line_fence == '0) begin
          all_busy <= 1'b0;
        end
      end
    end
  end

  // cached fields, no reset
  always_ff @(posedge clk) begin
    if (beat_line_valid) begin
      line_fields[beat_line] <= from_entry(mel_ctx_entry_t'(rd_beat.data));
    end
    if (bevt_table) begin
      if (bevt.err) begin
        line_fields[bevt_line].state <= MEL_CTX_FAULTED;
        line_fields[bevt_line].fault_code <= MEL_ERR_TABLE_WRITE;
      end else begin
        line_fields[bevt_line] <= write_fields[job_index_t'(bevt_job)];
      end
    end
  end

  assign read_fields = with_fault(line_fields[read_cslot], line_fault[read_cslot]);
  assign read_valid  = (line_state[read_cslot] == LINE_VALID);

  // lookup answers
  logic [MEL_JOB_W:0] wait_pick;
  job_t wait_job;

  assign wait_pick = pick_job(wait_valid & wait_ready, wait_ptr);
  assign wait_job = wait_pick[MEL_JOB_W-1:0];
  assign lookup_rsp_valid = wait_pick[MEL_JOB_W];

  always_comb begin
    lookup_rsp       = '0;
    lookup_rsp.job   = wait_job;
    lookup_rsp.cslot = wait_cslot[job_index_t'(wait_job)];
    lookup_rsp.err   = wait_err[job_index_t'(wait_job)];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= '0;
      wait_ready <= '0;
      wait_err   <= '0;
      wait_ptr   <= '0;
      for (int job = 0; job < Jobs; job++) begin
        wait_cslot[job] <= '0;
      end
    end else begin
      for (int job = 0; job < Jobs; job++) begin
        if (done_line_valid && wait_valid[job] && !wait_ready[job] &&
            (wait_cslot[job] == done_line)) begin
          wait_ready[job] <= 1'b1;
          wait_err[job]   <= rd_done.err;
        end
        if (lookup_rsp_valid && (wait_job == job_t'(job))) begin
          wait_valid[job] <= 1'b0;
        end
        if (lookup_fire && (lookup.job == job_t'(job))) begin
          wait_valid[job] <= 1'b1;
          wait_ready[job] <= hit_any && !hit_filling;
          wait_err[job]   <= 1'b0;
          wait_cslot[job] <= hit_any ? hit_line : victim_line;
        end
      end
      if (lookup_rsp_valid) begin
        wait_ptr <= (wait_job == job_t'(Jobs - 1)) ? '0 : wait_job + 1'b1;
      end
    end
  end

  // fill requests
  assign fill_pick = pick_line(line_fill_req, '0);
  assign fill_line = fill_pick[MEL_CSLOT_W-1:0];
  assign fill_take = fill_pick[MEL_CSLOT_W] && (!rd_req_valid || rd_req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid <= 1'b0;
      rd_req       <= '0;
    end else if (fill_take) begin
      rd_req_valid   <= 1'b1;
      rd_req         <= '0;
      rd_req.addr    <= ctrl.ctx_table_base + MEL_ADDR_W'({line_tag[fill_line], 6'b0});
      rd_req.beats   <= MEL_BEATS_W'(1);
      rd_req.dst     <= MEL_RD_CTXE;
      rd_req.dst_idx <= MEL_DSTIDX_W'(fill_line);
      rd_req.job     <= line_fill_job[fill_line];
    end else if (rd_req_ready) begin
      rd_req_valid <= 1'b0;
    end
  end

  // table writes
  logic issue_push_ready;
  logic issue_valid;
  job_index_t issue_job;
  logic data_push_ready;
  job_index_t data_job;
  logic wr_req_fire;
  logic [$clog2(Jobs+1)-1:0] unused_issue_count;
  logic [1:0] unused_data_count;

  mel_fifo #(
      .T(job_index_t),
      .DEPTH(Jobs)
  ) u_issue_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(write_push),
      .push_ready(issue_push_ready),
      .push_data(job_index_t'(ctxu.job)),
      .pop_valid(issue_valid),
      .pop_ready(wr_req_fire),
      .pop_data(issue_job),
      .count(unused_issue_count)
  );

  assign wr_req_valid = issue_valid && data_push_ready;
  assign wr_req_fire  = wr_req_valid && wr_req_ready;

  always_comb begin
    wr_req       = '0;
    wr_req.addr  = ctrl.ctx_table_base + MEL_ADDR_W'({line_tag[write_cslot[issue_job]], 6'b0});
    wr_req.beats = MEL_BEATS_W'(1);
    wr_req.job   = job_t'(issue_job);
  end

  mel_fifo #(
      .T(job_index_t),
      .DEPTH(2)
  ) u_data_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(wr_req_fire),
      .push_ready(data_push_ready),
      .push_data(issue_job),
      .pop_valid(wr_data_valid),
      .pop_ready(wr_data_ready),
      .pop_data(data_job),
      .count(unused_data_count)
  );

  assign wr_data.data = to_entry(write_fields[data_job]);
  assign wr_data.strb = '1;

  // pending writes and update answers
  logic [MEL_JOB_W:0] answer_pick;
  job_t answer_job;

  assign answer_pick = pick_job(answer_pending, answer_ptr);
  assign answer_job = answer_pick[MEL_JOB_W-1:0];
  assign ctxu_rsp_valid = answer_pick[MEL_JOB_W];

  always_comb begin
    ctxu_rsp     = '0;
    ctxu_rsp.job = answer_job;
    ctxu_rsp.err = answer_err[job_index_t'(answer_job)];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid    <= '0;
      write_clears   <= '0;
      answer_pending <= '0;
      answer_err     <= '0;
      answer_ptr     <= '0;
      for (int job = 0; job < Jobs; job++) begin
        write_cslot[job] <= '0;
      end
    end else begin
      for (int job = 0; job < Jobs; job++) begin
        automatic job_t index = job_t'(job);

        if (ctxu_rsp_valid && (answer_job == index)) begin
          answer_pending[job] <= 1'b0;
        end

        if (write_push && (ctxu.job == index)) begin
          write_valid[job] <= 1'b1;
          write_clears[job] <= (ctxu.op == MEL_CTXU_WRITE) &&
              ((ctxu.fields.state == MEL_CTX_ACTIVE) || (ctxu.fields.state == MEL_CTX_INVALID));
          write_cslot[job] <= ctxu_line;
        end
        if (bevt_table && (bevt_job == index)) begin
          write_valid[job]    <= 1'b0;
          answer_pending[job] <= 1'b1;
          answer_err[job]     <= bevt.err;
        end

        // refill answers
        if (done_line_valid && line_refill[done_line] && (line_refill_job[done_line] == index)) begin
          answer_pending[job] <= 1'b1;
          answer_err[job]     <= rd_done.err;
        end
        if (all_busy && (line_fence == '0) && (all_job == index)) begin
          answer_pending[job] <= 1'b1;
          answer_err[job]     <= all_err;
        end
        if (ctxu_fire && (ctxu.job == index) &&
            (line_state[ctxu_line] == LINE_INVALID) && (ctxu_is_refill || ctxu_is_write)) begin
          answer_pending[job] <= 1'b1;
          answer_err[job]     <= ctxu_is_write;
        end
        if (ctxu_fire && (ctxu.job == index) && ctxu_is_bad) begin
          answer_pending[job] <= 1'b1;
          answer_err[job]     <= 1'b1;
        end
      end
      if (ctxu_rsp_valid) begin
        answer_ptr <= (answer_job == job_t'(Jobs - 1)) ? '0 : answer_job + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_push) begin
      write_fields[job_index_t'(ctxu.job)] <= ctxu_new_fields;
    end
  end

  // context fault bits
  localparam int unsigned FaultSets = 3;

  logic [FaultSets-1:0] fault_set_valid;
  logic [MEL_CTX_W-1:0] fault_set_ctx[FaultSets];
  logic fault_clear_valid;
  logic fault_accept;
  logic [MEL_CTX_W-1:0] fault_accept_ctx;
  logic [MEL_CTX_W-1:0] fill_ctx;
  logic fill_fault;
  line_vec_t fault_accept_match;

  assign fault_accept = ctxu_fire && (ctxu.op == MEL_CTXU_FAULT);
  assign fault_accept_ctx = line_tag[ctxu_line];
  assign fill_ctx = line_tag[done_line];

  assign fault_set_valid[0] = done_line_valid && rd_done.err;
  assign fault_set_ctx[0] = fill_ctx;
  assign fault_set_valid[1] = fault_accept;
  assign fault_set_ctx[1] = fault_accept_ctx;
  assign fault_set_valid[2] = bevt_table && bevt.err;
  assign fault_set_ctx[2] = line_tag[bevt_line];
  assign fault_clear_valid = bevt_table && !bevt.err && write_clears[job_index_t'(bevt_job)];

  mel_ctx_fault #(
      .CFG(CFG),
      .SetPorts(FaultSets)
  ) u_fault (
      .clk(clk),
      .rst_n(rst_n),
      .set_valid(fault_set_valid),
      .set_ctx(fault_set_ctx),
      .clear_valid(fault_clear_valid),
      .clear_ctx(line_tag[bevt_line]),
      .read_ctx(fill_ctx),
      .read_fault(fill_fault)
  );

  // a FAULT update can arrive through a line lost to a failed refill after the context was
  // cached again in another line, so all lines of that context take the bit
  always_comb begin
    for (int line = 0; line < Entries; line++) begin
      fault_accept_match[line] = fault_accept && (line_tag[line] == fault_accept_ctx);
    end
  end

  // line copies, loaded when a fill lands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_fault <= '0;
    end else begin
      for (int line = 0; line < Entries; line++) begin
        automatic cslot_t index = cslot_t'(line);

        if (done_line_valid && (done_line == index)) begin
          line_fault[line] <= fill_fault;
        end
        if (bevt_table && (bevt_line == index)) begin
          if (bevt.err) begin
            line_fault[line] <= 1'b1;
          end else if (fault_clear_valid) begin
            line_fault[line] <= 1'b0;
          end
        end
        if (fault_accept_match[line]) begin
          line_fault[line] <= 1'b1;
        end
      end
    end
  end

  assign idle = (line_filling == '0) && (line_write == '0) && !rd_req_valid;

  logic unused_inputs;
  assign unused_inputs = ^{
    ctrl.enable,
    ctrl.quiesce,
    ctrl.watchdog_limit,
    rd_beat.dst_off,
    rd_done.dst_off,
    rd_done.job,
    rd_done.resp,
    bevt.cq,
    bevt.resp
  };

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  // handshakes
  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && !rd_req_ready |=>
      rd_req_valid && $stable(
      rd_req
  ))
  else $error("mel_ctx: fill request dropped or changed while stalled");

  a_wr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid && !wr_req_ready |=>
      wr_req_valid && $stable(
      wr_req
  ))
  else $error("mel_ctx: table write request dropped or changed while stalled");

  a_wr_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_valid && !wr_data_ready |=>
      wr_data_valid && $stable(
      wr_data
  ))
  else $error("mel_ctx: table write data dropped or changed while stalled");

  a_lookup_held :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid && !lookup_ready |=>
      lookup_valid && $stable(
      lookup
  ))
  else $error("mel_ctx: lookup dropped or changed while stalled");

  a_ctxu_held :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_valid && !ctxu_ready |=>
      ctxu_valid && $stable(
      ctxu
  ))
  else $error("mel_ctx: update dropped or changed while stalled");

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !lookup_ready && !ctxu_ready)
  else $error("mel_ctx: port ready during reset");

  // one request per job
  a_lookup_job_range :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> int'(lookup.job) < int'(Jobs))
  else $error("mel_ctx: lookup job %0d out of range", lookup.job);

  a_lookup_once :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_fire |-> !wait_valid[job_index_t'(lookup.job)])
  else $error("mel_ctx: second lookup from job %0d", lookup.job);

  a_ctxu_job_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_valid |-> int'(ctxu.job) < int'(Jobs))
  else $error("mel_ctx: update job %0d out of range", ctxu.job);

  a_ctxu_once :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_fire |->
      !write_valid[job_index_t'(ctxu.job)] && !answer_pending[job_index_t'(ctxu.job)] && !(all_busy && all_job == ctxu.job))
  else $error("mel_ctx: second update from job %0d", ctxu.job);

  a_unpin_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) unpin_valid |-> line_pins[unpin_cslot] != '0)
  else $error("mel_ctx: unpin of unpinned line %0d", unpin_cslot);

  // events land where expected
  a_fill_lands_on_filling :
  assert property (@(posedge clk) disable iff (!rst_n) done_line_valid |->
      line_filling[done_line] && !line_fill_req[done_line])
  else $error("mel_ctx: fill done for line %0d that is not reading", done_line);

  a_beat_lands_on_filling :
  assert property (@(posedge clk) disable iff (!rst_n) beat_line_valid |-> line_filling[beat_line])
  else $error("mel_ctx: fill beat for line %0d that is not reading", beat_line);

  a_bevt_matches_write :
  assert property (@(posedge clk) disable iff (!rst_n) bevt_valid && bevt.src == MEL_WR_TABLE |->
      bevt.last && int'(bevt.job) < int'(Jobs) && write_valid[job_index_t'(bevt.job)] && line_write[bevt_line])
  else $error("mel_ctx: table write response for job %0d with no write", bevt.job);

  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> issue_push_ready)
  else $error("mel_ctx: write issue queue overflow");

  // victims
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_fire && !hit_any |->
      line_pins[victim_line] == '0 && line_waits[victim_line] == '0 && !line_write[victim_line] &&
      line_state[victim_line] != LINE_FILLING && !line_refill[victim_line] &&
      !line_fence[victim_line])
  else $error("mel_ctx: line %0d evicted while in use", victim_line);

  // line invariants
  logic duplicate_tag;
  logic line_conflict;

  always_comb begin
    duplicate_tag = 1'b0;
    line_conflict = 1'b0;
    for (int first = 0; first < Entries; first++) begin
      if (line_write[first] && line_state[first] != LINE_VALID) begin
        line_conflict = 1'b1;
      end
      if (line_state[first] != LINE_FILLING &&
          (line_waits[first] != '0 || line_fill_req[first] || line_refill[first] ||
           line_fence[first])) begin
        line_conflict = 1'b1;
      end
      for (int second = first + 1; second < Entries; second++) begin
        if (line_state[first] != LINE_INVALID && line_state[second] != LINE_INVALID &&
            line_tag[first] == line_tag[second]) begin
          duplicate_tag = 1'b1;
        end
      end
    end
  end

  a_unique_tags :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_tag)
  else $error("mel_ctx: one context cached in two lines");

  a_line_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) !line_conflict)
  else $error("mel_ctx: line holds a write during a fill or a stale fill flag");

  // fault bits
  localparam int unsigned FaultIndexW = (CFG.num_ctx > 1) ? $clog2(CFG.num_ctx) : 1;

  logic fault_copy_stale;

  always_comb begin
    fault_copy_stale = 1'b0;
    for (int line = 0; line < Entries; line++) begin
      if (line_state[line] == LINE_VALID && 32'(line_tag[line]) < CFG.num_ctx &&
          line_fault[line] != u_fault.fault_bits[FaultIndexW'(line_tag[line])]) begin
        fault_copy_stale = 1'b1;
      end
    end
  end

  a_fault_copy :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_copy_stale)
  else $error("mel_ctx: cached fault flag differs from the context fault bit");

  a_fault_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && line_fault[read_cslot] |-> read_fields.state == MEL_CTX_FAULTED)
  else $error("mel_ctx: faulted context %0d shown as not faulted", line_tag[read_cslot]);

  // back-to-back lookups
  logic last_alloc;
  cslot_t last_alloc_line;
  logic [MEL_CTX_W-1:0] last_alloc_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_alloc <= 1'b0;
    end else begin
      last_alloc <= lookup_fire && !hit_any;
    end
  end

  always_ff @(posedge clk) begin
    last_alloc_line <= victim_line;
    last_alloc_ctx  <= lookup.ctx;
  end

  a_one_line_per_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_fire && last_alloc && lookup.ctx == last_alloc_ctx |-> hit_any && hit_line == last_alloc_line)
  else $error("mel_ctx: context %0d given a second line", lookup.ctx);

  a_victim_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_fire && !hit_any && last_alloc |-> victim_line != last_alloc_line)
  else $error("mel_ctx: line %0d allocated twice", victim_line);

  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bevt_table && answer_pending[job_index_t'(bevt_job)] && !(ctxu_rsp_valid && answer_job == bevt_job)))
  else $error("mel_ctx: second answer for job %0d", bevt_job);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
