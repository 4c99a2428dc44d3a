/* verilator lint_off UNUSEDSIGNAL */  // outputs that no property reads are left open
/* verilator lint_off PROCASSINIT */  // the start flag needs a known first value, which a proof may assume
/* verilator lint_off SYNCASYNCNET */  // rst_n also gates the checks, which is no logic
module mel_rd_formal
  import mel_pkg::*;
#(
    parameter int unsigned PAGES = 4,
    parameter int unsigned MAX_BEATS = 3,
    parameter logic [MEL_RD_CLIENTS-1:0] CLIENTS_ON = 5'b11111,
    parameter int unsigned ENTRIES = MEL_MAX_RD_BURSTS,
    parameter int unsigned FILL_CAP = 8,
    parameter int unsigned COPY_TURN = 7
) (
    input logic clk,
    input logic rst_n,
    input logic quiesce,
    input logic fatal,
    input logic [MEL_RD_CLIENTS-1:0] req_valid,
    input mel_rd_req_t req_in[MEL_RD_CLIENTS],
    input logic ar_ready,
    input logic r_valid,
    input mel_axi_r_t r_in
);

  localparam int unsigned Clients = MEL_RD_CLIENTS;
  localparam mel_cfg_t Cfg = '{num_ctx: 4096, num_pages: PAGES, num_jobs: 4, ring_slots: 10};
  localparam int unsigned LineW = 6;

  // The client rides in address bits 47:45 so that a burst on AR names its owner. Bits 44:13
  // are held at zero to keep a carry out of them, and bit 12 is left free so that a request
  // can cross a 4 KiB boundary. Data is tied off because no property reads it.
  mel_rd_req_t req[Clients];
  mel_axi_r_t r;

  always_comb begin
    for (int client = 0; client < Clients; client++) begin
      req[client] = req_in[client];
      req[client].addr = '0;
      req[client].addr[47:45] = 3'(client);
      req[client].addr[12:LineW] = req_in[client].addr[12:LineW];
    end
    r = r_in;
    r.data = '0;
  end

  mel_ctrl_t ctrl;

  always_comb begin
    ctrl = '0;
    ctrl.quiesce = quiesce;
  end

  logic [Clients-1:0] req_ready;
  logic beat_valid;
  mel_rd_beat_t beat;
  logic done_valid;
  mel_rd_done_t done;
  logic [15:0] page_busy;
  logic idle;
  logic progress;
  logic ar_valid;
  mel_axi_a_t ar;
  logic r_ready;

  mel_rd #(
      .CFG(Cfg),
      .ENTRIES(ENTRIES),
      .FILL_CAP(FILL_CAP),
      .COPY_TURN(COPY_TURN)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .fatal(fatal),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .beat_valid(beat_valid),
      .beat(beat),
      .done_valid(done_valid),
      .done(done),
      .page_busy(page_busy),
      .idle(idle),
      .progress(progress),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar(ar),
      .r_valid(r_valid),
      .r_ready(r_ready),
      .r(r),
      .perf_beat()
  );

  logic [MEL_AXI_IDS-1:0] id_open;
  logic [MEL_AXI_IDS-1:0] id_full;
  logic [7:0] r_head_len;
  logic [7:0] r_head_count;
  logic ar_in_order;
  logic expect_beat;
  logic beat_in_place;
  logic expect_done;
  logic done_matches;
  logic request_reused;
  logic burst_reused;
  logic [4:0] capped_open;
  logic copy_due;
  logic copy_turn_kept;

  mel_rd_track #(
      .ID_DEPTH(4),
      .ENTRIES(ENTRIES),
      .FILL_CAP(FILL_CAP),
      .COPY_TURN(COPY_TURN)
  ) track (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar(ar),
      .ar_client(ar.addr[47:45]),
      .r_valid(r_valid),
      .r_ready(r_ready),
      .r(r),
      .beat_valid(beat_valid),
      .beat(beat),
      .done_valid(done_valid),
      .done(done),
      .issue_grant(dut.issue_grant),
      .request_alloc(dut.request_alloc),
      .request_alloc_idx(dut.request_alloc_idx),
      .burst_alloc(dut.burst_alloc),
      .burst_alloc_idx(dut.burst_alloc_idx),
      .id_open(id_open),
      .id_full(id_full),
      .r_head_len(r_head_len),
      .r_head_count(r_head_count),
      .ar_in_order(ar_in_order),
      .expect_beat(expect_beat),
      .beat_in_place(beat_in_place),
      .expect_done(expect_done),
      .done_matches(done_matches),
      .request_reused(request_reused),
      .burst_reused(burst_reused),
      .capped_open(capped_open),
      .copy_due(copy_due),
      .copy_turn_kept(copy_turn_kept)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // requests held until taken
  logic [Clients-1:0] held_valid;
  mel_rd_req_t held_req[Clients];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else begin
      held_valid <= req_valid & ~req_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_req <= req_in;
  end

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      for (int client = 0; client < Clients; client++) begin
        if (req_valid[client]) begin
          assume (CLIENTS_ON[client]);
          assume (req_in[client].beats != '0 && int'(req_in[client].beats) <= MAX_BEATS);
        end
        if (held_valid[client]) begin
          assume (req_valid[client] && req_in[client] == held_req[client]);
        end
      end

      // each client reads into its own kind of destination
      if (req_valid[MEL_RDC_DESC]) begin
        assume (req_in[MEL_RDC_DESC].dst == MEL_RD_DESC);
      end
      if (req_valid[MEL_RDC_CTXE]) begin
        assume (req_in[MEL_RDC_CTXE].dst == MEL_RD_CTXE);
      end
      if (req_valid[MEL_RDC_FILL]) begin
        assume (req_in[MEL_RDC_FILL].dst inside {MEL_RD_STATE, MEL_RD_ZNORM});
        assume (int'(req_in[MEL_RDC_FILL].dst_idx) < PAGES);
      end
      if (req_valid[MEL_RDC_TOKEN]) begin
        assume (req_in[MEL_RDC_TOKEN].dst == MEL_RD_TOKEN);
        assume (int'(req_in[MEL_RDC_TOKEN].dst_idx) < PAGES);
      end

      // a copy read is one burst
      if (req_valid[MEL_RDC_COPY]) begin
        assume (req_in[MEL_RDC_COPY].dst == MEL_RD_COPY);
        assume (int'(req_in[MEL_RDC_COPY].addr[11:LineW]) + int'(req_in[MEL_RDC_COPY].beats) <=
                MEL_MAX_BURST);
      end

      // subordinate: per-id order, rlast on the last beat
      if (ar_valid && ar_ready) begin
        assume (!id_full[ar.id]);
      end
      if (r_valid) begin
        assume (id_open[r_in.id]);
        assume (r_in.last == (r_head_count == r_head_len));
      end
    end
  end

  // properties
  a_ar_in_order :
  assert property (@(posedge clk) !rst_n || !(ar_valid && ar_ready) || ar_in_order);

  a_beat_once :
  assert property (@(posedge clk) !rst_n || beat_valid == expect_beat);

  a_beat_in_place :
  assert property (@(posedge clk) !rst_n || !beat_valid || beat_in_place);

  a_done_once :
  assert property (@(posedge clk) !rst_n || done_valid == expect_done);

  a_done_fields :
  assert property (@(posedge clk) !rst_n || !done_valid || done_matches);

  a_request_reuse :
  assert property (@(posedge clk) !rst_n || !request_reused);

  a_burst_reuse :
  assert property (@(posedge clk) !rst_n || !burst_reused);

  a_capped :
  assert property (@(posedge clk) !rst_n || capped_open <= 5'(FILL_CAP));

  a_copy_turn :
  assert property (@(posedge clk) !rst_n || copy_turn_kept);

  // ready from registers
  logic stopped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= 1'b0;
    end else begin
      stopped <= quiesce || fatal;
    end
  end

  a_ready_one :
  assert property (@(posedge clk) !rst_n || (req_ready & (req_ready - 1'b1)) == '0);

  a_ready_free :
  assert property (@(posedge clk) !rst_n || (req_ready & dut.active) == '0);

  a_ready_taken :
  assert property (@(posedge clk) !rst_n || (req_ready & ~req_valid) == '0);

  a_ready_entry :
  assert property (@(posedge clk) !rst_n || req_ready == '0 || dut.request_available);

  a_ready_stopped :
  assert property (@(posedge clk) !rst_n || !stopped || req_ready == '0);

  // reachability, for the clients that are on
  c_request_reuse :
  cover property (@(posedge clk) rst_n && dut.request_alloc && dut.request_recycled);

  c_burst_reuse :
  cover property (@(posedge clk) rst_n && dut.burst_alloc && dut.burst_recycled);

  if (CLIENTS_ON[MEL_RDC_TOKEN]) begin : g_token_covers
    c_split_request :
    cover property (@(posedge clk) rst_n && done_valid && done.dst == MEL_RD_TOKEN &&
                    done.dst_off == '0 && expect_done);
  end

  if (CLIENTS_ON[MEL_RDC_COPY]) begin : g_copy_covers
    c_copy_done :
    cover property (@(posedge clk) rst_n && done_valid && done.dst == MEL_RD_COPY);

    c_copy_due :
    cover property (@(posedge clk) rst_n && copy_due && dut.issue_grant[MEL_RDC_COPY]);
  end

  if (CLIENTS_ON[MEL_RDC_COPY] && (CLIENTS_ON[MEL_RDC_DESC] || CLIENTS_ON[MEL_RDC_CTXE] ||
                                   CLIENTS_ON[MEL_RDC_TOKEN])) begin : g_pass_covers
    c_copy_passed_at_cap :
    cover property (@(posedge clk) rst_n && copy_due && dut.issue_fire &&
                    !dut.issue_grant[MEL_RDC_COPY]);
  end

  if (CLIENTS_ON[MEL_RDC_FILL]) begin : g_fill_covers
    c_cap_held :
    cover property (@(posedge clk) rst_n && capped_open == 5'(FILL_CAP) && dut.active[MEL_RDC_FILL] &&
                    !dut.issue_grant[MEL_RDC_FILL]);
  end

endmodule
