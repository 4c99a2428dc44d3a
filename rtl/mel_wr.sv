module mel_wr
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type wr_req_t = mel_wr_req_t,
    parameter type wr_data_t = mel_wr_data_t,
    parameter type wr_bevt_t = mel_wr_bevt_t,
    parameter type axi_a_t = mel_axi_a_t,
    parameter type axi_w_t = mel_axi_w_t,
    parameter type axi_b_t = mel_axi_b_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only quiesce is used here
    input  mel_ctrl_t                      ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           fatal,
    // clients: spill, z spill, output, table entry, record, copy
    input  logic      [MEL_WR_CLIENTS-1:0] req_valid,
    output logic      [MEL_WR_CLIENTS-1:0] req_ready,
    input  wr_req_t                        req            [MEL_WR_CLIENTS],
    input  logic      [MEL_WR_CLIENTS-1:0] data_valid,
    output logic      [MEL_WR_CLIENTS-1:0] data_ready,
    input  wr_data_t                       data           [MEL_WR_CLIENTS],
    // responses and per-job tracking
    output logic                           bevt_valid,
    output wr_bevt_t                       bevt,
    output logic      [              31:0] job_busy,
    input  logic                           job_clear_valid,
    input  logic      [     MEL_JOB_W-1:0] job_clear_job,
    output logic                           idle,
    output logic                           progress,
    output logic                           perf_beat,
    // axi write channels
    output logic                           aw_valid,
    input  logic                           aw_ready,
    output axi_a_t                         aw,
    output logic                           w_valid,
    input  logic                           w_ready,
    output axi_w_t                         w,
    input  logic                           b_valid,
    output logic                           b_ready,
    input  axi_b_t                         b
);

  localparam int unsigned Clients = MEL_WR_CLIENTS;
  localparam int unsigned Ids = MEL_AXI_IDS;
  localparam int unsigned Jobs = CFG.num_jobs;
  localparam int unsigned IdDepth = 4;
  localparam int unsigned AwDepth = 4;
  localparam int unsigned WqDepth = 4;
  localparam int unsigned WoutDepth = 2;
  localparam int unsigned LenW = $clog2(MEL_MAX_BURST);
  localparam int unsigned LineW = $clog2(MEL_AXI_DATA_W / 8);
  localparam int unsigned PageBitsW = 12;
  localparam int unsigned RequestBeats = 2 ** (MEL_BEATS_W - 1);
  localparam int unsigned RequestBursts = RequestBeats / MEL_MAX_BURST + 1;
  localparam int unsigned BurstCountW = $clog2(RequestBursts + 1);
  // A job count holds at most a request in every split, a full track queue on every id and
  // the response reported in the cycle before, however many writes the job makes.
  localparam int unsigned JobBursts = Clients * RequestBursts + Ids * IdDepth + 1;
  localparam int unsigned JobCountW = $clog2(JobBursts + 1);
  localparam int unsigned OutstandingW = $clog2(Ids * IdDepth + 1);
  localparam int unsigned JobIdxW = $clog2(Jobs);
  localparam logic [2:0] CopyTurn = 3'd7;

  // ids 0 to 3 carry the completion records of each ring
  localparam logic [MEL_AXI_ID_W-1:0] FirstId = MEL_AXI_ID_W'(MEL_NUM_CQ);
  localparam logic [MEL_AXI_ID_W-1:0] LastId = MEL_AXI_ID_W'(Ids - 1);

  typedef logic [LenW-1:0] len_t;
  typedef logic [LenW:0] burst_beats_t;
  typedef logic [BurstCountW-1:0] burst_count_t;
  typedef logic [JobCountW-1:0] job_count_t;

  typedef struct packed {
    logic [MEL_JOB_W-1:0] job;
    logic [1:0]           cq;
  } split_t;

  typedef struct packed {
    axi_a_t      a;
    mel_wr_src_e src;
  } aw_entry_t;

  typedef struct packed {
    mel_wr_src_e src;
    len_t        len;
  } w_entry_t;

  typedef struct packed {
    mel_wr_src_e          src;
    logic [MEL_JOB_W-1:0] job;
    logic [1:0]           cq;
    logic                 last;
  } track_t;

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

  // split state per client
  logic [Clients-1:0] active;
  split_t split[Clients];
  logic [MEL_ADDR_W-1:0] split_addr[Clients];
  burst_beats_t split_beats[Clients];
  logic [Clients-1:0] split_last;
  logic [Clients-1:0] issue_want;
  logic [Clients-1:0] issue_grant;
  logic [2:0] bulk_last;
  logic [2:0] copy_passed;
  logic copy_due;
  logic issue_fire;
  logic aw_push_ready;
  logic [Ids-1:0] id_push_ready;
  logic [MEL_AXI_ID_W-1:0] next_id;
  logic [MEL_AXI_ID_W-1:0] issue_id;
  split_t issue_split;
  logic [MEL_ADDR_W-1:0] issue_addr;
  burst_beats_t issue_beats;
  mel_wr_src_e issue_src;
  logic [Clients-1:0] accept_grant;

  for (genvar c = 0; c < Clients; c++) begin : g_split
    logic [MEL_AXI_ID_W-1:0] target_id;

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

    assign target_id = (c == MEL_WR_REC) ? MEL_AXI_ID_W'(split[c].cq) : next_id;
    assign issue_want[c] = live && active[c] && aw_push_ready && id_push_ready[target_id];
  end

  // records and table writes first, then round-robin among the bulk writers, then copy
  // a copy that seven bursts have passed is due and only records may pass it, because they
  // alone do not take the next id whose full track queue can hold the copy back
  assign copy_due = active[MEL_WR_COPY] && copy_passed == CopyTurn;

  always_comb begin
    logic [2:0] bulk;
    logic [2:0] above;
    logic [2:0] masked;
    logic [2:0] pick;
    bulk = {issue_want[MEL_WR_OUT], issue_want[MEL_WR_ZSPILL], issue_want[MEL_WR_SPILL]};
    above = ~((bulk_last << 1) - 3'd1);
    masked = bulk & above;
    pick = (masked != '0) ? (masked & (~masked + 3'd1)) : (bulk & (~bulk + 3'd1));
    issue_grant = '0;
    if (copy_due) begin
      issue_grant[MEL_WR_COPY] = issue_want[MEL_WR_COPY];
      issue_grant[MEL_WR_REC]  = issue_want[MEL_WR_REC] && !issue_want[MEL_WR_COPY];
    end else if (issue_want[MEL_WR_REC]) begin
      issue_grant[MEL_WR_REC] = 1'b1;
    end else if (issue_want[MEL_WR_TABLE]) begin
      issue_grant[MEL_WR_TABLE] = 1'b1;
    end else if (bulk != '0) begin
      issue_grant[MEL_WR_SPILL]  = pick[0];
      issue_grant[MEL_WR_ZSPILL] = pick[1];
      issue_grant[MEL_WR_OUT]    = pick[2];
    end else begin
      issue_grant[MEL_WR_COPY] = issue_want[MEL_WR_COPY];
    end
  end

  assign issue_fire = |issue_grant;

  always_comb begin
    issue_split = '0;
    issue_addr  = '0;
    issue_beats = '0;
    issue_src   = MEL_WR_SPILL;
    for (int unsigned c = 0; c < Clients; c++) begin
      if (issue_grant[c]) begin
        issue_split = split[c];
        issue_addr  = split_addr[c];
        issue_beats = split_beats[c];
        issue_src   = mel_wr_src_e'(c);
      end
    end
  end

  assign issue_id = (issue_src == MEL_WR_REC) ? MEL_AXI_ID_W'(issue_split.cq) : next_id;

  // request acceptance, one per cycle
  logic [Clients-1:0] slot_free;
  logic [Clients-1:0] offer_want;
  logic [Clients-1:0] offer_next;
  logic [Clients-1:0] offer;
  logic [Clients-1:0] offer_last;
  logic accept_fire;
  burst_count_t client_bursts[Clients];
  logic counted_valid;
  logic [MEL_JOB_W-1:0] counted_job;
  burst_count_t counted_bursts;

  // The readies are registers, which keeps the burst issue and the queue state off every
  // client's ready. One waiting client is picked a cycle ahead, when its split will be free by
  // then, and because a waiting client holds its request the pick is always taken.
  assign slot_free = ~accept_grant & (~active | (issue_grant & split_last));
  assign offer_want = req_valid & slot_free & {Clients{!stop}};
  assign offer_next = rr_pick(offer_want, offer_last);
  assign accept_grant = req_valid & offer;
  assign accept_fire = |accept_grant;
  assign req_ready = offer;

  // bursts of a request: 4 KiB pages touched
  for (genvar c = 0; c < Clients; c++) begin : g_bursts
    /* verilator lint_off UNUSEDSIGNAL */  // only the page number of the last beat counts
    logic [MEL_BEATS_W:0] last_beat;
    /* verilator lint_on UNUSEDSIGNAL */
    assign last_beat = (MEL_BEATS_W + 1)'(req[c].addr[PageBitsW-1:LineW]) +
        (MEL_BEATS_W + 1)'(req[c].beats) - 1'b1;
    assign client_bursts[c] = BurstCountW'(last_beat[MEL_BEATS_W:PageBitsW-LineW]) + 1'b1;
  end

  // the bursts of a request reach its job count one cycle after acceptance, to keep the
  // adders off the grant path, and job_busy covers the request in that cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_valid <= 1'b0;
    end else begin
      counted_valid <= accept_fire;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < Clients; c++) begin
      if (accept_grant[c]) begin
        counted_job <= req[c].job;
        counted_bursts <= client_bursts[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer <= '0;
      offer_last <= Clients'(1);
      bulk_last <= 3'd1;
      copy_passed <= '0;
      next_id <= FirstId;
    end else begin
      offer <= offer_next;
      if (offer_next != '0) begin
        offer_last <= offer_next;
      end
      if (|issue_grant[2:0]) begin
        bulk_last <= issue_grant[2:0];
      end
      if (issue_grant[MEL_WR_COPY]) begin
        copy_passed <= '0;
      end else if (issue_fire && active[MEL_WR_COPY] && !copy_due) begin
        copy_passed <= copy_passed + 1'b1;
      end
      if (issue_fire && issue_src != MEL_WR_REC) begin
        next_id <= (next_id == LastId) ? FirstId : next_id + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < Clients; c++) begin
      if (accept_grant[c]) begin
        split[c].job <= req[c].job;
        split[c].cq  <= req[c].cq;
      end
    end
  end

  // aw queue
  aw_entry_t aw_entry;
  aw_entry_t aw_head;
  logic aw_pending;
  logic wq_push_ready;
  logic aw_fire;

  assign aw_entry = '{
          a: '{id: issue_id, addr: issue_addr, len: 8'(issue_beats - 1'b1)},
          src: issue_src
      };

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
  mel_fifo #(
      .T    (aw_entry_t),
      .DEPTH(AwDepth)
  ) u_aw (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue_fire),
      .push_ready(aw_push_ready),
      .push_data (aw_entry),
      .pop_valid (aw_pending),
      .pop_ready (aw_fire),
      .pop_data  (aw_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // a burst enters the W queue only after its AW is accepted, so W cannot run ahead of AW
  assign aw_valid = aw_pending && wq_push_ready;
  assign aw = aw_head.a;
  assign aw_fire = aw_valid && aw_ready;

  // w streaming from the owning client
  w_entry_t wq_head;
  logic wq_valid;
  logic wq_pop;
  logic wout_push_ready;
  logic w_take;
  len_t w_count;
  logic w_last;
  axi_w_t w_beat;
  wr_data_t w_source;

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
  mel_fifo #(
      .T    (w_entry_t),
      .DEPTH(WqDepth)
  ) u_wq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire),
      .push_ready(wq_push_ready),
      .push_data ('{src: aw_head.src, len: len_t'(aw_head.a.len)}),
      .pop_valid (wq_valid),
      .pop_ready (wq_pop),
      .pop_data  (wq_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    w_source = '0;
    for (int unsigned c = 0; c < Clients; c++) begin
      if (wq_head.src == mel_wr_src_e'(c)) begin
        w_source = data[c];
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      data_ready[c] = wq_valid && wout_push_ready && (wq_head.src == mel_wr_src_e'(c));
    end
  end

  assign w_take = |(data_valid & data_ready);
  assign w_last = w_count == wq_head.len;
  assign wq_pop = w_take && w_last;
  assign w_beat = '{data: w_source.data, strb: w_source.strb, last: w_last};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_count <= '0;
    end else if (w_take) begin
      w_count <= w_last ? '0 : w_count + 1'b1;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
  mel_fifo #(
      .T    (axi_w_t),
      .DEPTH(WoutDepth)
  ) u_wout (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_take),
      .push_ready(wout_push_ready),
      .push_data (w_beat),
      .pop_valid (w_valid),
      .pop_ready (w_ready),
      .pop_data  (w),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // beat strobe for the performance counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_beat <= 1'b0;
    end else begin
      perf_beat <= w_valid && w_ready;
    end
  end

  // b tracking, in order per id
  track_t issue_track;
  track_t id_head[Ids];
  logic [Ids-1:0] id_pending;
  logic b_fire;
  track_t b_track;
  logic [OutstandingW-1:0] outstanding;

  assign issue_track = '{
          src: issue_src,
          job: issue_split.job,
          cq: issue_split.cq,
          last: |(split_last & issue_grant)
      };

  for (genvar i = 0; i < Ids; i++) begin : g_id
    /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
    mel_fifo #(
        .T    (track_t),
        .DEPTH(IdDepth)
    ) u_track (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(issue_fire && issue_id == MEL_AXI_ID_W'(i)),
        .push_ready(id_push_ready[i]),
        .push_data (issue_track),
        .pop_valid (id_pending[i]),
        .pop_ready (b_fire && b.id == MEL_AXI_ID_W'(i)),
        .pop_data  (id_head[i]),
        .count     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  assign b_ready  = live;
  assign b_fire   = b_valid && b_ready;
  assign b_track  = id_head[b.id];
  assign progress = b_fire || (w_valid && w_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bevt_valid  <= 1'b0;
      outstanding <= '0;
    end else begin
      bevt_valid  <= b_fire;
      outstanding <= outstanding + OutstandingW'(issue_fire) - OutstandingW'(b_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      bevt.src  <= b_track.src;
      bevt.job  <= b_track.job;
      bevt.cq   <= b_track.cq;
      bevt.last <= b_track.last;
      bevt.err  <= b.resp[1];
      bevt.resp <= b.resp;
    end
  end

  // bursts per job, counted from acceptance
  // the count drops in the cycle after bevt, so a unit that registers bevt has taken the
  // error before job_busy falls
  job_count_t job_count[Jobs];
  job_count_t job_next [Jobs];

  always_comb begin
    for (int unsigned j = 0; j < Jobs; j++) begin
      job_next[j] = (job_clear_valid && job_clear_job == MEL_JOB_W'(j)) ? '0 : job_count[j];
      if (counted_valid && counted_job == MEL_JOB_W'(j)) begin
        job_next[j] = job_next[j] + job_count_t'(counted_bursts);
      end
      if (bevt_valid && bevt.job == MEL_JOB_W'(j)) begin
        job_next[j] = job_next[j] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned j = 0; j < Jobs; j++) begin
        job_count[j] <= '0;
      end
    end else begin
      for (int unsigned j = 0; j < Jobs; j++) begin
        job_count[j] <= job_next[j];
      end
    end
  end

  always_comb begin
    job_busy = '0;
    for (int unsigned j = 0; j < Jobs; j++) begin
      job_busy[j] = job_count[j] != '0 || (counted_valid && counted_job == MEL_JOB_W'(j));
    end
  end

  assign idle = active == '0 && outstanding == '0 && !bevt_valid;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  logic [MEL_WR_CLIENTS-1:0][31:0] data_owed;
  logic [31:0] w_bursts_open;

  for (genvar c = 0; c < Clients; c++) begin : g_client_checks
    wr_req_t  client_req;
    wr_data_t client_data;
    assign client_req  = req[c];
    assign client_data = data[c];

    wr_req_t stalled_req;
    wr_data_t stalled_data;
    logic req_stalled;
    logic data_stalled;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_stalled  <= 1'b0;
        data_stalled <= 1'b0;
      end else begin
        req_stalled  <= req_valid[c] && !req_ready[c];
        data_stalled <= data_valid[c] && !data_ready[c];
      end
    end

    always_ff @(posedge clk) begin
      stalled_req  <= client_req;
      stalled_data <= client_data;
    end

    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n) req_stalled |-> req_valid[c] && client_req == stalled_req)
    else $error("mel_wr: client %0d dropped or changed a request", c);

    a_data_held :
    assert property (@(posedge clk) disable iff (!rst_n) data_stalled |-> data_valid[c]
        && client_data == stalled_data)
    else $error("mel_wr: client %0d dropped or changed a data beat", c);

    a_req_shape :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[c] |-> client_req.addr[LineW-1:0] == '0
        && client_req.beats != '0 && client_req.beats <= MEL_BEATS_W'(RequestBeats)
        && 32'(client_req.job) < Jobs)
    else $error("mel_wr: client %0d request unaligned, of bad length or job", c);

    // data taken never runs past the accepted beats
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_owed[c] <= '0;
      end else begin
        data_owed[c] <= data_owed[c] + (req_ready[c] && req_valid[c] ? 32'(client_req.beats) : 32'd0)
            - 32'(data_valid[c] && data_ready[c]);
      end
    end

    a_data_owed :
    assert property (@(posedge clk) disable iff (!rst_n) data_valid[c] && data_ready[c] |-> data_owed[c] != '0)
    else $error("mel_wr: client %0d data beat taken with no request", c);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_bursts_open <= '0;
    end else begin
      w_bursts_open <= w_bursts_open + 32'(aw_fire) - 32'(w_valid && w_ready && w.last);
    end
  end

  // output beats may enable whole words only, records their own 16 bytes, the rest every byte
  logic strobe_words;

  always_comb begin
    strobe_words = 1'b1;
    for (int word = 0; word < MEL_AXI_STRB_W / 4; word++) begin
      strobe_words &= w_beat.strb[4*word+:4] == 4'h0 || w_beat.strb[4*word+:4] == 4'hF;
    end
  end

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> w_beat.strb != '0 &&
      (wq_head.src == MEL_WR_REC || (wq_head.src == MEL_WR_OUT ? strobe_words : w_beat.strb == '1)))
  else $error("mel_wr: source %0d beat with strobes %h", wq_head.src, w_beat.strb);

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_bursts_open != '0)
  else $error("mel_wr: w beat ahead of its aw");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid && !aw_ready |=> aw_valid && $stable(
      aw
  ))
  else $error("mel_wr: aw changed while stalled");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w
  ))
  else $error("mel_wr: w changed while stalled");

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> 7'(aw.addr[PageBitsW-1:LineW])
      + 7'(aw.len) < 7'(MEL_MAX_BURST) && aw.len < 8'(MEL_MAX_BURST) && aw.addr[LineW-1:0] == '0)
  else $error("mel_wr: burst crosses 4 KiB");

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> (aw_head.src == MEL_WR_REC) == (aw.id < FirstId))
  else $error("mel_wr: id %0d used by source %0d", aw.id, aw_head.src);

  a_no_reset_valid :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !aw_valid && !w_valid && req_ready == '0 && data_ready == '0 && !b_ready && !bevt_valid)
  else $error("mel_wr: handshake during reset");

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> id_pending[b.id])
  else $error("mel_wr: b on id %0d with no burst", b.id);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      accept_grant
  ) && $onehot0(
      issue_grant
  ))
  else $error("mel_wr: two grants in one cycle");

  a_job_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_clear_valid |-> 32'(job_clear_job) < Jobs
      && !job_busy[job_clear_job])
  else $error("mel_wr: job %0d cleared with writes outstanding", job_clear_job);

  a_job_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) bevt_valid |-> job_count[JobIdxW'(bevt.job)] != '0)
  else $error("mel_wr: b response for job %0d with nothing outstanding", bevt.job);

  a_ready_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready))
  else $error("mel_wr: ready raised for two clients");

  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & active) == '0)
  else $error("mel_wr: ready raised for a client whose split is busy");

  a_ready_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0)
  else $error("mel_wr: ready raised for a client with no request waiting");

  a_quiesce_ready :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> req_ready == '0)
  else $error("mel_wr: ready raised after a stop");

  a_copy_turn :
  assert property (@(posedge clk) disable iff (!rst_n) copy_due && issue_fire |-> issue_grant[MEL_WR_COPY]
      || (issue_grant[MEL_WR_REC] && !issue_want[MEL_WR_COPY]))
  else $error("mel_wr: burst issued past a copy that was due");

  a_copy_held_alone :
  assert property (@(posedge clk) disable iff (!rst_n) copy_due && !issue_want[MEL_WR_COPY]
      |-> issue_fire == |issue_want)
  else $error("mel_wr: a due copy that could not issue held back another burst");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
