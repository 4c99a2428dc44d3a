module mel_rd
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type rd_req_t = mel_rd_req_t,
    parameter type rd_beat_t = mel_rd_beat_t,
    parameter type rd_done_t = mel_rd_done_t,
    parameter type axi_a_t = mel_axi_a_t,
    parameter type axi_r_t = mel_axi_r_t,
    parameter int unsigned ENTRIES = MEL_MAX_RD_BURSTS,
    parameter int unsigned FILL_CAP = 8,
    parameter int unsigned COPY_TURN = 7
) (
    input  logic                           clk,
    input  logic                           rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only quiesce is used here
    input  mel_ctrl_t                      ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           fatal,
    // clients: descriptor, context entry, fill, token input, copy
    input  logic      [MEL_RD_CLIENTS-1:0] req_valid,
    output logic      [MEL_RD_CLIENTS-1:0] req_ready,
    input  rd_req_t                        req       [MEL_RD_CLIENTS],
    // beats to their destinations
    output logic                           beat_valid,
    output rd_beat_t                       beat,
    output logic                           done_valid,
    output rd_done_t                       done,
    output logic      [              15:0] page_busy,
    output logic                           idle,
    output logic                           progress,
    output logic                           perf_beat,
    // axi read channels
    output logic                           ar_valid,
    input  logic                           ar_ready,
    output axi_a_t                         ar,
    input  logic                           r_valid,
    output logic                           r_ready,
    input  axi_r_t                         r
);

  localparam int unsigned Clients = MEL_RD_CLIENTS;
  localparam int unsigned Bursts = ENTRIES;
  localparam int unsigned Requests = ENTRIES;
  localparam int unsigned Ids = MEL_AXI_IDS;
  localparam int unsigned Pages = CFG.num_pages;
  localparam int unsigned CapW = $clog2(FILL_CAP + 1);
  localparam int unsigned TurnW = $clog2(COPY_TURN + 1);
  localparam logic [CapW-1:0] FillCap = CapW'(FILL_CAP);
  localparam logic [TurnW-1:0] CopyTurn = TurnW'(COPY_TURN);
  localparam int unsigned ArDepth = 2;
  localparam int unsigned BurstW = $clog2(Bursts);
  localparam int unsigned RequestW = $clog2(Requests);
  localparam int unsigned CountW = $clog2(Bursts + 1);
  localparam int unsigned LenW = $clog2(MEL_MAX_BURST);
  localparam int unsigned LineW = $clog2(MEL_AXI_DATA_W / 8);
  localparam int unsigned PageBitsW = 12;

  // read ids 0 to 3 are left to the completion-record writes
  localparam logic [MEL_AXI_ID_W-1:0] FirstId = MEL_AXI_ID_W'(MEL_NUM_CQ);
  localparam logic [MEL_AXI_ID_W-1:0] LastId = MEL_AXI_ID_W'(Ids - 1);

  typedef logic [BurstW-1:0] burst_idx_t;
  typedef logic [RequestW-1:0] request_idx_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [LenW-1:0] len_t;
  typedef logic [LenW:0] burst_beats_t;

  typedef struct packed {
    logic [MEL_DSTOFF_W-1:0] offset;
    request_idx_t            request;
    mel_rd_dst_e             dst;
    logic [MEL_DSTIDX_W-1:0] dst_idx;
  } split_t;

  typedef struct packed {
    request_idx_t            request;
    mel_rd_dst_e             dst;
    logic [MEL_DSTIDX_W-1:0] dst_idx;
    logic [MEL_DSTOFF_W-1:0] offset;
    len_t                    len;
    len_t                    count;
    logic                    capped;
  } burst_t;

  typedef struct packed {
    mel_rd_dst_e             dst;
    logic [MEL_DSTIDX_W-1:0] dst_idx;
    logic [MEL_DSTOFF_W-1:0] dst_off;
    logic [MEL_JOB_W-1:0]    job;
    logic [MEL_BEATS_W-1:0]  remaining;
    logic                    err;
    logic [1:0]              resp;
  } request_t;

  function automatic logic is_page_dst(input mel_rd_dst_e dst);
    return dst inside {MEL_RD_STATE, MEL_RD_ZNORM, MEL_RD_TOKEN};
  endfunction

  // round-robin pick, starting after the last grant (one-hot)
  function automatic logic [Clients-1:0] rr_pick(input logic [Clients-1:0] want,
                                                 input logic [Clients-1:0] last);
    logic [Clients-1:0] above;
    logic [Clients-1:0] masked;
    above  = ~((last << 1) - 1'b1);
    masked = want & above;
    return (masked != '0) ? (masked & (~masked + 1'b1)) : (want & (~want + 1'b1));
  endfunction

  logic live;
  logic stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  assign stop = ctrl.quiesce || fatal;

  // free lists
  // indices come from a counter until each has been used once, then from a recycle
  // FIFO, because the FIFO storage has no reset to preload
  logic request_alloc;
  request_idx_t request_alloc_idx;
  logic request_available;
  logic [RequestW:0] request_fresh;
  logic request_free;
  request_idx_t request_free_idx;
  logic request_recycled;
  request_idx_t request_recycled_idx;

  logic burst_alloc;
  burst_idx_t burst_alloc_idx;
  logic burst_available;
  logic [BurstW:0] burst_fresh;
  logic burst_free;
  burst_idx_t burst_free_idx;
  logic burst_recycled;
  burst_idx_t burst_recycled_idx;

  /* verilator lint_off PINCONNECTEMPTY */  // a free list never holds more than its depth
  mel_fifo #(
      .T    (request_idx_t),
      .DEPTH(Requests)
  ) u_request_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(request_free),
      .push_ready(),
      .push_data (request_free_idx),
      .pop_valid (request_recycled),
      .pop_ready (request_alloc && request_recycled),
      .pop_data  (request_recycled_idx),
      .count     ()
  );

  mel_fifo #(
      .T    (burst_idx_t),
      .DEPTH(Bursts)
  ) u_burst_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(burst_free),
      .push_ready(),
      .push_data (burst_free_idx),
      .pop_valid (burst_recycled),
      .pop_ready (burst_alloc && burst_recycled),
      .pop_data  (burst_recycled_idx),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign request_available = request_recycled || (request_fresh != (RequestW + 1)'(Requests));
  assign request_alloc_idx = request_recycled ? request_recycled_idx : request_idx_t'(request_fresh);
  assign burst_available = burst_recycled || (burst_fresh != (BurstW + 1)'(Bursts));
  assign burst_alloc_idx = burst_recycled ? burst_recycled_idx : burst_idx_t'(burst_fresh);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_fresh <= '0;
      burst_fresh   <= '0;
    end else begin
      if (request_alloc && !request_recycled) begin
        request_fresh <= request_fresh + 1'b1;
      end
      if (burst_alloc && !burst_recycled) begin
        burst_fresh <= burst_fresh + 1'b1;
      end
    end
  end

  // split state per client
  logic [Clients-1:0] active;
  split_t split[Clients];
  logic [MEL_ADDR_W-1:0] split_addr[Clients];
  burst_beats_t split_beats[Clients];
  logic [Clients-1:0] split_last;
  logic [Clients-1:0] issue_want;
  logic [Clients-1:0] issue_grant;
  logic issue_fire;
  logic issue_room;
  logic ar_push_ready;
  logic [CapW-1:0] capped_inflight;
  logic [TurnW-1:0] copy_passed;
  logic copy_due;
  logic capped_full;
  logic ctrl_rr;
  logic [MEL_AXI_ID_W-1:0] next_id;
  axi_a_t ar_entry;
  burst_t burst_entry;
  split_t issue_split;
  logic [MEL_ADDR_W-1:0] issue_addr;
  burst_beats_t issue_beats;
  logic [Clients-1:0] accept_grant;

  for (genvar c = 0; c < Clients; c++) begin : g_split
    mel_burst_split #(
        .LenW(LenW)
    ) u_split (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (accept_grant[c]),
        .load_addr (req[c].addr),
        .load_beats(req[c].beats),
        .step      (issue_grant[c]),
        .active    (active[c]),
        .addr      (split_addr[c]),
        .beats     (split_beats[c]),
        .last      (split_last[c])
    );
  end

  // burst issue priority: token, then descriptor and context, then fill, then copy
  // a copy that COPY_TURN bursts have passed is due and goes first, and while the cap holds it
  // back only fills wait with it, so that it takes the first capped slot to free
  assign issue_room  = live && !stop && ar_push_ready && burst_available;
  assign copy_due    = active[MEL_RDC_COPY] && copy_passed == CopyTurn;
  assign capped_full = capped_inflight >= FillCap;

  always_comb begin
    issue_want = active & {Clients{issue_room}};
    if (capped_full) begin
      issue_want[MEL_RDC_FILL] = 1'b0;
      issue_want[MEL_RDC_COPY] = 1'b0;
    end
    if (copy_due) begin
      issue_want[MEL_RDC_FILL] = 1'b0;
    end
    issue_grant = '0;
    if (copy_due && issue_want[MEL_RDC_COPY]) begin
      issue_grant[MEL_RDC_COPY] = 1'b1;
    end else if (issue_want[MEL_RDC_TOKEN]) begin
      issue_grant[MEL_RDC_TOKEN] = 1'b1;
    end else if (issue_want[MEL_RDC_DESC] && issue_want[MEL_RDC_CTXE]) begin
      issue_grant[ctrl_rr?MEL_RDC_DESC : MEL_RDC_CTXE] = 1'b1;
    end else if (issue_want[MEL_RDC_DESC]) begin
      issue_grant[MEL_RDC_DESC] = 1'b1;
    end else if (issue_want[MEL_RDC_CTXE]) begin
      issue_grant[MEL_RDC_CTXE] = 1'b1;
    end else if (issue_want[MEL_RDC_FILL]) begin
      issue_grant[MEL_RDC_FILL] = 1'b1;
    end else if (issue_want[MEL_RDC_COPY]) begin
      issue_grant[MEL_RDC_COPY] = 1'b1;
    end
  end

  assign issue_fire  = |issue_grant;
  assign burst_alloc = issue_fire;

  always_comb begin
    issue_split = '0;
    issue_addr  = '0;
    issue_beats = '0;
    for (int unsigned c = 0; c < Clients; c++) begin
      if (issue_grant[c]) begin
        issue_split = split[c];
        issue_addr  = split_addr[c];
        issue_beats = split_beats[c];
      end
    end
  end

  assign ar_entry = '{id: next_id, addr: issue_addr, len: 8'(issue_beats - 1'b1)};

  assign burst_entry = '{
          request: issue_split.request,
          dst: issue_split.dst,
          dst_idx: issue_split.dst_idx,
          offset: issue_split.offset,
          len: len_t'(issue_beats - 1'b1),
          count: '0,
          capped: issue_grant[MEL_RDC_FILL] || issue_grant[MEL_RDC_COPY]
      };

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
  mel_fifo #(
      .T    (axi_a_t),
      .DEPTH(ArDepth)
  ) u_ar (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue_fire),
      .push_ready(ar_push_ready),
      .push_data (ar_entry),
      .pop_valid (ar_valid),
      .pop_ready (ar_ready),
      .pop_data  (ar),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // request acceptance, one per cycle
  logic [Clients-1:0] slot_free;
  logic [Clients-1:0] offer_want;
  logic [Clients-1:0] offer_next;
  logic [Clients-1:0] offer;
  logic [Clients-1:0] offer_last;
  logic [RequestW:0] request_spare;
  logic [RequestW:0] request_spare_next;
  logic accept_fire;
  /* verilator lint_off UNUSEDSIGNAL */  // address and length go to the split state directly
  rd_req_t accept_req;
  /* verilator lint_on UNUSEDSIGNAL */

  // The readies are registers, which keeps the burst issue off every client's ready. One
  // waiting client is picked a cycle ahead, when its split and a request entry will be free by
  // then, and because a waiting client holds its request the pick is always taken.
  assign slot_free = ~accept_grant & (~active | (issue_grant & split_last));
  assign request_spare_next = request_spare - (RequestW + 1)'(accept_fire)
      + (RequestW + 1)'(request_free);
  assign offer_want = req_valid & slot_free & {Clients{!stop && request_spare_next != '0}};
  assign offer_next = rr_pick(offer_want, offer_last);
  assign accept_grant = req_valid & offer;
  assign accept_fire = |accept_grant;
  assign req_ready = offer;
  assign request_alloc = accept_fire;

  always_comb begin
    accept_req = '0;
    for (int unsigned c = 0; c < Clients; c++) begin
      if (accept_grant[c]) begin
        accept_req = req[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer <= '0;
      offer_last <= Clients'(1);
      request_spare <= (RequestW + 1)'(Requests);
      ctrl_rr <= 1'b0;
      copy_passed <= '0;
      next_id <= FirstId;
    end else begin
      offer <= offer_next;
      request_spare <= request_spare_next;
      if (offer_next != '0) begin
        offer_last <= offer_next;
      end
      if (issue_grant[MEL_RDC_DESC] || issue_grant[MEL_RDC_CTXE]) begin
        ctrl_rr <= issue_grant[MEL_RDC_CTXE];
      end
      if (issue_grant[MEL_RDC_COPY]) begin
        copy_passed <= '0;
      end else if (issue_fire && active[MEL_RDC_COPY] && !copy_due) begin
        copy_passed <= copy_passed + 1'b1;
      end
      if (issue_fire) begin
        next_id <= (next_id == LastId) ? FirstId : next_id + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < Clients; c++) begin
      if (accept_grant[c]) begin
        split[c].offset <= req[c].dst_off;
        split[c].request <= request_alloc_idx;
        split[c].dst <= req[c].dst;
        split[c].dst_idx <= req[c].dst_idx;
      end else if (issue_grant[c]) begin
        split[c].offset <= split[c].offset + MEL_DSTOFF_W'(split_beats[c]);
      end
    end
  end

  // request table
  request_t request_table[Requests];

  // r stage
  logic r_take;
  axi_r_t r_beat;
  logic r_fire;
  logic r_pop;
  burst_idx_t r_burst;
  burst_t r_entry;
  logic [Ids-1:0][BurstW-1:0] id_head;
  logic [Ids-1:0][BurstW-1:0] id_tail;
  count_t id_count[Ids];
  burst_idx_t burst_next[Bursts];
  burst_t burst_table[Bursts];
  count_t bursts_inflight;

  assign r_ready  = live;
  assign r_take   = r_valid && r_ready;
  assign progress = r_take;

  // the beat is registered before its id looks up the burst, which keeps the two chained
  // table reads off the input port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_fire <= 1'b0;
    end else begin
      r_fire <= r_take;
    end
  end

  // beat strobe for the performance counter
  assign perf_beat = r_fire;

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_beat <= r;
    end
  end

  assign r_burst = id_head[r_beat.id];
  assign r_entry = burst_table[r_burst];
  assign r_pop = r_fire && r_beat.last;
  assign burst_free = r_pop;
  assign burst_free_idx = r_burst;

  // per-id burst order, kept as linked lists through the burst table
  logic [Ids-1:0] id_push;
  logic [Ids-1:0] id_pop;

  always_comb begin
    for (int unsigned i = 0; i < Ids; i++) begin
      id_push[i] = issue_fire && (next_id == MEL_AXI_ID_W'(i));
      id_pop[i]  = r_pop && (r_beat.id == MEL_AXI_ID_W'(i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_head <= '0;
      id_tail <= '0;
      for (int unsigned i = 0; i < Ids; i++) begin
        id_count[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < Ids; i++) begin
        id_count[i] <= id_count[i] + count_t'(id_push[i]) - count_t'(id_pop[i]);
        if (id_push[i]) begin
          id_tail[i] <= burst_alloc_idx;
        end
        if (id_push[i] && (id_count[i] == '0 || (id_pop[i] && id_count[i] == count_t'(1)))) begin
          id_head[i] <= burst_alloc_idx;
        end else if (id_pop[i]) begin
          id_head[i] <= burst_next[id_head[i]];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire && id_count[next_id] != '0) begin
      burst_next[id_tail[next_id]] <= burst_alloc_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      burst_table[burst_alloc_idx] <= burst_entry;
    end
    if (r_fire && !r_beat.last) begin
      burst_table[r_burst].count <= r_entry.count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_inflight <= '0;
      capped_inflight <= '0;
    end else begin
      bursts_inflight <= bursts_inflight + count_t'(issue_fire) - count_t'(r_pop);
      capped_inflight <= capped_inflight + CapW'(burst_entry.capped && issue_fire)
          - CapW'(r_pop && r_entry.capped);
    end
  end

  // beat bus
  logic tally_valid;
  request_idx_t tally_request;
  logic tally_bad;
  logic [1:0] tally_resp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid  <= 1'b0;
      tally_valid <= 1'b0;
    end else begin
      beat_valid  <= r_fire;
      tally_valid <= r_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      beat.dst <= r_entry.dst;
      beat.dst_idx <= r_entry.dst_idx;
      beat.dst_off <= r_entry.offset + MEL_DSTOFF_W'(r_entry.count);
      beat.err <= r_beat.resp[1];
      beat.data <= r_beat.data;
      tally_request <= r_entry.request;
      tally_bad <= r_beat.resp[1];
      tally_resp <= r_beat.resp;
    end
  end

  // per-request beat tally and done
  request_t tally_entry;
  logic tally_final;

  assign tally_entry = request_table[tally_request];
  assign tally_final = tally_valid && (tally_entry.remaining == MEL_BEATS_W'(1));
  assign request_free = tally_final;
  assign request_free_idx = tally_request;

  always_ff @(posedge clk) begin
    if (accept_fire) begin
      request_table[request_alloc_idx] <= '{
          dst: accept_req.dst,
          dst_idx: accept_req.dst_idx,
          dst_off: accept_req.dst_off,
          job: accept_req.job,
          remaining: accept_req.beats,
          err: 1'b0,
          resp: MEL_RESP_OKAY
      };
    end
    if (tally_valid) begin
      request_table[tally_request].remaining <= tally_entry.remaining - 1'b1;
      if (tally_bad && !tally_entry.err) begin
        request_table[tally_request].err  <= 1'b1;
        request_table[tally_request].resp <= tally_resp;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= tally_final;
    end
  end

  always_ff @(posedge clk) begin
    if (tally_final) begin
      done.dst <= tally_entry.dst;
      done.dst_idx <= tally_entry.dst_idx;
      done.dst_off <= tally_entry.dst_off;
      done.job <= tally_entry.job;
      done.err <= tally_entry.err || tally_bad;
      done.resp <= tally_entry.err ? tally_entry.resp : tally_resp;
    end
  end

  // page reads outstanding
  logic [Pages-1:0][CountW-1:0] page_count;
  logic accept_page;
  logic release_page;
  logic counted_valid;
  logic [MEL_DSTIDX_W-1:0] counted_page;

  assign accept_page  = accept_fire && is_page_dst(accept_req.dst);
  assign release_page = tally_final && is_page_dst(tally_entry.dst);

  // a request reaches its page count one cycle after acceptance, to keep the adders off
  // the grant path, and page_busy covers it in that cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_valid <= 1'b0;
    end else begin
      counted_valid <= accept_page;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_page) begin
      counted_page <= accept_req.dst_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_count <= '0;
    end else begin
      for (int unsigned p = 0; p < Pages; p++) begin
        page_count[p] <= page_count[p]
            + count_t'(counted_valid && counted_page == MEL_DSTIDX_W'(p))
            - count_t'(release_page && tally_entry.dst_idx == MEL_DSTIDX_W'(p));
      end
    end
  end

  always_comb begin
    page_busy = '0;
    for (int unsigned p = 0; p < Pages; p++) begin
      page_busy[p] = page_count[p] != '0 || (counted_valid && counted_page == MEL_DSTIDX_W'(p));
    end
  end

  // requests held back by quiesce or fatal do not count, to keep the response watchdog
  // quiet on a quiesced engine
  assign idle = bursts_inflight == '0 && !tally_valid && (active == '0 || stop);

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  logic [  Bursts-1:0] burst_used;
  logic [Requests-1:0] request_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_used   <= '0;
      request_used <= '0;
    end else begin
      if (burst_alloc) burst_used[burst_alloc_idx] <= 1'b1;
      if (burst_free) burst_used[burst_free_idx] <= 1'b0;
      if (request_alloc) request_used[request_alloc_idx] <= 1'b1;
      if (request_free) request_used[request_free_idx] <= 1'b0;
    end
  end

  for (genvar c = 0; c < Clients; c++) begin : g_client_checks
    rd_req_t client_req;
    rd_req_t stalled_req;
    logic stalled;

    assign client_req = req[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stalled <= 1'b0;
      end else begin
        stalled <= req_valid[c] && !req_ready[c];
      end
    end

    always_ff @(posedge clk) begin
      stalled_req <= client_req;
    end

    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n) stalled |-> req_valid[c] && client_req == stalled_req)
    else $error("mel_rd: client %0d dropped or changed a request", c);

    a_req_shape :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[c] |-> client_req.addr[LineW-1:0] == '0
        && client_req.beats != '0 && client_req.beats <= MEL_BEATS_W'(1024))
    else $error("mel_rd: client %0d request unaligned or of bad length", c);
  end

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ))
  else $error("mel_rd: ar changed while stalled");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> 7'(ar.addr[PageBitsW-1:LineW])
      + 7'(ar.len) < 7'(MEL_MAX_BURST) && ar.len < 8'(MEL_MAX_BURST) && ar.addr[LineW-1:0] == '0)
  else $error("mel_rd: burst crosses 4 KiB");

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar.id >= FirstId)
  else $error("mel_rd: read on a record id");

  a_no_reset_valid :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !ar_valid && req_ready == '0 && !r_ready && !beat_valid && !done_valid)
  else $error("mel_rd: handshake during reset");

  a_burst_cap :
  assert property (@(posedge clk) disable iff (!rst_n) bursts_inflight <= count_t'(Bursts)
      && capped_inflight <= FillCap)
  else $error("mel_rd: too many bursts in flight");

  a_burst_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) burst_alloc |-> !burst_used[burst_alloc_idx])
  else $error("mel_rd: burst entry %0d allocated twice", burst_alloc_idx);

  a_request_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) request_alloc |-> !request_used[request_alloc_idx])
  else $error("mel_rd: request entry %0d allocated twice", request_alloc_idx);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> id_count[r_beat.id] != '0
      && burst_used[r_burst])
  else $error("mel_rd: r beat on id %0d with no burst", r_beat.id);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> r_beat.last == (r_entry.count == r_entry.len))
  else $error("mel_rd: rlast out of place on id %0d", r_beat.id);

  a_tally :
  assert property (@(posedge clk) disable iff (!rst_n) tally_valid |-> request_used[tally_request]
      && tally_entry.remaining != '0)
  else $error("mel_rd: beat for a finished request");

  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      accept_grant
  ) && $onehot0(
      issue_grant
  ))
  else $error("mel_rd: two grants in one cycle");

  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      req_ready
  ) && (req_ready & active) == '0)
  else $error("mel_rd: ready raised for a client whose split is busy");

  a_ready_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0)
  else $error("mel_rd: ready raised for a client with no request waiting");

  a_ready_entry :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready != '0 |-> request_available)
  else $error("mel_rd: ready raised with no request entry free");

  a_request_spare :
  assert property (@(posedge clk) disable iff (!rst_n) request_available == (request_spare != '0))
  else $error("mel_rd: spare request count %0d disagrees with the free list", request_spare);

  a_page_idx :
  assert property (@(posedge clk) disable iff (!rst_n) accept_page |-> 32'(accept_req.dst_idx) < Pages)
  else $error("mel_rd: page index out of range");

  a_page_count :
  assert property (@(posedge clk) disable iff (!rst_n) release_page |-> page_count[tally_entry.dst_idx[MEL_PAGE_W-1:0]] != '0)
  else $error("mel_rd: page count underflow");

  a_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !issue_fire)
  else $error("mel_rd: issue while stopped");

  a_quiesce_ready :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> req_ready == '0)
  else $error("mel_rd: ready raised after a stop");

  a_copy_turn :
  assert property (@(posedge clk) disable iff (!rst_n) copy_due && issue_fire |-> issue_grant[MEL_RDC_COPY]
      || (capped_full && !issue_grant[MEL_RDC_FILL]))
  else $error("mel_rd: burst issued past a copy that was due");

  a_copy_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid[MEL_RDC_COPY] |-> req[MEL_RDC_COPY].dst == MEL_RD_COPY
      && req[MEL_RDC_COPY].beats <= MEL_BEATS_W'(MEL_MAX_BURST)
      && 32'(req[MEL_RDC_COPY].addr[PageBitsW-1:LineW]) + 32'(req[MEL_RDC_COPY].beats) <= MEL_MAX_BURST)
  else $error("mel_rd: copy request longer than one burst");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
