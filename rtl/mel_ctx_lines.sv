module mel_ctx_lines
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type lookup_t = mel_ctx_lookup_t,
    parameter type lookup_rsp_t = mel_ctx_lookup_rsp_t,
    parameter type ctxu_t = mel_ctxu_t,
    parameter type rd_req_t = mel_rd_req_t
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic        [       MEL_ADDR_W-1:0] table_base,
    // lookup and pin
    input  logic                                lookup_valid,
    output logic                                lookup_ready,
    input  lookup_t                             lookup,
    output logic                                lookup_rsp_valid,
    output lookup_rsp_t                         lookup_rsp,
    input  logic                                unpin_valid,
    input  logic        [      MEL_CSLOT_W-1:0] unpin_cslot,
    // update acceptance
    input  logic                                ctxu_valid,
    output logic                                ctxu_ready,
    input  ctxu_t                               ctxu,
    output logic                                ctxu_line_invalid,
    output logic        [        MEL_CTX_W-1:0] ctxu_tag,
    output logic                                write_push,
    // fills
    output logic                                rd_req_valid,
    input  logic                                rd_req_ready,
    output rd_req_t                             rd_req,
    input  logic                                done_valid,
    input  logic        [      MEL_CSLOT_W-1:0] done_line,
    input  logic                                done_err,
    input  logic                                beat_valid,
    input  logic        [      MEL_CSLOT_W-1:0] beat_line,
    // table write outcomes
    input  logic                                result_valid,
    input  logic        [      MEL_CSLOT_W-1:0] result_line,
    input  logic                                result_err,
    input  logic                                result_clears,
    input  logic                                release_valid,
    input  logic        [      MEL_CSLOT_W-1:0] release_line,
    // refill answers
    output logic                                refill_answer_valid,
    output logic        [        MEL_JOB_W-1:0] refill_answer_job,
    output logic                                all_answer_valid,
    output logic        [        MEL_JOB_W-1:0] all_answer_job,
    output logic                                all_answer_err,
    // fault bits
    output logic                                fill_fault_valid,
    output logic        [        MEL_CTX_W-1:0] fill_fault_ctx,
    output logic                                update_fault_valid,
    output logic        [        MEL_CTX_W-1:0] update_fault_ctx,
    output logic        [        MEL_CTX_W-1:0] fault_read_ctx,
    input  logic                                fault_read_fault,
    // line flags
    output logic        [MEL_CACHE_ENTRIES-1:0] line_valid,
    output logic        [MEL_CACHE_ENTRIES-1:0] line_fault,
    output logic                                idle
);

  localparam int unsigned Entries = MEL_CACHE_ENTRIES;
  localparam int unsigned Jobs = CFG.num_jobs;
  localparam int unsigned CountW = 6;
  localparam int unsigned JobIndexW = (Jobs > 1) ? $clog2(Jobs) : 1;
  localparam int unsigned GroupLines = 16;
  localparam int unsigned Groups = Entries / GroupLines;
  localparam int unsigned GroupIndexW = (Groups > 1) ? $clog2(Groups) : 1;

  typedef logic [MEL_CSLOT_W-1:0] cslot_t;
  typedef logic [MEL_JOB_W-1:0] job_t;
  typedef logic [JobIndexW-1:0] job_index_t;
  typedef logic [GroupIndexW-1:0] group_index_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [Entries-1:0] line_vec_t;
  typedef logic [Jobs-1:0] job_vec_t;

  typedef enum logic [1:0] {
    LINE_INVALID = 2'd0,
    LINE_FILLING = 2'd1,
    LINE_VALID   = 2'd2
  } line_state_e;

  // lowest set bit, one-hot, from a prefix OR of the lines below
  function automatic line_vec_t first_line(input line_vec_t candidates);
    line_vec_t below;
    below = candidates << 1;
    for (int span = 1; span < Entries; span = span * 2) begin
      below = below | (below << span);
    end
    return candidates & ~below;
  endfunction

  // lowest set bit at or above start, wrapping
  function automatic line_vec_t pick_line(input line_vec_t candidates, input cslot_t start);
    line_vec_t upper;
    for (int line = 0; line < Entries; line++) begin
      upper[line] = candidates[line] && (cslot_t'(line) >= start);
    end
    return (upper != '0) ? first_line(upper) : first_line(candidates);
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
  line_state_e                 line_state     [Entries];
  logic        [MEL_CTX_W-1:0] line_tag       [Entries];
  count_t                      line_pins      [Entries];
  count_t                      line_waits     [Entries];
  job_t                        line_fill_job  [Entries];
  job_t                        line_refill_job[Entries];
  line_vec_t                   line_write;
  line_vec_t                   line_fill_req;
  line_vec_t                   line_refill;
  line_vec_t                   line_fence;
  cslot_t                      victim_ptr;

  // waiting lookups, one per job
  job_vec_t                    wait_valid;
  job_vec_t                    wait_ready;
  job_vec_t                    wait_err;
  cslot_t                      wait_cslot     [   Jobs];
  job_t                        wait_ptr;

  logic                        all_busy;
  logic                        all_err;
  job_t                        all_job;
  logic                        active;

  // ports come up one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // A lookup waits in a register, so the tag compares start from a flop. Each group of lines
  // compares against its own kept copy of the context, because synthesis would join equal
  // registers and drive all 64 compares from one net.
  logic held_valid;
  lookup_t held;

  (* keep *) logic [MEL_CTX_W-1:0] held_ctx[Groups];

  // line summaries
  line_vec_t tag_hit;
  line_vec_t line_filling;
  line_vec_t line_free;
  line_vec_t line_evictable;

  always_comb begin
    for (int line = 0; line < Entries; line++) begin
      automatic group_index_t group = group_index_t'(line / GroupLines);
      tag_hit[line] = (line_state[line] != LINE_INVALID) && (line_tag[line] == held_ctx[group]);
      line_filling[line] = (line_state[line] == LINE_FILLING);
      line_valid[line] = (line_state[line] == LINE_VALID);
      line_free[line] = (line_state[line] == LINE_INVALID) && (line_pins[line] == '0) &&
          !line_write[line];
      line_evictable[line] = (line_state[line] == LINE_VALID) && (line_pins[line] == '0) &&
          !line_write[line];
    end
  end

  // update acceptance
  logic   ctxu_fire;
  logic   ctxu_is_write;
  logic   ctxu_is_refill;
  logic   ctxu_is_all;
  cslot_t ctxu_line;
  logic   ctxu_line_done;

  assign ctxu_line = ctxu.cslot;
  assign ctxu_is_write = ctxu.op inside {MEL_CTXU_COMMIT, MEL_CTXU_FAULT, MEL_CTXU_WRITE,
                                         MEL_CTXU_AHEAD, MEL_CTXU_ROLLBACK};
  assign ctxu_is_refill = (ctxu.op == MEL_CTXU_REFILL);
  assign ctxu_is_all = (ctxu.op == MEL_CTXU_REFILL_ALL);
  assign ctxu_line_done = done_valid && (done_line == ctxu_line);

  always_comb begin
    ctxu_ready = 1'b0;
    if (active && !all_busy) begin
      if (ctxu_is_write) begin
        ctxu_ready = (line_state[ctxu_line] != LINE_FILLING) && !line_write[ctxu_line];
      end else if (ctxu_is_refill) begin
        ctxu_ready = !line_write[ctxu_line] && !line_refill[ctxu_line] && !ctxu_line_done;
      end else if (ctxu_is_all) begin
        ctxu_ready = (line_write == '0) && !done_valid;
      end else begin
        ctxu_ready = 1'b1;
      end
    end
  end

  assign ctxu_fire = ctxu_valid && ctxu_ready;
  assign ctxu_line_invalid = (line_state[ctxu_line] == LINE_INVALID);
  assign ctxu_tag = line_tag[ctxu_line];

  // an update of a line lost to a failed refill is answered with an error and not written,
  // because the line holds no table entry to build it from
  assign write_push = ctxu_fire && ctxu_is_write && (line_state[ctxu_line] == LINE_VALID);

  // lookup hit, free line or victim
  line_vec_t done_onehot;
  logic hit_any;
  cslot_t hit_line;
  logic hit_filling;
  line_vec_t free_first;
  line_vec_t evict_first;
  line_vec_t victim_onehot;
  logic victim_found;
  cslot_t victim_line;
  logic victim_evicts;
  logic lookup_fire;
  logic lookup_take;
  logic alloc;
  line_vec_t alloc_line;
  line_vec_t hit_take;

  always_comb begin
    for (int line = 0; line < Entries; line++) begin
      done_onehot[line] = (done_line == cslot_t'(line));
    end
  end

  assign hit_any = |tag_hit;
  assign hit_line = line_index(tag_hit);
  assign hit_filling = |(tag_hit & line_filling);
  assign free_first = first_line(line_free);
  assign evict_first = pick_line(line_evictable, victim_ptr);
  assign victim_onehot = (line_free != '0) ? free_first : evict_first;
  assign victim_found = (line_free != '0) || (line_evictable != '0);
  assign victim_evicts = (line_free == '0);
  assign victim_line = line_index(victim_onehot);

  // a lookup waits out an update or a fill landing on its line in the same cycle, to keep
  // pins, waits and state to one source per cycle
  assign lookup_take = held_valid && !ctxu_fire &&
      (hit_any ? !(done_valid && |(tag_hit & done_onehot)) : victim_found);
  assign lookup_ready = active && (!held_valid || lookup_take);
  assign lookup_fire = lookup_valid && lookup_ready;
  assign alloc = lookup_take && !hit_any;
  assign alloc_line = alloc ? victim_onehot : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held       <= '0;
      for (int group = 0; group < Groups; group++) begin
        held_ctx[group] <= '0;
      end
    end else if (lookup_fire) begin
      held_valid <= 1'b1;
      held       <= lookup;
      for (int group = 0; group < Groups; group++) begin
        held_ctx[group] <= lookup.ctx;
      end
    end else if (lookup_take) begin
      held_valid <= 1'b0;
    end
  end

  // The candidate counts are added from the registers alone, and a hit only selects among them
  // at the end, to keep the adders off the tag compares. A line takes a hit from its own compare
  // and fill event, which agrees with lookup_take because no context is cached in two lines.
  count_t pins_next [Entries];
  count_t waits_next[Entries];

  always_comb begin
    for (int line = 0; line < Entries; line++) begin
      automatic count_t pins = line_pins[line];
      automatic count_t waits = line_waits[line];
      automatic logic   unpin = unpin_valid && (unpin_cslot == cslot_t'(line));
      automatic logic   done = done_valid && done_onehot[line];
      automatic count_t pins_rest = unpin ? pins - 1'b1 : pins;
      automatic count_t waits_rest = alloc_line[line] ? count_t'(1) : waits;

      if (done && !done_err) begin
        pins_rest = unpin ? pins + waits - 1'b1 : pins + waits;
      end
      if (done) begin
        waits_rest = '0;
      end
      hit_take[line] = held_valid && !ctxu_fire && tag_hit[line] && !done;
      pins_next[line] = (hit_take[line] && !line_filling[line]) ? (unpin ? pins : pins + 1'b1) :
          pins_rest;
      waits_next[line] = (hit_take[line] && line_filling[line]) ? waits + 1'b1 : waits_rest;
    end
  end

  // fill requests, picked into a stage ahead of the request register
  line_vec_t fill_onehot;
  cslot_t fill_line;
  logic fill_take;
  logic stage_valid;
  logic stage_move;
  cslot_t stage_line;
  logic [MEL_CTX_W-1:0] stage_tag;
  job_t stage_job;

  assign fill_onehot = first_line(line_fill_req);
  assign fill_line   = line_index(fill_onehot);
  assign stage_move  = stage_valid && (!rd_req_valid || rd_req_ready);
  assign fill_take   = (line_fill_req != '0) && (!stage_valid || stage_move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_line  <= '0;
      stage_tag   <= '0;
      stage_job   <= '0;
    end else if (fill_take) begin
      stage_valid <= 1'b1;
      stage_line  <= fill_line;
      stage_tag   <= line_tag[fill_line];
      stage_job   <= line_fill_job[fill_line];
    end else if (stage_move) begin
      stage_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid <= 1'b0;
      rd_req       <= '0;
    end else if (stage_move) begin
      rd_req_valid   <= 1'b1;
      rd_req         <= '0;
      rd_req.addr    <= table_base + MEL_ADDR_W'({stage_tag, 6'b0});
      rd_req.beats   <= MEL_BEATS_W'(1);
      rd_req.dst     <= MEL_RD_CTXE;
      rd_req.dst_idx <= MEL_DSTIDX_W'(stage_line);
      rd_req.job     <= stage_job;
    end else if (rd_req_ready) begin
      rd_req_valid <= 1'b0;
    end
  end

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

        // counts
        line_pins[line]  <= pins_next[line];
        line_waits[line] <= waits_next[line];

        // new line
        if (alloc_line[line]) begin
          line_state[line]    <= LINE_FILLING;
          line_tag[line]      <= held_ctx[line/GroupLines];
          line_fill_req[line] <= 1'b1;
          line_fill_job[line] <= held.job;
        end

        // fill lands
        if (done_valid && done_onehot[line]) begin
          line_refill[line] <= 1'b0;
          line_fence[line]  <= 1'b0;
          if (done_err) begin
            line_state[line] <= LINE_INVALID;
          end else begin
            line_state[line] <= LINE_VALID;
          end
        end

        // updates
        if (write_push && (ctxu_line == index)) begin
          line_write[line] <= 1'b1;
        end
        if (release_valid && (release_line == index)) begin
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
        if (fill_take && fill_onehot[line]) begin
          line_fill_req[line] <= 1'b0;
        end
      end

      if (alloc && victim_evicts) begin
        victim_ptr <= victim_line + 1'b1;
      end

      // refill of every line
      if (ctxu_fire && ctxu_is_all) begin
        all_busy <= 1'b1;
        all_err  <= 1'b0;
        all_job  <= ctxu.job;
      end else if (all_busy) begin
        if (done_valid && line_fence[done_line] && done_err) begin
          all_err <= 1'b1;
        end
        if (line_fence == '0) begin
          all_busy <= 1'b0;
        end
      end
    end
  end

  // refill answers
  assign refill_answer_valid = done_valid && line_refill[done_line];
  assign refill_answer_job = line_refill_job[done_line];
  assign all_answer_valid = all_busy && (line_fence == '0);
  assign all_answer_job = all_job;
  assign all_answer_err = all_err;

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
        if (done_valid && wait_valid[job] && !wait_ready[job] && (wait_cslot[job] == done_line))
        begin
          wait_ready[job] <= 1'b1;
          wait_err[job]   <= done_err;
        end
        if (lookup_rsp_valid && (wait_job == job_t'(job))) begin
          wait_valid[job] <= 1'b0;
        end
        if (lookup_take && (held.job == job_t'(job))) begin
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

  // fault bit events
  logic fault_accept;
  line_vec_t fault_accept_match;

  assign fill_fault_valid = done_valid && done_err;
  assign fill_fault_ctx = line_tag[done_line];
  assign fault_accept = ctxu_fire && (ctxu.op == MEL_CTXU_FAULT);
  assign update_fault_valid = fault_accept;
  assign update_fault_ctx = ctxu_tag;

  // a FAULT update can arrive through a line lost to a failed refill after the context was
  // cached again in another line, so all lines of that context take the bit
  always_comb begin
    for (int line = 0; line < Entries; line++) begin
      fault_accept_match[line] = fault_accept && (line_tag[line] == ctxu_tag);
    end
  end

  // The fault bit of a new line is read one cycle after the line is taken, long before its
  // fill can land. Every later change of that bit reaches the line through the events below.
  logic   alloc_q;
  cslot_t alloc_line_q;

  assign fault_read_ctx = held.ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q      <= 1'b0;
      alloc_line_q <= '0;
    end else begin
      alloc_q      <= alloc;
      alloc_line_q <= victim_line;
    end
  end

  // line copies of the fault bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_fault <= '0;
    end else begin
      for (int line = 0; line < Entries; line++) begin
        automatic cslot_t index = cslot_t'(line);

        if (alloc_q && (alloc_line_q == index)) begin
          line_fault[line] <= fault_read_fault;
        end
        if (done_valid && done_err && (done_line == index)) begin
          line_fault[line] <= 1'b1;
        end
        if (result_valid && (result_line == index)) begin
          if (result_err) begin
            line_fault[line] <= 1'b1;
          end else if (result_clears) begin
            line_fault[line] <= 1'b0;
          end
        end
        if (fault_accept_match[line]) begin
          line_fault[line] <= 1'b1;
        end
      end
    end
  end

  assign idle = !held_valid && (line_filling == '0) && (line_write == '0) && !stage_valid &&
      !rd_req_valid;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  // handshakes
  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && !rd_req_ready |=>
      rd_req_valid && $stable(
      rd_req
  ))
  else $error("mel_ctx_lines: fill request dropped or changed while stalled");

  a_lookup_held :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid && !lookup_ready |=>
      lookup_valid && $stable(
      lookup
  ))
  else $error("mel_ctx_lines: lookup dropped or changed while stalled");

  a_ctxu_held :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_valid && !ctxu_ready |=>
      ctxu_valid && $stable(
      ctxu
  ))
  else $error("mel_ctx_lines: update dropped or changed while stalled");

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !lookup_ready && !ctxu_ready)
  else $error("mel_ctx_lines: port ready during reset");

  // one request per job
  a_lookup_job_range :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> int'(lookup.job) < int'(Jobs))
  else $error("mel_ctx_lines: lookup job %0d out of range", lookup.job);

  a_lookup_once :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_fire |->
      !wait_valid[job_index_t'(lookup.job)] && !(held_valid && held.job == lookup.job))
  else $error("mel_ctx_lines: second lookup from job %0d", lookup.job);

  a_refill_all_once :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_fire |-> !(all_busy && all_job == ctxu.job))
  else $error("mel_ctx_lines: update from job %0d during its refill of all lines", ctxu.job);

  a_unpin_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) unpin_valid |-> line_pins[unpin_cslot] != '0)
  else $error("mel_ctx_lines: unpin of unpinned line %0d", unpin_cslot);

  a_count_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_take && hit_any |-> line_pins[hit_line] != '1 && line_waits[hit_line] != '1)
  else $error("mel_ctx_lines: pin or wait count of line %0d full", hit_line);

  // line copies of the lookup
  logic held_copy_differs;

  always_comb begin
    held_copy_differs = 1'b0;
    for (int group = 0; group < Groups; group++) begin
      if (held_ctx[group] != held.ctx) begin
        held_copy_differs = 1'b1;
      end
    end
  end

  a_held_copies :
  assert property (@(posedge clk) disable iff (!rst_n) !held_copy_differs)
  else $error("mel_ctx_lines: group copy of the held context differs");

  a_hit_take_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_take == ((lookup_take && hit_any) ? line_vec_t'(1) << hit_line : '0))
  else $error("mel_ctx_lines: hit taken on lines %h, not on line %0d", hit_take, hit_line);

  a_alloc_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_line == (alloc ? line_vec_t'(1) << victim_line : '0))
  else $error("mel_ctx_lines: lines %h allocated, not line %0d", alloc_line, victim_line);

  // events land where expected
  a_fill_lands_on_filling :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |->
      line_filling[done_line] && !line_fill_req[done_line] &&
      !(stage_valid && stage_line == done_line))
  else $error("mel_ctx_lines: fill done for line %0d that is not reading", done_line);

  a_beat_lands_on_filling :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> line_filling[beat_line])
  else $error("mel_ctx_lines: fill beat for line %0d that is not reading", beat_line);

  a_result_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> line_write[result_line])
  else $error("mel_ctx_lines: table write result for line %0d with no write", result_line);

  a_release_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> line_write[release_line])
  else $error("mel_ctx_lines: table write release for line %0d with no write", release_line);

  a_stage_on_filling :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |->
      line_filling[stage_line] && line_tag[stage_line] == stage_tag)
  else $error("mel_ctx_lines: fill request of line %0d lost its line", stage_line);

  // victims
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |->
      line_pins[victim_line] == '0 && line_waits[victim_line] == '0 && !line_write[victim_line] &&
      line_state[victim_line] != LINE_FILLING && !line_refill[victim_line] &&
      !line_fence[victim_line])
  else $error("mel_ctx_lines: line %0d evicted while in use", victim_line);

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
  else $error("mel_ctx_lines: one context cached in two lines");

  a_line_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) !line_conflict)
  else $error("mel_ctx_lines: line holds a write during a fill or a stale fill flag");

  // back-to-back lookups
  logic last_alloc;
  cslot_t last_alloc_line;
  logic [MEL_CTX_W-1:0] last_alloc_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_alloc <= 1'b0;
    end else begin
      last_alloc <= alloc;
    end
  end

  always_ff @(posedge clk) begin
    last_alloc_line <= victim_line;
    last_alloc_ctx  <= held.ctx;
  end

  a_one_line_per_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_take && last_alloc && held.ctx == last_alloc_ctx |-> hit_any && hit_line == last_alloc_line)
  else $error("mel_ctx_lines: context %0d given a second line", held.ctx);

  a_victim_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc && last_alloc |-> victim_line != last_alloc_line)
  else $error("mel_ctx_lines: line %0d allocated twice", victim_line);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
