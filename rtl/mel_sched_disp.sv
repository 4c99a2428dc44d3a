module mel_sched_disp
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type task_t = mel_task_t
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // running entries
    input  logic             [CFG.num_jobs-1:0] run,
    input  logic             [CFG.num_jobs-1:0] run_begin,
    input  logic             [CFG.num_jobs-1:0] job_stop,
    input  logic             [CFG.num_jobs-1:0] prof_dim128,
    input  mel_gate_e                           gating               [CFG.num_jobs],
    input  logic             [   MEL_BUF_W-1:0] buf_idx              [CFG.num_jobs],
    /* verilator lint_off UNUSEDSIGNAL */  // only the E4M3 bits of a profile are read here
    input  mel_prof_params_t                    prof_params          [MEL_NUM_BUFS],
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // descriptor and fields are read in parts
    input  mel_desc_t                           desc_q               [CFG.num_jobs],
    input  mel_ctx_fields_t                     fields_q             [CFG.num_jobs],
    input  mel_ext_desc_t                       ext_q                [CFG.num_jobs],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [CFG.num_jobs-1:0] heads_done,
    output logic             [CFG.num_jobs-1:0] pending,
    // head tasks towards the page pool
    output logic                                disp_valid,
    input  logic                                disp_ready,
    output task_t                               disp_task,
    output logic                                disp_dim128,
    output logic                                disp_clear,
    output logic             [  MEL_ADDR_W-1:0] disp_fill_state_addr,
    output logic             [  MEL_ADDR_W-1:0] disp_fill_z_addr,
    output logic             [  MEL_ADDR_W-1:0] disp_spill_state_addr,
    output logic             [  MEL_ADDR_W-1:0] disp_spill_z_addr,
    output logic             [  MEL_ADDR_W-1:0] disp_out_addr,
    output logic             [            31:0] disp_out_stride,
    output logic             [  MEL_ADDR_W-1:0] disp_scale_addr,
    output logic             [  MEL_AREA_W-1:0] disp_area,
    output logic             [  MEL_AREA_W-1:0] disp_areas,
    output logic             [  MEL_AREA_W-1:0] disp_writes,
    output logic             [            31:0] disp_stride,
    output logic             [ MEL_AREA_W+31:0] disp_span
);

  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned EntryW = NumJobs > 1 ? $clog2(NumJobs) : 1;
  localparam int unsigned OffsetW = 32 + MEL_HEAD_W;
  localparam int unsigned LowW = 32;
  localparam int unsigned SpanW = MEL_AREA_W + LowW;

  typedef logic [EntryW-1:0] job_idx_t;
  typedef logic [NumJobs-1:0] job_vec_t;
  typedef logic [LowW:0] addr_low_t;
  typedef logic [MEL_ADDR_W-1:LowW] addr_high_t;
  typedef logic [LowW+1:0] area_low_t;
  typedef logic [MEL_AREA_W-1:0] area_t;
  typedef logic [SpanW-1:0] span_t;

  // address sums, split so that no carry runs through more than half of an address in a cycle
  function automatic addr_low_t add_low(input logic [LowW-1:0] base, input logic [LowW-1:0] offset);
    return {1'b0, base} + {1'b0, offset};
  endfunction

  function automatic addr_high_t add_high(input addr_high_t base,
                                          input logic [OffsetW-1:LowW] offset, input logic carry);
    return base + addr_high_t'(offset) + addr_high_t'(carry);
  endfunction

  // area sums take the area step beside the head offset, so their carry is up to two
  function automatic area_low_t add_area_low(
      input logic [LowW-1:0] base, input logic [LowW-1:0] step, input logic [LowW-1:0] offset);
    return area_low_t'(base) + area_low_t'(step) + area_low_t'(offset);
  endfunction

  function automatic addr_high_t add_area_high(
      input addr_high_t base, input logic [SpanW-1:LowW] step, input logic [1:0] carry);
    return base + addr_high_t'(step) + addr_high_t'(carry);
  endfunction

  logic     [MEL_HCNT_W-1:0] sent_q       [NumJobs];
  logic     [   OffsetW-1:0] head_offset_q[NumJobs];
  logic     [   OffsetW-1:0] fp8_offset_q [NumJobs];
  logic     [          31:0] gate_offset_q[NumJobs];
  job_vec_t                  stop_q;

  // choice among running entries on last cycle's stop, with its operands registered
  // ahead of the adders
  job_vec_t                  cand;
  logic                      pick_any;
  job_idx_t                  pick_idx;
  job_idx_t                  pick_ptr_q;
  logic                      picked_q;
  logic                      stepped_q;
  job_idx_t                  picked_idx_q;
  logic                      high_q;
  logic                      out_valid_q;
  job_idx_t                  out_job_q;
  logic                      pick;
  logic                      load;
  logic                      out_drop;

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      cand[j] = run[j] && !stop_q[j] && sent_q[j] != desc_q[j].head_count;
      heads_done[j] = sent_q[j] == desc_q[j].head_count;
      pending[j]    = ((high_q || out_valid_q) && out_job_q == job_idx_t'(j)) ||
          ((picked_q || stepped_q) && picked_idx_q == job_idx_t'(j));
    end
  end

  mel_sched_rr #(
      .N(NumJobs),
      .W(EntryW)
  ) u_rr (
      .request(cand),
      .pointer(pick_ptr_q),
      .any    (pick_any),
      .grant  (pick_idx)
  );

  assign pick       = pick_any && !picked_q && !stepped_q && !high_q && !out_valid_q;
  assign load       = stepped_q && run[picked_idx_q] && !stop_q[picked_idx_q];
  assign out_drop   = out_valid_q && job_stop[out_job_q];
  assign disp_valid = out_valid_q && !job_stop[out_job_q];

  // operands of the chosen head
  /* verilator lint_off UNUSEDSIGNAL */  // read in parts
  mel_desc_t                        desc;
  mel_ctx_fields_t                  fields;
  mel_desc_t                        op_desc_q;
  mel_ext_desc_t                    op_ext_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [MEL_HEAD_W-1:0] head;
  area_t                            count;
  area_t                            cur;
  area_t                            next;
  logic            [MEL_HCNT_W-1:0] op_sent_q;
  logic            [MEL_HEAD_W-1:0] op_head_q;
  logic            [   OffsetW-1:0] op_offset_q;
  logic            [   OffsetW-1:0] op_fp8_offset_q;
  logic            [          31:0] op_gate_q;
  logic            [   OffsetW-1:0] op_gate_step_q;
  logic                             op_clear_q;
  logic                             op_dim128_q;
  logic            [ MEL_BUF_W-1:0] op_buf_q;

  assign desc   = desc_q[pick_idx];
  assign fields = fields_q[pick_idx];
  assign head   = desc.head0 + MEL_HEAD_W'(sent_q[pick_idx]);
  assign count  = mel_area_count(fields.ring);
  assign cur    = fields.cur[head];
  assign next   = cur == count - 1'b1 ? '0 : cur + 1'b1;

  always_ff @(posedge clk) begin
    if (pick) begin
      op_desc_q <= desc;
      op_sent_q <= sent_q[pick_idx];
      op_head_q <= head;
      op_offset_q <= head_offset_q[pick_idx];
      op_fp8_offset_q <= fp8_offset_q[pick_idx];
      op_ext_q <= desc.ext ? ext_q[pick_idx] : '0;
      op_gate_q <= gate_offset_q[pick_idx];
      op_gate_step_q  <= gating[pick_idx] == MEL_GATE_SCALAR ?
          OffsetW'(gate_offset_q[pick_idx]) : head_offset_q[pick_idx];
      op_clear_q <= fields.fresh[head];
      op_dim128_q <= prof_dim128[pick_idx];
      op_buf_q <= buf_idx[pick_idx];
    end
  end

  // The fill reads area cur and the first spill writes area cur+1. A ring places area s at its
  // base plus s strides, and an A/B pair names areas 0 and 1 by their own bases. The product of
  // the area and the stride is registered in the cycle after the pick.
  logic  [MEL_ADDR_W-1:0] fill_base_q;
  logic  [MEL_ADDR_W-1:0] spill_base_q;
  area_t                  fill_area_q;
  area_t                  spill_area_q;
  area_t                  count_q;
  area_t                  writes_q;
  logic  [          31:0] stride_q;
  span_t                  fill_step_q;
  span_t                  spill_step_q;
  span_t                  span_q;

  always_ff @(posedge clk) begin
    if (pick) begin
      fill_area_q  <= cur;
      spill_area_q <= next;
      count_q      <= count;
      writes_q     <= mel_area_writes(fields.ring, desc.tokens);
      if (fields.ring == '0) begin
        fill_base_q  <= cur[0] ? fields.area_b : fields.area_a;
        spill_base_q <= next[0] ? fields.area_b : fields.area_a;
        stride_q     <= '0;
      end else begin
        fill_base_q  <= fields.area_a;
        spill_base_q <= fields.area_a;
        stride_q     <= fields.area_b[31:0];
      end
    end
    if (picked_q) begin
      fill_step_q  <= mel_area_offset(fill_area_q, stride_q[31:12]);
      spill_step_q <= mel_area_offset(spill_area_q, stride_q[31:12]);
      span_q       <= mel_area_offset(count_q - 1'b1, stride_q[31:12]);
    end
  end

  // E4M3 tensors take the strides of the extension slot, chosen in the cycle after the pick
  logic               in_fp8;
  logic               out_fp8;
  logic [OffsetW-1:0] in_offset_q;
  logic [OffsetW-1:0] out_offset_q;
  logic [       31:0] in_stride_q;
  logic [       31:0] out_stride_q;
  logic [   LowW-1:0] scale_offset;

  // the scalar gate offset is (h-h0)*T*2 bytes whatever the gating, so twice it is the
  // offset of the head's first scale word
  assign in_fp8       = prof_params[op_buf_q].fp8_in;
  assign out_fp8      = prof_params[op_buf_q].fp8_out;
  assign scale_offset = {op_gate_q[LowW-2:0], 1'b0};

  always_ff @(posedge clk) begin
    if (picked_q) begin
      in_offset_q  <= in_fp8 ? op_fp8_offset_q : op_offset_q;
      out_offset_q <= out_fp8 ? op_fp8_offset_q : op_offset_q;
      in_stride_q  <= in_fp8 ? op_ext_q.fp8_token_stride : op_desc_q.token_stride;
      out_stride_q <= out_fp8 ? op_ext_q.fp8_token_stride : op_desc_q.token_stride;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q       <= 1'b0;
      out_valid_q  <= 1'b0;
      out_job_q    <= '0;
      picked_q     <= 1'b0;
      stepped_q    <= 1'b0;
      picked_idx_q <= '0;
      pick_ptr_q   <= '0;
      stop_q       <= '0;
      for (int j = 0; j < NumJobs; j++) begin
        sent_q[j]        <= '0;
        head_offset_q[j] <= '0;
        fp8_offset_q[j]  <= '0;
        gate_offset_q[j] <= '0;
      end
    end else begin
      stop_q <= job_stop;
      picked_q <= pick;
      stepped_q <= picked_q;
      if (pick) begin
        picked_idx_q <= pick_idx;
        pick_ptr_q   <= pick_idx + 1'b1;
      end
      high_q <= load;
      if (load) begin
        out_job_q <= picked_idx_q;
      end
      if (high_q) begin
        out_valid_q <= 1'b1;
      end else if ((disp_valid && disp_ready) || out_drop) begin
        out_valid_q <= 1'b0;
      end
      for (int j = 0; j < NumJobs; j++) begin
        if (run_begin[j]) begin
          sent_q[j]        <= '0;
          head_offset_q[j] <= '0;
          fp8_offset_q[j]  <= '0;
          gate_offset_q[j] <= '0;
        end else if (load && picked_idx_q == job_idx_t'(j)) begin
          sent_q[j]        <= op_sent_q + 1'b1;
          head_offset_q[j] <= op_offset_q + OffsetW'(op_desc_q.head_stride);
          fp8_offset_q[j]  <= op_fp8_offset_q + OffsetW'(op_ext_q.fp8_head_stride);
          gate_offset_q[j] <= op_gate_q + {18'd0, op_desc_q.tokens, 1'b0};
        end
      end
    end
  end

  // head task and its fill and spill records, added up from registered operands: lower halves on
  // load, upper halves in the next cycle. The operands stay put until the task leaves, because no
  // pick is made meanwhile.
  addr_low_t       q_low;
  addr_low_t       k_low;
  addr_low_t       v_low;
  addr_low_t       g_low;
  addr_low_t       out_low;
  addr_low_t       q_scale_low;
  addr_low_t       k_scale_low;
  addr_low_t       v_scale_low;
  addr_low_t       out_scale_low;
  area_low_t       fill_state_low;
  area_low_t       fill_z_low;
  area_low_t       spill_state_low;
  area_low_t       spill_z_low;
  logic            q_carry_q;
  logic            k_carry_q;
  logic            v_carry_q;
  logic            g_carry_q;
  logic            out_carry_q;
  logic            q_scale_carry_q;
  logic            k_scale_carry_q;
  logic            v_scale_carry_q;
  logic            out_scale_carry_q;
  logic      [1:0] fill_state_carry_q;
  logic      [1:0] fill_z_carry_q;
  logic      [1:0] spill_state_carry_q;
  logic      [1:0] spill_z_carry_q;

  assign q_low = add_low(op_desc_q.q_addr[LowW-1:0], in_offset_q[LowW-1:0]);
  assign k_low = add_low(op_desc_q.k_addr[LowW-1:0], in_offset_q[LowW-1:0]);
  assign v_low = add_low(op_desc_q.v_addr[LowW-1:0], in_offset_q[LowW-1:0]);
  assign g_low = add_low(op_desc_q.g_addr[LowW-1:0], op_gate_step_q[LowW-1:0]);
  assign out_low = add_low(op_desc_q.o_addr[LowW-1:0], out_offset_q[LowW-1:0]);

  // row scales
  assign q_scale_low = add_low(op_ext_q.q_scale[LowW-1:0], scale_offset);
  assign k_scale_low = add_low(op_ext_q.k_scale[LowW-1:0], scale_offset);
  assign v_scale_low = add_low(op_ext_q.v_scale[LowW-1:0], scale_offset);
  assign out_scale_low = add_low(op_ext_q.o_scale[LowW-1:0], scale_offset);

  // fill and spill records, the area base plus the area step and the head offset
  assign fill_state_low = add_area_low(
      fill_base_q[LowW-1:0], fill_step_q[LowW-1:0], LowW'(mel_head_state_offset(op_head_q))
  );
  assign fill_z_low = add_area_low(
      fill_base_q[LowW-1:0], fill_step_q[LowW-1:0], LowW'(mel_head_z_offset(op_head_q))
  );
  assign spill_state_low = add_area_low(
      spill_base_q[LowW-1:0], spill_step_q[LowW-1:0], LowW'(mel_head_state_offset(op_head_q))
  );
  assign spill_z_low = add_area_low(
      spill_base_q[LowW-1:0], spill_step_q[LowW-1:0], LowW'(mel_head_z_offset(op_head_q))
  );

  always_ff @(posedge clk) begin
    if (load) begin
      disp_task <= '0;
      disp_task.job <= MEL_JOB_W'(picked_idx_q);
      disp_task.buf_idx <= op_buf_q;
      disp_task.head <= op_head_q;
      disp_task.tokens <= op_desc_q.tokens;
      disp_task.q_addr[LowW-1:0] <= q_low[LowW-1:0];
      disp_task.k_addr[LowW-1:0] <= k_low[LowW-1:0];
      disp_task.v_addr[LowW-1:0] <= v_low[LowW-1:0];
      disp_task.g_addr[LowW-1:0] <= g_low[LowW-1:0];
      disp_task.token_stride <= in_stride_q;
      disp_task.g_token_stride <= op_desc_q.token_stride;
      disp_task.q_scale[LowW-1:0] <= q_scale_low[LowW-1:0];
      disp_task.k_scale[LowW-1:0] <= k_scale_low[LowW-1:0];
      disp_task.v_scale[LowW-1:0] <= v_scale_low[LowW-1:0];
      disp_dim128 <= op_dim128_q;
      disp_clear <= op_clear_q;
      disp_fill_state_addr[LowW-1:0] <= fill_state_low[LowW-1:0];
      disp_fill_z_addr[LowW-1:0] <= fill_z_low[LowW-1:0];
      disp_spill_state_addr[LowW-1:0] <= spill_state_low[LowW-1:0];
      disp_spill_z_addr[LowW-1:0] <= spill_z_low[LowW-1:0];
      disp_out_addr[LowW-1:0] <= out_low[LowW-1:0];
      disp_out_stride <= out_stride_q;
      disp_scale_addr[LowW-1:0] <= out_scale_low[LowW-1:0];
      q_carry_q <= q_low[LowW];
      k_carry_q <= k_low[LowW];
      v_carry_q <= v_low[LowW];
      g_carry_q <= g_low[LowW];
      out_carry_q <= out_low[LowW];
      q_scale_carry_q <= q_scale_low[LowW];
      k_scale_carry_q <= k_scale_low[LowW];
      v_scale_carry_q <= v_scale_low[LowW];
      out_scale_carry_q <= out_scale_low[LowW];
      fill_state_carry_q <= fill_state_low[LowW+1:LowW];
      fill_z_carry_q <= fill_z_low[LowW+1:LowW];
      spill_state_carry_q <= spill_state_low[LowW+1:LowW];
      spill_z_carry_q <= spill_z_low[LowW+1:LowW];
      disp_area <= spill_area_q;
      disp_areas <= count_q;
      disp_writes <= writes_q;
      disp_stride <= stride_q;
      disp_span <= span_q;
    end

    if (high_q) begin
      disp_task.q_addr[MEL_ADDR_W-1:LowW] <= add_high(
          op_desc_q.q_addr[MEL_ADDR_W-1:LowW], in_offset_q[OffsetW-1:LowW], q_carry_q
      );
      disp_task.k_addr[MEL_ADDR_W-1:LowW] <= add_high(
          op_desc_q.k_addr[MEL_ADDR_W-1:LowW], in_offset_q[OffsetW-1:LowW], k_carry_q
      );
      disp_task.v_addr[MEL_ADDR_W-1:LowW] <= add_high(
          op_desc_q.v_addr[MEL_ADDR_W-1:LowW], in_offset_q[OffsetW-1:LowW], v_carry_q
      );
      disp_task.g_addr[MEL_ADDR_W-1:LowW] <= add_high(
          op_desc_q.g_addr[MEL_ADDR_W-1:LowW], op_gate_step_q[OffsetW-1:LowW], g_carry_q
      );
      disp_out_addr[MEL_ADDR_W-1:LowW] <= add_high(
          op_desc_q.o_addr[MEL_ADDR_W-1:LowW], out_offset_q[OffsetW-1:LowW], out_carry_q
      );
      disp_task.q_scale[MEL_ADDR_W-1:LowW] <= add_high(
          op_ext_q.q_scale[MEL_ADDR_W-1:LowW], '0, q_scale_carry_q
      );
      disp_task.k_scale[MEL_ADDR_W-1:LowW] <= add_high(
          op_ext_q.k_scale[MEL_ADDR_W-1:LowW], '0, k_scale_carry_q
      );
      disp_task.v_scale[MEL_ADDR_W-1:LowW] <= add_high(
          op_ext_q.v_scale[MEL_ADDR_W-1:LowW], '0, v_scale_carry_q
      );
      disp_scale_addr[MEL_ADDR_W-1:LowW] <= add_high(
          op_ext_q.o_scale[MEL_ADDR_W-1:LowW], '0, out_scale_carry_q
      );
      disp_fill_state_addr[MEL_ADDR_W-1:LowW] <= add_area_high(
          fill_base_q[MEL_ADDR_W-1:LowW], fill_step_q[SpanW-1:LowW], fill_state_carry_q
      );
      disp_fill_z_addr[MEL_ADDR_W-1:LowW] <= add_area_high(
          fill_base_q[MEL_ADDR_W-1:LowW], fill_step_q[SpanW-1:LowW], fill_z_carry_q
      );
      disp_spill_state_addr[MEL_ADDR_W-1:LowW] <= add_area_high(
          spill_base_q[MEL_ADDR_W-1:LowW], spill_step_q[SpanW-1:LowW], spill_state_carry_q
      );
      disp_spill_z_addr[MEL_ADDR_W-1:LowW] <= add_area_high(
          spill_base_q[MEL_ADDR_W-1:LowW], spill_step_q[SpanW-1:LowW], spill_z_carry_q
      );
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  a_disp_held :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid && !disp_ready |=>
                   out_valid_q && $stable(
      disp_task
  ))
  else $error("mel_sched: head task changed while stalled");

  a_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {picked_q, stepped_q, high_q, out_valid_q}
  ))
  else $error("mel_sched: more than one head between pick and dispatch");

  a_gate_sum :
  assert property (@(posedge clk) disable iff (!rst_n) high_q |=> disp_task.g_addr == $past(
      op_desc_q.g_addr + MEL_ADDR_W'(op_gate_step_q)
  ))
  else $error("mel_sched: gate address is not the descriptor address plus the step");

  a_out_sum :
  assert property (@(posedge clk) disable iff (!rst_n) high_q |=> disp_out_addr == $past(
      op_desc_q.o_addr + MEL_ADDR_W'(out_offset_q)
  ))
  else $error("mel_sched: output address is not the descriptor address plus the offset");

  a_input_sum :
  assert property (@(posedge clk) disable iff (!rst_n) high_q |=> disp_task.q_addr == $past(
      op_desc_q.q_addr + MEL_ADDR_W'(in_offset_q)
  ) && disp_task.k_addr == $past(
      op_desc_q.k_addr + MEL_ADDR_W'(in_offset_q)
  ) && disp_task.v_addr == $past(
      op_desc_q.v_addr + MEL_ADDR_W'(in_offset_q)
  ))
  else $error("mel_sched: input address is not the descriptor address plus the offset");

  a_scale_sum :
  assert property (@(posedge clk) disable iff (!rst_n) high_q |=> disp_task.q_scale == $past(
      op_ext_q.q_scale + MEL_ADDR_W'(scale_offset)
  ) && disp_task.k_scale == $past(
      op_ext_q.k_scale + MEL_ADDR_W'(scale_offset)
  ) && disp_task.v_scale == $past(
      op_ext_q.v_scale + MEL_ADDR_W'(scale_offset)
  ) && disp_scale_addr == $past(
      op_ext_q.o_scale + MEL_ADDR_W'(scale_offset)
  ))
  else $error("mel_sched: scale address is not the scale base plus the offset");

  logic [MEL_ADDR_W-1:0] fill_state_sum;
  logic [MEL_ADDR_W-1:0] fill_z_sum;
  logic [MEL_ADDR_W-1:0] spill_state_sum;
  logic [MEL_ADDR_W-1:0] spill_z_sum;

  assign fill_state_sum = fill_base_q + MEL_ADDR_W'(fill_step_q) +
      MEL_ADDR_W'(mel_head_state_offset(
      op_head_q
  ));
  assign fill_z_sum = fill_base_q + MEL_ADDR_W'(fill_step_q) + MEL_ADDR_W'(mel_head_z_offset(
      op_head_q
  ));
  assign spill_state_sum = spill_base_q + MEL_ADDR_W'(spill_step_q) +
      MEL_ADDR_W'(mel_head_state_offset(
      op_head_q
  ));
  assign spill_z_sum = spill_base_q + MEL_ADDR_W'(spill_step_q) + MEL_ADDR_W'(mel_head_z_offset(
      op_head_q
  ));

  a_fill_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      high_q |=> {disp_fill_state_addr, disp_fill_z_addr} == $past(
      {fill_state_sum, fill_z_sum}
  ))
  else $error("mel_sched: fill address is not the area base plus the head offset");

  a_spill_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      high_q |=> {disp_spill_state_addr, disp_spill_z_addr} == $past(
      {spill_state_sum, spill_z_sum}
  ))
  else $error("mel_sched: spill address is not the area base plus the head offset");

  a_area_product :
  assert property (@(posedge clk) disable iff (!rst_n) stepped_q |->
                   fill_step_q == SpanW'(fill_area_q) * SpanW'(stride_q) &&
                   spill_step_q == SpanW'(spill_area_q) * SpanW'(stride_q) &&
                   span_q == SpanW'(count_q - 1'b1) * SpanW'(stride_q))
  else $error("mel_sched: area step is not the area number times the stride");

  a_areas_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) picked_q |->
                   fill_area_q < count_q && spill_area_q < count_q &&
                   writes_q != '0 && writes_q < count_q)
  else
    $error("mel_sched: area %0d or %0d outside a ring of %0d", fill_area_q, spill_area_q, count_q);

  a_records_held :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid && !disp_ready |=> $stable(
      {disp_fill_state_addr, disp_fill_z_addr, disp_spill_state_addr, disp_spill_z_addr}
  ))
  else $error("mel_sched: fill or spill address changed while stalled");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
