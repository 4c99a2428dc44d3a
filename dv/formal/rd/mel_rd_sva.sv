/* verilator lint_off UNUSEDSIGNAL */  // a monitor takes whole port structs and uses a few fields
module mel_rd_sva
  import mel_pkg::*;
#(
    parameter int unsigned ENTRIES   = MEL_MAX_RD_BURSTS,
    parameter int unsigned FILL_CAP  = 8,
    parameter int unsigned COPY_TURN = 7
) (
    input logic clk,
    input logic rst_n,
    input mel_ctrl_t ctrl,
    input logic fatal,
    input logic [MEL_RD_CLIENTS-1:0] req_valid,
    input logic [MEL_RD_CLIENTS-1:0] req_ready,
    input mel_rd_req_t req[MEL_RD_CLIENTS],
    input logic ar_valid,
    input logic ar_ready,
    input mel_axi_a_t ar,
    input logic r_valid,
    input logic r_ready,
    input mel_axi_r_t r,
    input logic beat_valid,
    input mel_rd_beat_t beat,
    input logic done_valid,
    input mel_rd_done_t done,
    input logic [MEL_RD_CLIENTS-1:0] issue_grant,
    input logic request_alloc,
    input logic [$clog2(ENTRIES)-1:0] request_alloc_idx,
    input logic burst_alloc,
    input logic [$clog2(ENTRIES)-1:0] burst_alloc_idx,
    input logic [MEL_RD_CLIENTS-1:0] active,
    input logic request_available
);

  // the client of each burst in the AR queue, in issue order
  logic [2:0] issued_client[$];
  logic [2:0] ar_client;

  /* verilator lint_off BLKSEQ */  // queue updates are blocking by nature
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_client.delete();
    end else begin
      if (ar_valid && ar_ready && issued_client.size() != 0) begin
        void'(issued_client.pop_front());
      end
      for (int client = 0; client < MEL_RD_CLIENTS; client++) begin
        if (issue_grant[client]) begin
          issued_client.push_back(3'(client));
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always_comb ar_client = (issued_client.size() != 0) ? issued_client[0] : 3'd7;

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
      .ID_DEPTH (ENTRIES),
      .ENTRIES  (ENTRIES),
      .FILL_CAP (FILL_CAP),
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
      .ar_client(ar_client),
      .r_valid(r_valid),
      .r_ready(r_ready),
      .r(r),
      .beat_valid(beat_valid),
      .beat(beat),
      .done_valid(done_valid),
      .done(done),
      .issue_grant(issue_grant),
      .request_alloc(request_alloc),
      .request_alloc_idx(request_alloc_idx),
      .burst_alloc(burst_alloc),
      .burst_alloc_idx(burst_alloc_idx),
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

  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  // bursts
  a_ar_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && ar_ready |-> ar_in_order)
  else $error("mel_rd_sva: burst at %h is not the next part of a request of client %0d", ar.addr,
              ar_client);

  a_ar_id_room :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && ar_ready |-> !id_full[ar.id])
  else $error("mel_rd_sva: more bursts on id %0d than the monitor holds", ar.id);

  a_capped :
  assert property (@(posedge clk) disable iff (!rst_n) capped_open <= 5'(FILL_CAP))
  else $error("mel_rd_sva: %0d fill and copy bursts in flight", capped_open);

  a_copy_turn :
  assert property (@(posedge clk) disable iff (!rst_n) copy_due && issue_grant != '0 |->
                   copy_turn_kept)
  else $error("mel_rd_sva: burst of client %0d issued past a due copy", $clog2(issue_grant));

  // beats and completions
  a_beat_once :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && r_ready |-> ##2 beat_valid)
  else $error("mel_rd_sva: r beat lost");

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> expect_beat)
  else $error("mel_rd_sva: beat with no r beat behind it");

  a_beat_in_place :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_in_place)
  else $error("mel_rd_sva: beat to dst %0d index %0d offset %0d is out of place", beat.dst,
              beat.dst_idx, beat.dst_off);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid == expect_done)
  else $error("mel_rd_sva: done %b where the last beat said %b", done_valid, expect_done);

  a_done_fields :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done_matches)
  else $error("mel_rd_sva: done for dst %0d index %0d job %0d does not match its request",
              done.dst, done.dst_idx, done.job);

  // ready from registers
  a_ready_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready))
  else $error("mel_rd_sva: ready raised for two clients");

  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready != '0 |->
                   (req_ready & active) == '0)
  else $error("mel_rd_sva: ready raised for a client whose split is busy");

  a_ready_taken :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready != '0 |->
                   (req_ready & req_valid) != '0)
  else $error("mel_rd_sva: ready raised for a client with no request waiting");

  a_ready_entry :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready != '0 |-> request_available)
  else $error("mel_rd_sva: ready raised with no request entry free");

  a_ready_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.quiesce || fatal |=> req_ready == '0)
  else $error("mel_rd_sva: ready raised after a stop");

  // entries
  a_request_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) request_alloc |-> !request_reused)
  else $error("mel_rd_sva: request entry %0d reused before its last beat", request_alloc_idx);

  a_burst_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) burst_alloc |-> !burst_reused)
  else $error("mel_rd_sva: burst entry %0d reused before its last beat", burst_alloc_idx);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mel_rd mel_rd_sva #(
    .ENTRIES  (ENTRIES),
    .FILL_CAP (FILL_CAP),
    .COPY_TURN(COPY_TURN)
) u_rd_sva (.*);
