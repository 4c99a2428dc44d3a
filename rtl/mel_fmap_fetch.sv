module mel_fmap_fetch
  import mel_pkg::*;
#(
    parameter int unsigned NumPages = 8,
    parameter type task_t = mel_task_t,
    parameter type rd_req_t = mel_rd_req_t,
    parameter type rd_done_t = mel_rd_done_t,
    localparam int unsigned PageW = $clog2(NumPages),
    localparam int unsigned CountW = MEL_TOK_W + 1,
    localparam int unsigned OffsetW = MEL_TOK_W + 32,
    localparam int unsigned LowW = 32,
    localparam int unsigned ScaleBeatW = 9
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // page state owned by mel_fmap
    input  logic                       task_fire,
    input  logic      [     PageW-1:0] task_page,
    input  logic      [  NumPages-1:0] active,
    input  logic      [  NumPages-1:0] abort,
    input  task_t                      task_info         [NumPages],
    input  logic      [  NumPages-1:0] page_dim128,
    input  logic      [  NumPages-1:0] page_fp8,
    input  mel_gate_e                  page_gating       [NumPages],
    input  logic      [    CountW-1:0] tok_done          [NumPages],
    // token-input reads
    output logic                       rd_req_valid,
    input  logic                       rd_req_ready,
    output rd_req_t                    rd_req,
    input  logic                       rd_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // done fields other than the destination belong to mel_err
    input  rd_done_t                   rd_done,
    /* verilator lint_on UNUSEDSIGNAL */
    // issue progress
    output logic      [    CountW-1:0] tok_issue         [NumPages],
    output logic      [           7:0] g_issue           [NumPages],
    output logic      [ScaleBeatW-1:0] scale_issue       [NumPages][3],
    output logic                       g_claim_valid,
    output logic      [     PageW-1:0] g_claim_page,
    output logic      [           1:0] g_claim_entry,
    output logic                       scale_claim_valid,
    output logic      [     PageW-1:0] scale_claim_page,
    output logic      [           1:0] scale_claim_tensor,
    output logic                       scale_claim_entry,
    output logic      [  NumPages-1:0] busy
);

  localparam int unsigned GRing = 4;
  localparam int unsigned ScaleRing = 2;
  // 16 strided tokens at d = 64 with vector gates are 64 reads of one page, besides gate and
  // scale beats
  localparam int unsigned OutstandingW = 7;

  typedef logic [PageW-1:0] page_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [MEL_ADDR_W-1:LowW] addr_high_t;

  typedef enum logic [1:0] {
    REGION_Q = 2'd0,
    REGION_K = 2'd1,
    REGION_V = 2'd2,
    REGION_G = 2'd3
  } region_e;

  function automatic logic [7:0] g_beat_of(input logic [4:0] g_half_offset, input count_t token);
    return 8'((count_t'(g_half_offset) + token) >> 5);
  endfunction

  function automatic logic [ScaleBeatW-1:0] scale_beat_of(input logic [3:0] word_offset,
                                                          input count_t token);
    return ScaleBeatW'((count_t'(word_offset) + token) >> 4);
  endfunction

  // beats of a row slot, as a shift of the token count
  function automatic logic [1:0] row_shift(input logic fp8, input logic dim128,
                                           input logic [1:0] region);
    if (fp8 && region != REGION_G) return dim128 ? 2'd1 : 2'd0;
    return dim128 ? 2'd2 : 2'd1;
  endfunction

  // per-page fetch geometry
  logic [NumPages-1:0] contiguous;
  logic [NumPages-1:0] rows_contiguous;
  logic [NumPages-1:0] g_contiguous;
  logic [4:0] slot_count[NumPages];
  count_t slot_mask[NumPages];
  logic [OffsetW-1:0] token_offset[NumPages];
  logic [OffsetW-1:0] gate_offset[NumPages];
  logic [OutstandingW-1:0] outstanding[NumPages];
  logic [MEL_ADDR_W-1:0] scale_base[NumPages][3];

  for (genvar p = 0; p < NumPages; p++) begin : g_geometry
    assign slot_count[p] = page_dim128[p] ? 5'd8 : 5'd16;
    assign slot_mask[p] = page_dim128[p] ? count_t'(7) : count_t'(15);
    assign rows_contiguous[p] = (task_info[p].token_stride == (32'd64 << row_shift(
        page_fp8[p], page_dim128[p], REGION_Q
    )));
    assign g_contiguous[p] = (task_info[p].g_token_stride == (page_dim128[p] ? 32'd256 : 32'd128));
    assign contiguous[p] = rows_contiguous[p] &&
        (page_gating[p] != MEL_GATE_VECTOR || g_contiguous[p]);
    assign scale_base[p][0] = task_info[p].q_scale;
    assign scale_base[p][1] = task_info[p].k_scale;
    assign scale_base[p][2] = task_info[p].v_scale;
  end

  // request choice
  logic group_valid;
  page_t group_page;
  logic [1:0] group_region;
  logic group_vector_g;
  logic [4:0] group_tokens;
  logic [4:0] group_slot;
  logic [OffsetW-1:0] group_offset;
  logic [NumPages-1:0] want_tokens_next;
  logic [NumPages-1:0] want_beat_next;
  logic [1:0] beat_kind_next[NumPages];
  logic [4:0] take_next[NumPages];
  logic [4:0] need_next[NumPages];
  logic [NumPages-1:0] want_tokens;
  logic [NumPages-1:0] want_beat;
  logic [1:0] beat_kind[NumPages];
  logic [4:0] take_tokens[NumPages];
  logic [NumPages-1:0] stale_pages;
  logic [NumPages-1:0] pick_mask;
  logic [NumPages-1:0] pick_onehot;
  logic [NumPages-1:0] page_fire;
  logic [PageW-1:0] issue_rr;
  page_t pick_page;
  logic pick_beat;
  logic [1:0] pick_kind;
  logic pick_scale_entry;
  logic req_load;
  logic req_fire;
  logic pick_fire;

  for (genvar p = 0; p < NumPages; p++) begin : g_want
    count_t in_buffer;
    count_t remaining;
    count_t free_slots;
    count_t to_wrap;
    count_t group_max;
    count_t take;
    count_t need;
    logic want_g_next;
    logic [2:0] want_scale_next;

    assign in_buffer = tok_issue[p] - tok_done[p];
    assign remaining = count_t'(task_info[p].tokens) - tok_issue[p];
    assign free_slots = count_t'(slot_count[p]) - in_buffer;
    assign to_wrap = count_t'(slot_count[p]) - (tok_issue[p] & slot_mask[p]);
    assign group_max = contiguous[p] ? count_t'(slot_count[p][4:1]) : count_t'(1);

    always_comb begin
      need = group_max;
      if (to_wrap < need) need = to_wrap;
      if (remaining < need) need = remaining;
      take = need;
      if (free_slots < take) take = free_slots;
    end

    assign take_next[p] = 5'(take);
    assign need_next[p] = 5'(need);
    assign want_tokens_next[p] = active[p] && (remaining != '0) && (take == need) && !abort[p];
    assign want_g_next = active[p] && (page_gating[p] == MEL_GATE_SCALAR) && !abort[p] &&
        (g_issue[p] <= g_beat_of(
        task_info[p].g_addr[5:1], count_t'(task_info[p].tokens) - 1'b1
    )) && (g_issue[p] < g_beat_of(
        task_info[p].g_addr[5:1], tok_done[p]
    ) + 8'(GRing));

    for (genvar tensor = 0; tensor < 3; tensor++) begin : g_scale
      assign want_scale_next[tensor] = active[p] && page_fp8[p] && !abort[p] &&
          (scale_issue[p][tensor] <= scale_beat_of(
          scale_base[p][tensor][5:2], count_t'(task_info[p].tokens) - 1'b1
      )) && (scale_issue[p][tensor] < scale_beat_of(
          scale_base[p][tensor][5:2], tok_done[p]
      ) + ScaleBeatW'(ScaleRing));
    end

    // gate beats first, then the scales of q, k and v
    assign want_beat_next[p] = want_g_next || (want_scale_next != '0);
    assign beat_kind_next[p] = want_g_next ? REGION_G : want_scale_next[0] ? REGION_Q :
        want_scale_next[1] ? REGION_K : REGION_V;
  end

  // gate and scale beat addresses, registered beside the wants
  logic [MEL_ADDR_W-1:0] beat_addr[NumPages];
  logic [MEL_ADDR_W-1:0] beat_next_addr[NumPages];

  // Each kind has its own sum, so that the choice of kind is a select after the adders.
  for (genvar p = 0; p < NumPages; p++) begin : g_beat_addr
    logic [MEL_ADDR_W-1:0] kind_addr[4];

    assign kind_addr[REGION_G] = {task_info[p].g_addr[MEL_ADDR_W-1:6], 6'd0} +
        MEL_ADDR_W'({g_issue[p], 6'd0});

    for (genvar tensor = 0; tensor < 3; tensor++) begin : g_scale
      assign kind_addr[tensor] = {scale_base[p][tensor][MEL_ADDR_W-1:6], 6'd0} +
          MEL_ADDR_W'({scale_issue[p][tensor], 6'd0});
    end

    assign beat_next_addr[p] = kind_addr[beat_kind_next[p]];
  end

  // The wants are registered to keep the counter compares out of the pick. A page picked or
  // started in the last cycle is masked for one cycle, because its registered want predates the
  // counter update. Only back-to-back gate beats of one page wait for it, because a token group
  // already holds the pick for five cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_tokens <= '0;
      want_beat   <= '0;
      stale_pages <= '0;
      for (int p = 0; p < NumPages; p++) begin
        take_tokens[p] <= '0;
        beat_kind[p]   <= '0;
        beat_addr[p]   <= '0;
      end
    end else begin
      want_tokens <= want_tokens_next;
      want_beat   <= want_beat_next;
      beat_kind   <= beat_kind_next;
      take_tokens <= take_next;
      beat_addr   <= beat_next_addr;
      stale_pages <= page_fire;
      if (task_fire) stale_pages[task_page] <= 1'b1;
    end
  end

  assign pick_mask = active & ~stale_pages;

  always_comb begin
    pick_page   = '0;
    pick_beat   = 1'b0;
    pick_onehot = '0;
    for (int step = NumPages; step >= 1; step--) begin
      page_t candidate;
      int    position;
      position  = int'(issue_rr) + step;
      candidate = page_t'(position >= NumPages ? position - NumPages : position);
      if (pick_mask[candidate] && (want_beat[candidate] || want_tokens[candidate])) begin
        pick_page = candidate;
        pick_beat = want_beat[candidate];
        pick_onehot = '0;
        pick_onehot[candidate] = 1'b1;
      end
    end
  end

  assign pick_kind = beat_kind[pick_page];

  always_comb begin
    case (pick_kind)
      REGION_K: pick_scale_entry = scale_issue[pick_page][1][0];
      REGION_V: pick_scale_entry = scale_issue[pick_page][2][0];
      default:  pick_scale_entry = scale_issue[pick_page][0][0];
    endcase
  end
  assign req_load  = !rd_req_valid || rd_req_ready;
  assign req_fire  = rd_req_valid && rd_req_ready;

  // The abort input arrives late, so it only gates the fire of its own page. An abort of the
  // picked page costs that cycle's pick.
  assign page_fire = pick_onehot & ~abort & {NumPages{req_load && !group_valid}};
  assign pick_fire = |page_fire;

  // A packed page needs no offset adder, because its offset is the issue count times the token
  // size. The next strided offset is registered, because synthesis otherwise folds the update
  // enable into the adder input and puts the pick ahead of the carry chain. It is as fresh as
  // the wants, behind the same mask.
  logic [OffsetW-1:0] offset_packed[NumPages];
  logic [OffsetW-1:0] offset_strided[NumPages];
  logic [OffsetW-1:0] offset_strided_q[NumPages];
  logic [OffsetW-1:0] gate_offset_packed[NumPages];
  logic [OffsetW-1:0] gate_offset_strided[NumPages];
  logic [OffsetW-1:0] gate_offset_strided_q[NumPages];

  for (genvar p = 0; p < NumPages; p++) begin : g_offset
    assign offset_packed[p] = OffsetW'(tok_issue[p]) << (4'd6 + 4'(row_shift(
        page_fp8[p], page_dim128[p], REGION_Q
    )));
    assign offset_strided[p] = token_offset[p] + OffsetW'(task_info[p].token_stride);
    assign gate_offset_packed[p] = OffsetW'(tok_issue[p]) << (page_dim128[p] ? 8 : 7);
    assign gate_offset_strided[p] = gate_offset[p] + OffsetW'(task_info[p].g_token_stride);
  end

  // Region addresses run two steps ahead of the requests, the base select in one cycle and the
  // lower half of the offset sum in the next, with its carry registered. The upper half is added
  // as the request is loaded. A group spends two cycles filling this pipe before its q request,
  // which the read latency hides. g rows take an offset of their own, which travels with the
  // base.
  logic [1:0] group_fill;
  logic group_ready;
  logic group_advance;
  logic [1:0] base_region;
  logic [MEL_ADDR_W-1:0] group_base;
  logic [MEL_ADDR_W-1:0] group_base_q;
  logic [OffsetW-1:0] group_gate_offset;
  logic [OffsetW-1:0] group_offset_q;
  logic [OffsetW-1:LowW] group_offset_qq;
  logic [LowW:0] group_low;
  logic [LowW:0] group_low_q;
  addr_high_t group_high_q;
  addr_high_t group_high;

  assign group_ready   = group_fill == 2'd2;
  assign group_advance = group_valid && (!group_ready || req_load);
  assign base_region   = group_region + group_fill;

  always_comb begin
    case (base_region)
      REGION_Q: group_base = task_info[group_page].q_addr;
      REGION_K: group_base = task_info[group_page].k_addr;
      REGION_V: group_base = task_info[group_page].v_addr;
      default:  group_base = task_info[group_page].g_addr;
    endcase
  end

  assign group_low = {1'b0, group_base_q[LowW-1:0]} + {1'b0, group_offset_q[LowW-1:0]};
  assign group_high = group_high_q + addr_high_t'(group_offset_qq) +
      addr_high_t'(group_low_q[LowW]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid <= 1'b0;
      rd_req <= '0;
      group_valid <= 1'b0;
      group_page <= '0;
      group_region <= '0;
      group_vector_g <= 1'b0;
      group_tokens <= '0;
      group_slot <= '0;
      group_offset <= '0;
      group_gate_offset <= '0;
      group_offset_q <= '0;
      group_offset_qq <= '0;
      group_fill <= '0;
      group_base_q <= '0;
      group_low_q <= '0;
      group_high_q <= '0;
      issue_rr <= '0;
    end else begin
      if (req_fire) rd_req_valid <= 1'b0;
      if (group_advance) begin
        group_base_q <= group_base;
        group_offset_q <= (base_region == REGION_G) ? group_gate_offset : group_offset;
        group_low_q <= group_low;
        group_high_q <= group_base_q[MEL_ADDR_W-1:LowW];
        group_offset_qq <= group_offset_q[OffsetW-1:LowW];
        if (!group_ready) group_fill <= group_fill + 2'd1;
      end
      if (group_valid && abort[group_page]) begin
        group_valid <= 1'b0;
      end else if (req_load && group_valid && group_ready) begin
        rd_req_valid <= 1'b1;
        rd_req.dst <= MEL_RD_TOKEN;
        rd_req.dst_idx <= MEL_DSTIDX_W'(group_page);
        rd_req.job <= task_info[group_page].job;
        rd_req.beats <= MEL_BEATS_W'(group_tokens) << row_shift(
            page_fp8[group_page], page_dim128[group_page], group_region
        );
        rd_req.dst_off <= MEL_DSTOFF_W'({
          group_region,
          5'(group_slot << row_shift(page_fp8[group_page], page_dim128[group_page], group_region))
        });
        rd_req.addr <= {group_high, group_low_q[LowW-1:0]};
        if (group_region == REGION_V && !group_vector_g || group_region == REGION_G) begin
          group_valid <= 1'b0;
        end
        group_region <= group_region + 2'd1;
      end else if (pick_fire) begin
        issue_rr <= pick_page;
        if (pick_beat) begin
          rd_req_valid <= 1'b1;
          rd_req.dst <= MEL_RD_TOKEN;
          rd_req.dst_idx <= MEL_DSTIDX_W'(pick_page);
          rd_req.job <= task_info[pick_page].job;
          rd_req.beats <= MEL_BEATS_W'(1);
          // bit 7 of the offset sends a scale beat to the scale store of the tensor
          if (pick_kind == REGION_G) begin
            rd_req.dst_off <= MEL_DSTOFF_W'({REGION_G, 3'd0, g_issue[pick_page][1:0]});
          end else begin
            rd_req.dst_off <= MEL_DSTOFF_W'({1'b1, pick_kind, 4'd0, pick_scale_entry});
          end
          rd_req.addr <= beat_addr[pick_page];
        end else begin
          group_valid <= 1'b1;
          group_fill <= '0;
          group_page <= pick_page;
          group_region <= REGION_Q;
          group_vector_g <= (page_gating[pick_page] == MEL_GATE_VECTOR);
          group_tokens <= take_tokens[pick_page];
          group_slot <= 5'(tok_issue[pick_page] & slot_mask[pick_page]);
          group_offset <= contiguous[pick_page] ? offset_packed[pick_page] :
              token_offset[pick_page];
          group_gate_offset <= contiguous[pick_page] ? gate_offset_packed[pick_page] :
              gate_offset[pick_page];
        end
      end
    end
  end

  assign g_claim_valid = pick_fire && pick_beat && pick_kind == REGION_G;
  assign g_claim_page = pick_page;
  assign g_claim_entry = g_issue[pick_page][1:0];
  assign scale_claim_valid = pick_fire && pick_beat && pick_kind != REGION_G;
  assign scale_claim_page = pick_page;
  assign scale_claim_tensor = pick_kind;
  assign scale_claim_entry = pick_scale_entry;

  // issue counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPages; p++) begin
        tok_issue[p] <= '0;
        token_offset[p] <= '0;
        offset_strided_q[p] <= '0;
        gate_offset[p] <= '0;
        gate_offset_strided_q[p] <= '0;
        g_issue[p] <= '0;
        for (int tensor = 0; tensor < 3; tensor++) scale_issue[p][tensor] <= '0;
        outstanding[p] <= '0;
      end
    end else begin
      offset_strided_q <= offset_strided;
      gate_offset_strided_q <= gate_offset_strided;
      for (int p = 0; p < NumPages; p++) begin
        outstanding[p] <= outstanding[p] +
            OutstandingW'(req_fire && page_t'(rd_req.dst_idx) == page_t'(p)) -
            OutstandingW'(rd_done_valid && rd_done.dst == MEL_RD_TOKEN &&
                          page_t'(rd_done.dst_idx) == page_t'(p));
        if (page_fire[p]) begin
          if (pick_beat && pick_kind == REGION_G) begin
            g_issue[p] <= g_issue[p] + 8'd1;
          end else if (pick_beat) begin
            for (int tensor = 0; tensor < 3; tensor++) begin
              if (pick_kind == 2'(tensor)) scale_issue[p][tensor] <= scale_issue[p][tensor] + 1'b1;
            end
          end else begin
            tok_issue[p] <= tok_issue[p] + count_t'(take_tokens[p]);
            token_offset[p] <= offset_strided_q[p];
            gate_offset[p] <= gate_offset_strided_q[p];
          end
        end
        if (task_fire && task_page == page_t'(p)) begin
          tok_issue[p] <= '0;
          token_offset[p] <= '0;
          gate_offset[p] <= '0;
          g_issue[p] <= '0;
          for (int tensor = 0; tensor < 3; tensor++) scale_issue[p][tensor] <= '0;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPages; p++) begin : g_busy
    assign busy[p] = (outstanding[p] != '0) || (group_valid && group_page == page_t'(p)) ||
        (rd_req_valid && page_t'(rd_req.dst_idx) == page_t'(p));
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ))
  else $error("mel_fmap_fetch: token request dropped or changed before it was taken");

  a_req_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_req_valid |-> rd_req.beats != '0 && 32'(rd_req.dst_off[4:0]) +
                   32'(rd_req.beats) <= 32)
  else $error("mel_fmap_fetch: token request overruns its region");

  a_pick_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_fire && !pick_beat |-> take_tokens[pick_page] == need_next[pick_page])
  else $error("mel_fmap_fetch: token group on page %0d picked from a stale count", pick_page);

  a_offset_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_fire && !pick_beat |->
                   offset_strided_q[pick_page] == offset_strided[pick_page] &&
                   gate_offset_strided_q[pick_page] == gate_offset_strided[pick_page])
  else $error("mel_fmap_fetch: token group on page %0d picked with a stale offset", pick_page);

  logic [MEL_ADDR_W-1:0] issue_base;
  logic [MEL_ADDR_W-1:0] issue_sum;

  always_comb begin
    case (group_region)
      REGION_Q: issue_base = task_info[group_page].q_addr;
      REGION_K: issue_base = task_info[group_page].k_addr;
      REGION_V: issue_base = task_info[group_page].v_addr;
      default:  issue_base = task_info[group_page].g_addr;
    endcase
  end

  assign issue_sum = issue_base +
      MEL_ADDR_W'((group_region == REGION_G) ? group_gate_offset : group_offset);

  a_group_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_load && group_valid && group_ready && !abort[group_page] |=>
                   rd_req.addr == $past(
      issue_sum
  ))
  else $error("mel_fmap_fetch: token request address is not the region base plus the offset");

  logic [MEL_ADDR_W-1:6] pick_base;
  logic [ScaleBeatW-1:0] pick_index;

  always_comb begin
    if (pick_kind == REGION_G) begin
      pick_base  = task_info[pick_page].g_addr[MEL_ADDR_W-1:6];
      pick_index = ScaleBeatW'(g_issue[pick_page]);
    end else begin
      pick_base  = scale_base[pick_page][pick_kind][MEL_ADDR_W-1:6];
      pick_index = scale_issue[pick_page][pick_kind];
    end
  end

  a_beat_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_fire && pick_beat |->
                   beat_addr[pick_page] == {pick_base, 6'd0} + MEL_ADDR_W'({
      pick_index, 6'd0
  }))
  else
    $error("mel_fmap_fetch: gate or scale beat on page %0d picked from a stale address", pick_page);

  a_scale_beat_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_req_valid && rd_req.dst_off[7] |-> rd_req.beats == MEL_BEATS_W'(1))
  else $error("mel_fmap_fetch: scale request of more than one beat");

  a_task_idle :
  assert property (@(posedge clk) disable iff (!rst_n) task_fire |-> !busy[task_page])
  else $error("mel_fmap_fetch: task start on page %0d with reads in flight", task_page);

  for (genvar p = 0; p < NumPages; p++) begin : g_page_checks
    a_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rd_done_valid && rd_done.dst == MEL_RD_TOKEN &&
                     page_t'(rd_done.dst_idx) == page_t'(p) |-> outstanding[p] != '0)
    else $error("mel_fmap_fetch: token done on page %0d with nothing outstanding", p);

    a_outstanding_room :
    assert property (@(posedge clk) disable iff (!rst_n)
                     req_fire && page_t'(rd_req.dst_idx) == page_t'(p) |-> outstanding[p] != '1)
    else $error("mel_fmap_fetch: page %0d read count full", p);

    a_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
                     tok_done[p] <= tok_issue[p] &&
                     tok_issue[p] - tok_done[p] <= count_t'(slot_count[p]))
    else $error("mel_fmap_fetch: page %0d issue counter behind the buffer", p);
  end
`endif

endmodule
