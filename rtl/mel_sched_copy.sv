module mel_sched_copy
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type rd_req_t = mel_rd_req_t,
    parameter type rd_beat_t = mel_rd_beat_t,
    parameter type rd_done_t = mel_rd_done_t,
    parameter type wr_req_t = mel_wr_req_t,
    parameter type wr_data_t = mel_wr_data_t
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    output logic                                                              idle,
    // migrations waiting for the copy engine
    input  logic            [                               CFG.num_jobs-1:0] waiting,
    input  logic            [                               CFG.num_jobs-1:0] job_stop,
    output logic            [$clog2(CFG.num_jobs > 1 ? CFG.num_jobs : 2)-1:0] claim_job,
    /* verilator lint_off UNUSEDSIGNAL */  // host tag, state and counts are not copied
    input  mel_ctx_fields_t                                                   claim_fields,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [                                 MEL_ADDR_W-1:0] claim_dest,
    input  logic            [                                 MEL_AREA_W-1:0] claim_ring,
    input  logic            [                                           31:0] claim_stride,
    output logic                                                              release_valid,
    output logic            [                                  MEL_JOB_W-1:0] release_job,
    // copy reads
    output logic                                                              copy_rd_req_valid,
    input  logic                                                              copy_rd_req_ready,
    output rd_req_t                                                           copy_rd_req,
    input  logic                                                              rd_beat_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // shared buses, only copy beats and completions are taken
    input  rd_beat_t                                                          rd_beat,
    input  logic                                                              rd_done_valid,
    input  rd_done_t                                                          rd_done,
    /* verilator lint_on UNUSEDSIGNAL */
    // copy writes
    output logic                                                              copy_wr_req_valid,
    input  logic                                                              copy_wr_req_ready,
    output wr_req_t                                                           copy_wr_req,
    output logic                                                              copy_wr_data_valid,
    input  logic                                                              copy_wr_data_ready,
    output wr_data_t                                                          copy_wr_data
);

  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned EntryW = NumJobs > 1 ? $clog2(NumJobs) : 1;
  localparam int unsigned NumHeads = MEL_MAX_HEADS;
  localparam int unsigned HalfBeats = MEL_MAX_BURST;
  localparam int unsigned BeatW = $clog2(HalfBeats);
  localparam int unsigned SegW = 5;
  localparam int unsigned LowW = 32;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned SpanW = MEL_AREA_W + 32;

  typedef logic [EntryW-1:0] job_idx_t;
  typedef logic [BeatW-1:0] beat_idx_t;
  typedef logic [BeatW:0] beat_count_t;
  typedef logic [LowW:0] addr_low_t;
  typedef logic [MEL_ADDR_W-1:LowW] addr_high_t;
  typedef logic [MEL_AREA_W-1:0] area_t;
  typedef logic [SpanW-1:0] span_t;

  typedef enum logic [2:0] {
    C_IDLE,
    C_AREA,
    C_PRODUCT,
    C_LOW,
    C_HIGH,
    C_COPY
  } cursor_state_e;

  typedef enum logic [2:0] {
    H_FREE,
    H_READ,
    H_FULL,
    H_WRITE,
    H_FAILED
  } half_state_e;

  typedef struct packed {
    wr_data_t beat;
    logic     half;
    logic     last;
  } out_entry_t;

  // owner and its heads
  logic                      owner_valid_q;
  job_idx_t                  owner_q;
  logic     [  NumHeads-1:0] todo_q;
  logic                      dim128_q;
  logic     [MEL_ADDR_W-1:0] area_a_q;
  logic     [MEL_ADDR_W-1:0] area_b_q;
  area_t                     ring_q;
  logic     [MEL_ADDR_W-1:0] dest_base_q;
  area_t                     dest_ring_q;
  /* verilator lint_off UNUSEDSIGNAL */  // bits [11:0] of a stride are zero
  logic     [          31:0] dest_stride_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [MEL_ADDR_W-1:0] dest_q;
  job_idx_t                  claim_ptr_q;
  logic                      claim_any;
  job_idx_t                  claim_idx;
  logic                      owner_stop;

  assign owner_stop = owner_valid_q && job_stop[owner_q];

  mel_sched_rr #(
      .N(NumJobs),
      .W(EntryW)
  ) u_claim_rr (
      .request(waiting),
      .pointer(claim_ptr_q),
      .any    (claim_any),
      .grant  (claim_idx)
  );

  logic                claim_valid;
  logic [NumHeads-1:0] claim_todo;

  // the owner keeps the claim, so its fields can be read head by head
  assign claim_valid = !owner_valid_q && claim_any;
  assign claim_job   = owner_valid_q ? owner_q : claim_idx;
  assign claim_todo  = NumHeads'((33'd1 << claim_fields.head_count) - 33'd1) & ~claim_fields.fresh;

  // burst cursor within the current area of the current head
  cursor_state_e                  cursor_q;
  logic                           head_valid_q;
  logic          [MEL_HEAD_W-1:0] head_q;
  logic          [      SegW-1:0] seg_q;
  logic          [MEL_ADDR_W-1:0] source_q;
  logic          [MEL_HEAD_W-1:0] next_head;

  assign head_valid_q = cursor_q == C_COPY;

  always_comb begin
    next_head = '0;
    for (int h = NumHeads - 1; h >= 0; h--) begin
      if (todo_q[h]) begin
        next_head = MEL_HEAD_W'(h);
      end
    end
  end

  logic                                seg_is_z;
  logic        [MEL_HEAD_OFFSET_W-1:0] seg_state_offset;
  logic        [MEL_HEAD_OFFSET_W-1:0] seg_offset;
  beat_count_t                         seg_beats;

  // state in 4 KiB bursts, then the z block of the normalizer area
  assign seg_is_z = seg_q == (dim128_q ? SegW'(16) : SegW'(4));
  assign seg_state_offset = mel_head_state_offset(head_q) + MEL_HEAD_OFFSET_W'({seg_q[3:0], 12'd0});
  assign seg_offset = seg_is_z ? mel_head_z_offset(head_q) : seg_state_offset;
  assign seg_beats = seg_is_z ? (dim128_q ? beat_count_t'(8) : beat_count_t'(4)) :
      beat_count_t'(HalfBeats);

  // The lower halves of the read and write addresses are summed with their carries in the cycle
  // before the read, and the upper halves take the carry as the read is issued. A read therefore
  // waits one cycle after each step of the cursor, which matters only while both halves are free.
  logic      cursor_ready_q;
  addr_low_t source_low_q;
  addr_low_t dest_low_q;

  always_ff @(posedge clk) begin
    source_low_q <= {1'b0, source_q[LowW-1:0]} + addr_low_t'(seg_offset);
    dest_low_q   <= {1'b0, dest_q[LowW-1:0]} + addr_low_t'(seg_offset);
  end

  // Area i of a head is copied from area cur-i of the old ring to area -i of the new one, for
  // i up to min(run, R'-2). The area number times the stride is registered ahead of the base
  // sum, which runs in halves as the other address sums do.
  area_t                  back_q;
  area_t                  last_back_q;
  area_t                  source_area_q;
  area_t                  dest_area_q;
  span_t                  source_step_q;
  span_t                  dest_step_q;
  logic                   source_carry_q;
  logic                   dest_carry_q;
  area_t                  head_cur;
  area_t                  head_run;
  area_t                  old_count;
  area_t                  new_count;
  area_t                  keep;
  area_t                  source_area;
  logic  [        LowW:0] source_area_low;
  logic  [        LowW:0] dest_area_low;
  logic  [MEL_ADDR_W-1:0] source_base;

  assign head_cur = claim_fields.cur[head_q];
  assign head_run = claim_fields.run[head_q];
  assign old_count = mel_area_count(ring_q);
  assign new_count = mel_area_count(dest_ring_q);
  assign keep = head_run < new_count - area_t'(2) ? head_run : new_count - area_t'(2);
  assign source_area = head_cur >= back_q ? head_cur - back_q : head_cur + old_count - back_q;
  assign source_base = ring_q == '0 && source_area_q[0] ? area_b_q : area_a_q;
  assign source_area_low = {1'b0, source_base[LowW-1:0]} + {1'b0, source_step_q[LowW-1:0]};
  assign dest_area_low = {1'b0, dest_base_q[LowW-1:0]} + {1'b0, dest_step_q[LowW-1:0]};

  always_ff @(posedge clk) begin
    unique case (cursor_q)
      C_AREA: begin
        source_area_q <= source_area;
        dest_area_q   <= back_q == '0 ? '0 : new_count - back_q;
        last_back_q   <= keep;
      end
      C_PRODUCT: begin
        source_step_q <= ring_q == '0 ? '0 : mel_area_offset(source_area_q, area_b_q[31:12]);
        dest_step_q   <= mel_area_offset(dest_area_q, dest_stride_q[31:12]);
      end
      C_LOW: begin
        source_q[LowW-1:0] <= source_area_low[LowW-1:0];
        dest_q[LowW-1:0]   <= dest_area_low[LowW-1:0];
        source_carry_q     <= source_area_low[LowW];
        dest_carry_q       <= dest_area_low[LowW];
      end
      C_HIGH: begin
        source_q[MEL_ADDR_W-1:LowW] <= source_base[MEL_ADDR_W-1:LowW] +
            addr_high_t'(source_step_q[SpanW-1:LowW]) + addr_high_t'(source_carry_q);
        dest_q[MEL_ADDR_W-1:LowW] <= dest_base_q[MEL_ADDR_W-1:LowW] +
            addr_high_t'(dest_step_q[SpanW-1:LowW]) + addr_high_t'(dest_carry_q);
      end
      default: ;
    endcase
  end

  // halves of the copy buffer
  half_state_e                  half_q      [2];
  logic        [MEL_ADDR_W-1:0] half_dest_q [2];
  beat_count_t                  half_beats_q[2];
  logic                         free_any;
  logic                         free_half;

  assign free_any  = half_q[0] == H_FREE || half_q[1] == H_FREE;
  assign free_half = half_q[0] != H_FREE;

  // read issue, only into a free half
  logic rd_load;

  assign rd_load = head_valid_q && cursor_ready_q && !owner_stop && free_any &&
      (!copy_rd_req_valid || copy_rd_req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_rd_req_valid <= 1'b0;
      cursor_ready_q    <= 1'b0;
    end else begin
      cursor_ready_q <= head_valid_q && !rd_load;
      if (rd_load) begin
        copy_rd_req_valid <= 1'b1;
      end else if (copy_rd_req_ready) begin
        copy_rd_req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_load) begin
      copy_rd_req <= '0;
      copy_rd_req.addr <= {
        source_q[MEL_ADDR_W-1:LowW] + addr_high_t'(source_low_q[LowW]), source_low_q[LowW-1:0]
      };
      copy_rd_req.beats <= MEL_BEATS_W'(seg_beats);
      copy_rd_req.dst <= MEL_RD_COPY;
      copy_rd_req.dst_idx <= MEL_DSTIDX_W'(free_half);
      copy_rd_req.job <= MEL_JOB_W'(owner_q);
      half_dest_q[free_half] <= {
        dest_q[MEL_ADDR_W-1:LowW] + addr_high_t'(dest_low_q[LowW]), dest_low_q[LowW-1:0]
      };
      half_beats_q[free_half] <= seg_beats;
    end
  end

  // beats land in the half named by the read
  logic copy_beat;
  logic copy_done;
  logic done_half;

  assign copy_beat = rd_beat_valid && rd_beat.dst == MEL_RD_COPY;
  assign copy_done = rd_done_valid && rd_done.dst == MEL_RD_COPY;
  assign done_half = rd_done.dst_idx[0];

  // write requests, with the data in request order
  logic wr_load;
  logic full_half;
  logic order_push_ready;
  logic order_valid;
  logic order_half;
  logic order_pop;

  assign full_half = half_q[0] != H_FULL;
  assign wr_load = (half_q[0] == H_FULL || half_q[1] == H_FULL) && !owner_stop &&
      (!copy_wr_req_valid || copy_wr_req_ready) && order_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_wr_req_valid <= 1'b0;
    end else if (wr_load) begin
      copy_wr_req_valid <= 1'b1;
    end else if (copy_wr_req_ready) begin
      copy_wr_req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_load) begin
      copy_wr_req       <= '0;
      copy_wr_req.addr  <= half_dest_q[full_half];
      copy_wr_req.beats <= MEL_BEATS_W'(half_beats_q[full_half]);
      copy_wr_req.job   <= MEL_JOB_W'(owner_q);
    end
  end

  mel_fifo #(
      .T    (logic),
      .DEPTH(2)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_load),
      .push_ready(order_push_ready),
      .push_data (full_half),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_half),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // drain through the buffer into a short output queue
  beat_idx_t                           drain_beat_q;
  logic                                pending_q;
  logic                                pending_half_q;
  logic                                pending_last_q;
  logic                                ram_read;
  logic                                drain_last;
  logic       [$clog2(OutDepth+1)-1:0] out_count;
  logic                                out_fire;
  out_entry_t                          out_push;
  out_entry_t                          out_head;
  mel_beat_t                           ram_data;

  assign drain_last = beat_count_t'(drain_beat_q) + 1'b1 == half_beats_q[order_half];
  // a beat taken this cycle frees its entry in time for a read issued now
  assign ram_read   = order_valid && 32'(out_count) + 32'(pending_q) - 32'(out_fire) < OutDepth;
  assign order_pop  = ram_read && drain_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_beat_q   <= '0;
      pending_q      <= 1'b0;
      pending_half_q <= 1'b0;
      pending_last_q <= 1'b0;
    end else begin
      pending_q <= ram_read;
      if (ram_read) begin
        drain_beat_q   <= drain_last ? '0 : drain_beat_q + 1'b1;
        pending_half_q <= order_half;
        pending_last_q <= drain_last;
      end
    end
  end

  mel_ram_1r1w #(
      .WIDTH(MEL_AXI_DATA_W),
      .DEPTH(2 * HalfBeats)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (copy_beat),
      .wr_addr({rd_beat.dst_idx[0], rd_beat.dst_off[BeatW-1:0]}),
      .wr_data(rd_beat.data),
      .rd_en  (ram_read),
      .rd_addr({order_half, drain_beat_q}),
      .rd_data(ram_data)
  );

  assign out_push.beat.data = ram_data;
  assign out_push.beat.strb = '1;
  assign out_push.half      = pending_half_q;
  assign out_push.last      = pending_last_q;

  mel_fifo #(
      .T    (out_entry_t),
      .DEPTH(OutDepth)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pending_q),
      /* verilator lint_off PINCONNECTEMPTY */  // room is reserved before the buffer read
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data (out_push),
      .pop_valid (copy_wr_data_valid),
      .pop_ready (copy_wr_data_ready),
      .pop_data  (out_head),
      .count     (out_count)
  );

  assign copy_wr_data = out_head.beat;
  assign out_fire     = copy_wr_data_valid && copy_wr_data_ready;

  // release once nothing of the owner is in flight
  logic in_flight;
  logic copy_done_all;

  assign in_flight = copy_rd_req_valid || copy_wr_req_valid || half_q[0] inside {H_READ, H_WRITE} ||
      half_q[1] inside {H_READ, H_WRITE};
  assign copy_done_all = cursor_q == C_IDLE && todo_q == '0 && half_q[0] == H_FREE &&
      half_q[1] == H_FREE;
  assign release_valid = owner_valid_q && !in_flight && (owner_stop || copy_done_all);
  assign release_job = MEL_JOB_W'(owner_q);
  assign idle = !owner_valid_q;

  // half state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q[0] <= H_FREE;
      half_q[1] <= H_FREE;
    end else begin
      for (int unsigned x = 0; x < 2; x++) begin
        unique case (half_q[x])
          H_FREE: begin
            if (rd_load && free_half == x[0]) begin
              half_q[x] <= H_READ;
            end
          end
          // a half whose read failed is left undrained until the owner lets go
          H_READ: begin
            if (copy_done && done_half == x[0]) begin
              half_q[x] <= rd_done.err ? H_FAILED : H_FULL;
            end
          end
          H_FULL: begin
            if (release_valid) begin
              half_q[x] <= H_FREE;
            end else if (wr_load && full_half == x[0]) begin
              half_q[x] <= H_WRITE;
            end
          end
          H_WRITE: begin
            if (out_fire && out_head.last && out_head.half == x[0]) begin
              half_q[x] <= H_FREE;
            end
          end
          H_FAILED: begin
            if (release_valid) begin
              half_q[x] <= H_FREE;
            end
          end
          default: half_q[x] <= H_FREE;
        endcase
      end
    end
  end

  // owner and cursor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid_q <= 1'b0;
      owner_q       <= '0;
      todo_q        <= '0;
      claim_ptr_q   <= '0;
      cursor_q      <= C_IDLE;
      head_q        <= '0;
      seg_q         <= '0;
      back_q        <= '0;
    end else if (claim_valid) begin
      owner_valid_q <= 1'b1;
      owner_q       <= claim_idx;
      todo_q        <= claim_todo;
      claim_ptr_q   <= claim_idx + 1'b1;
    end else if (release_valid) begin
      owner_valid_q <= 1'b0;
      todo_q        <= '0;
      cursor_q      <= C_IDLE;
    end else begin
      unique case (cursor_q)
        C_IDLE: begin
          if (todo_q != '0 && !owner_stop) begin
            cursor_q          <= C_AREA;
            head_q            <= next_head;
            back_q            <= '0;
            todo_q[next_head] <= 1'b0;
          end
        end
        C_AREA:    cursor_q <= C_PRODUCT;
        C_PRODUCT: cursor_q <= C_LOW;
        C_LOW:     cursor_q <= C_HIGH;
        C_HIGH: begin
          cursor_q <= C_COPY;
          seg_q    <= '0;
        end
        C_COPY: begin
          if (rd_load) begin
            seg_q <= seg_q + 1'b1;
            if (seg_is_z) begin
              if (back_q == last_back_q) begin
                cursor_q <= C_IDLE;
              end else begin
                cursor_q <= C_AREA;
                back_q   <= back_q + 1'b1;
              end
            end
          end
        end
        default:   cursor_q <= C_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (claim_valid) begin
      dim128_q      <= claim_fields.dim128;
      area_a_q      <= claim_fields.area_a;
      area_b_q      <= claim_fields.area_b;
      ring_q        <= claim_fields.ring;
      dest_base_q   <= claim_dest;
      dest_ring_q   <= claim_ring;
      dest_stride_q <= claim_stride;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) copy_rd_req_valid && !copy_rd_req_ready |=>
                   copy_rd_req_valid && $stable(
      copy_rd_req
  ))
  else $error("mel_sched: copy read dropped or changed while stalled");

  a_wr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) copy_wr_req_valid && !copy_wr_req_ready |=>
                   copy_wr_req_valid && $stable(
      copy_wr_req
  ))
  else $error("mel_sched: copy write dropped or changed while stalled");

  logic [MEL_ADDR_W-1:0] read_sum;
  logic [MEL_ADDR_W-1:0] write_sum;

  assign read_sum  = source_q + MEL_ADDR_W'(seg_offset);
  assign write_sum = dest_q + MEL_ADDR_W'(seg_offset);

  a_rd_addr :
  assert property (@(posedge clk) disable iff (!rst_n) rd_load |=> copy_rd_req.addr == $past(
      read_sum
  ))
  else $error("mel_sched: copy read address is not the source area plus the head offset");

  a_wr_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_load |=> half_dest_q[copy_rd_req.dst_idx[0]] == $past(
      write_sum
  ))
  else $error("mel_sched: copy write address is not the new area plus the head offset");

  a_rd_into_free :
  assert property (@(posedge clk) disable iff (!rst_n) copy_beat |->
                   half_q[rd_beat.dst_idx[0]] == H_READ)
  else $error("mel_sched: copy beat for half %0d not reading", rd_beat.dst_idx[0]);

  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) copy_done |-> half_q[done_half] == H_READ)
  else $error("mel_sched: copy completion for half %0d not reading", done_half);

  a_no_failed_drain :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> half_q[order_half] == H_WRITE)
  else $error("mel_sched: half %0d drained outside a write", order_half);

  a_rd_burst_limit :
  assert property (@(posedge clk) disable iff (!rst_n) copy_rd_req_valid |->
                   copy_rd_req.beats <= MEL_BEATS_W'(HalfBeats) &&
                   32'(copy_rd_req.addr[11:6]) + 32'(copy_rd_req.beats) <= HalfBeats)
  else
    $error(
        "mel_sched: copy read of %0d beats at %h crosses 4 KiB", copy_rd_req.beats, copy_rd_req.addr
    );

  // the output queue's ready is left open, because room is reserved before the buffer read
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> 32'(out_count) < OutDepth)
  else $error("mel_sched: copy beat pushed into a full output queue");

  a_beat_in_half :
  assert property (@(posedge clk) disable iff (!rst_n) copy_beat |->
                   rd_beat.dst_idx <= MEL_DSTIDX_W'(1) &&
                   beat_count_t'(rd_beat.dst_off) < half_beats_q[rd_beat.dst_idx[0]] &&
                   rd_beat.dst_off < MEL_DSTOFF_W'(HalfBeats))
  else $error("mel_sched: copy beat at %0d outside half %0d", rd_beat.dst_off, rd_beat.dst_idx);

  a_done_owner :
  assert property (@(posedge clk) disable iff (!rst_n) copy_done |->
                   owner_valid_q && rd_done.job == MEL_JOB_W'(owner_q))
  else $error("mel_sched: copy completion for entry %0d, not the owner", rd_done.job);

  a_release_empty :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |->
                   !order_valid && !pending_q && out_count == '0)
  else $error("mel_sched: migration released with beats left in the copy buffer");

  c_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) copy_beat && ram_read);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
