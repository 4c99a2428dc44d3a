/* verilator lint_off UNUSEDSIGNAL */  // outputs that no property reads are left open
/* verilator lint_off PROCASSINIT */  // the start flag needs a known first value, which a proof may assume
/* verilator lint_off SYNCASYNCNET */  // rst_n also gates the checks, which is no logic
module mel_ctx_formal
  import mel_pkg::*;
#(
    parameter int unsigned JOBS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic lookup_valid,
    input mel_ctx_lookup_t lookup,
    input logic ctxu_valid,
    input mel_ctxu_t ctxu_in,
    input logic unpin_valid,
    input logic [MEL_CSLOT_W-1:0] unpin_cslot,
    input logic rd_req_ready,
    input logic rd_beat_valid,
    input mel_rd_beat_t rd_beat_in,
    input logic rd_done_valid,
    input mel_rd_done_t rd_done,
    input logic wr_req_ready,
    input logic wr_data_ready,
    input logic bevt_valid,
    input mel_wr_bevt_t bevt
);

  localparam int unsigned Contexts = 8;
  localparam mel_cfg_t Cfg = '{num_ctx: Contexts, num_pages: 8, num_jobs: JOBS, ring_slots: 10};
  localparam int unsigned Lines = MEL_CACHE_ENTRIES;

  // Only the state, the ring size, the select word and the FRESH bits and ring fields of heads
  // 0, 1 and 8 are left free, and the other fields are tied to zero. Every head takes the same
  // logic, the properties read no other field, and the solver time drops by an order.
  localparam int unsigned FreeHeads = 3;
  localparam int unsigned FreeHead[FreeHeads] = '{0, 1, 8};

  mel_rd_beat_t rd_beat;
  mel_ctxu_t ctxu;
  mel_ctx_entry_t beat_entry;
  mel_ctx_entry_t beat_free;

  assign beat_free = mel_ctx_entry_t'(rd_beat_in.data);

  always_comb begin
    beat_entry = '0;
    beat_entry.select = beat_free.select;
    beat_entry.state = beat_free.state;
    beat_entry.ring = beat_free.ring;
    beat_entry.cur_high[0] = beat_free.cur_high[0];
    for (int index = 0; index < FreeHeads; index++) begin
      beat_entry.fresh[FreeHead[index]] = beat_free.fresh[FreeHead[index]];
      beat_entry.run[FreeHead[index]]   = beat_free.run[FreeHead[index]];
    end
    rd_beat = rd_beat_in;
    rd_beat.data = MEL_AXI_DATA_W'(beat_entry);
    ctxu = ctxu_in;
    ctxu.host_tag = '0;
    ctxu.fields = '0;
    ctxu.fields.state = ctxu_in.fields.state;
    ctxu.fields.ring = ctxu_in.fields.ring;
    for (int index = 0; index < FreeHeads; index++) begin
      ctxu.fields.cur[FreeHead[index]]   = ctxu_in.fields.cur[FreeHead[index]];
      ctxu.fields.run[FreeHead[index]]   = ctxu_in.fields.run[FreeHead[index]];
      ctxu.fields.fresh[FreeHead[index]] = ctxu_in.fields.fresh[FreeHead[index]];
    end
  end

  // table base and watched line, free but fixed
  mel_ctrl_t ctrl;
  logic [MEL_CSLOT_W-1:0] read_cslot;

  always_ff @(posedge clk) begin
    ctrl <= ctrl;
    read_cslot <= read_cslot;
  end

  logic lookup_ready;
  logic lookup_rsp_valid;
  mel_ctx_lookup_rsp_t lookup_rsp;
  mel_ctx_fields_t read_fields;
  logic read_valid;
  logic ctxu_ready;
  logic ctxu_rsp_valid;
  mel_ctxu_rsp_t ctxu_rsp;
  logic rd_req_valid;
  mel_rd_req_t rd_req;
  logic wr_req_valid;
  mel_wr_req_t wr_req;
  logic wr_data_valid;
  mel_wr_data_t wr_data;
  logic idle;

  mel_ctx #(
      .CFG(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .lookup_valid(lookup_valid),
      .lookup_ready(lookup_ready),
      .lookup(lookup),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp(lookup_rsp),
      .read_cslot(read_cslot),
      .read_fields(read_fields),
      .read_valid(read_valid),
      .ctxu_valid(ctxu_valid),
      .ctxu_ready(ctxu_ready),
      .ctxu(ctxu),
      .ctxu_rsp_valid(ctxu_rsp_valid),
      .ctxu_rsp(ctxu_rsp),
      .unpin_valid(unpin_valid),
      .unpin_cslot(unpin_cslot),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req(rd_req),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat(rd_beat),
      .rd_done_valid(rd_done_valid),
      .rd_done(rd_done),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req(wr_req),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data(wr_data),
      .bevt_valid(bevt_valid),
      .bevt(bevt),
      .idle(idle)
  );

  logic [JOBS-1:0] lookup_pending;
  logic [MEL_CTX_W-1:0] lookup_ctx[JOBS];
  logic [JOBS-1:0] ctxu_pending;
  logic [JOBS-1:0] write_out;
  logic [JOBS-1:0] write_data_sent;
  logic [Lines-1:0] line_reading;
  logic [Lines-1:0] line_beat_seen;
  logic [Lines-1:0] line_beat_err;
  logic [3:0] line_pins[Lines];
  logic rd_fire;
  logic [MEL_CSLOT_W-1:0] rd_line;
  logic [MEL_CTX_W-1:0] rd_tag;
  logic rd_line_holds;
  logic [MEL_CTX_W-1:0] rd_line_tag;
  logic rd_write_busy;
  logic wr_fire;
  logic wr_read_busy;
  logic rsp_line_ok;
  logic [MEL_CTX_W-1:0] rsp_line_tag;
  logic prev_read_valid;
  logic [MEL_CSLOT_W-1:0] shown_line;
  logic [MEL_CSLOT_W-1:0] prev_shown_line;
  logic [MEL_MAX_HEADS-1:0][MEL_AREA_W-1:0] prev_cur;
  logic [MEL_MAX_HEADS-1:0][MEL_AREA_W-1:0] prev_run;
  logic okay_open;
  logic shown_cur_ok;
  logic shown_run_ok;
  logic beat_ring_ok;
  logic update_ring_ok;

  mel_ctx_track #(
      .JOBS(JOBS)
  ) track (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .lookup_valid(lookup_valid),
      .lookup_ready(lookup_ready),
      .lookup(lookup),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp(lookup_rsp),
      .read_cslot(read_cslot),
      .read_fields(read_fields),
      .read_valid(read_valid),
      .ctxu_valid(ctxu_valid),
      .ctxu_ready(ctxu_ready),
      .ctxu(ctxu),
      .ctxu_rsp_valid(ctxu_rsp_valid),
      .ctxu_rsp(ctxu_rsp),
      .unpin_valid(unpin_valid),
      .unpin_cslot(unpin_cslot),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req(rd_req),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat(rd_beat),
      .rd_done_valid(rd_done_valid),
      .rd_done(rd_done),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req(wr_req),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .bevt_valid(bevt_valid),
      .bevt(bevt),
      .lookup_pending(lookup_pending),
      .lookup_ctx(lookup_ctx),
      .ctxu_pending(ctxu_pending),
      .write_out(write_out),
      .write_data_sent(write_data_sent),
      .line_reading(line_reading),
      .line_beat_seen(line_beat_seen),
      .line_beat_err(line_beat_err),
      .line_pins(line_pins),
      .rd_fire(rd_fire),
      .rd_line(rd_line),
      .rd_tag(rd_tag),
      .rd_line_holds(rd_line_holds),
      .rd_line_tag(rd_line_tag),
      .rd_write_busy(rd_write_busy),
      .wr_fire(wr_fire),
      .wr_read_busy(wr_read_busy),
      .rsp_line_ok(rsp_line_ok),
      .rsp_line_tag(rsp_line_tag),
      .prev_read_valid(prev_read_valid),
      .shown_line(shown_line),
      .prev_shown_line(prev_shown_line),
      .prev_cur(prev_cur),
      .prev_run(prev_run),
      .okay_open(okay_open),
      .shown_cur_ok(shown_cur_ok),
      .shown_run_ok(shown_run_ok),
      .beat_ring_ok(beat_ring_ok),
      .update_ring_ok(update_ring_ok)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // requests held until taken
  logic held_lookup_valid;
  logic held_ctxu_valid;
  mel_ctx_lookup_t held_lookup;
  mel_ctxu_t held_ctxu;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_lookup_valid <= 1'b0;
      held_ctxu_valid   <= 1'b0;
    end else begin
      held_lookup_valid <= lookup_valid && !lookup_ready;
      held_ctxu_valid   <= ctxu_valid && !ctxu_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_lookup <= lookup;
    held_ctxu   <= ctxu;
  end

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      // sched: one lookup and one update per job in flight, unpin only what it holds
      if (lookup_valid) begin
        assume (int'(lookup.job) < JOBS && int'(lookup.ctx) < Contexts);
        assume (!lookup_pending[lookup.job[0+:$clog2(JOBS)]]);
      end
      if (held_lookup_valid) begin
        assume (lookup_valid && lookup == held_lookup);
      end
      if (ctxu_valid) begin
        assume (int'(ctxu.job) < JOBS);
        assume (!ctxu_pending[ctxu.job[0+:$clog2(JOBS)]]);
      end
      if (held_ctxu_valid) begin
        assume (ctxu_valid && ctxu == held_ctxu);
      end
      if (ctxu_valid && ctxu_ready) begin
        assume (update_ring_ok);
      end
      if (unpin_valid) begin
        assume (line_pins[unpin_cslot] != '0);
      end

      // read engine: one beat of a table entry, then its done with the same error
      if (rd_beat_valid && rd_beat.dst == MEL_RD_CTXE) begin
        assume (line_reading[rd_beat.dst_idx] && !line_beat_seen[rd_beat.dst_idx]);
        assume (beat_ring_ok);
      end
      if (rd_done_valid && rd_done.dst == MEL_RD_CTXE) begin
        assume (line_reading[rd_done.dst_idx]);
        if (line_beat_seen[rd_done.dst_idx]) begin
          assume (rd_done.err == line_beat_err[rd_done.dst_idx]);
        end else begin
          assume (rd_beat_valid && rd_beat.dst == MEL_RD_CTXE &&
                  rd_beat.dst_idx == rd_done.dst_idx && rd_beat.err == rd_done.err);
        end
      end

      // write engine: one response per table write, after its data
      if (bevt_valid && bevt.src == MEL_WR_TABLE) begin
        assume (bevt.last && int'(bevt.job) < JOBS);
        assume (write_data_sent[bevt.job[0+:$clog2(JOBS)]]);
      end
    end
  end

  // properties
  a_evict_unpinned :
  assert property (@(posedge clk) !rst_n || !rd_fire ||
                   (rd_line_holds && rd_tag == rd_line_tag) || line_pins[rd_line] == '0);

  a_evict_not_filling :
  assert property (@(posedge clk) !rst_n || !rd_fire || !line_reading[rd_line]);

  a_fill_no_write :
  assert property (@(posedge clk) !rst_n || !rd_fire || !rd_write_busy);

  a_write_no_read :
  assert property (@(posedge clk) !rst_n || !wr_fire || !wr_read_busy);

  a_lookup_names_line :
  assert property (@(posedge clk) !rst_n || !lookup_rsp_valid || lookup_rsp.err ||
                   (rsp_line_ok && rsp_line_tag == lookup_ctx[lookup_rsp.job[0+:$clog2(
      JOBS
  )]]));

  a_lookup_once :
  assert property (@(posedge clk) !rst_n || !lookup_rsp_valid ||
                   (int'(lookup_rsp.job) < JOBS && lookup_pending[lookup_rsp.job[0+:$clog2(
      JOBS
  )]]));

  a_ctxu_once :
  assert property (@(posedge clk) !rst_n || !ctxu_rsp_valid ||
                   (int'(ctxu_rsp.job) < JOBS && ctxu_pending[ctxu_rsp.job[0+:$clog2(
      JOBS
  )]]));

  a_ring_on_okay :
  assert property (@(posedge clk) !rst_n || !read_valid || !prev_read_valid ||
                   shown_line != prev_shown_line ||
                   (read_fields.cur == prev_cur && read_fields.run == prev_run) || okay_open);

  a_cur_bound :
  assert property (@(posedge clk) !rst_n || !read_valid || shown_cur_ok);

  a_run_bound :
  assert property (@(posedge clk) !rst_n || !read_valid || shown_run_ok);

  // reachability
  c_cur_moves :
  cover property (@(posedge clk) rst_n && read_valid && prev_read_valid &&
                  read_fields.cur != prev_cur);

  c_run_moves :
  cover property (@(posedge clk) rst_n && read_valid && prev_read_valid &&
                  read_fields.run != prev_run);

  c_second_pin :
  cover property (@(posedge clk) rst_n && line_pins[read_cslot] == 4'd2);

endmodule
