module tb_wr;

  import mel_pkg::*;

  localparam int unsigned Clients = MEL_WR_CLIENTS;
  localparam int unsigned Jobs = mel_pkg::MEL_CFG_DEFAULT.num_jobs;
  localparam int unsigned StallLimit = 20000;
  localparam int WritePipeline = 4;
  localparam int CopyTurn = 8;
  localparam int AwQueue = 4;
  localparam int WqDepth = 4;
  localparam int CopyBeatsHeld = 128;
  localparam int IdDepth = 4;
  localparam int FirstWriteId = 4;
  localparam int WriteIds = 12;
  localparam int CopyWait = 64;
  localparam int RecordsPast = 8;

  typedef struct {
    int serial;
    int client;
    logic [63:0] addr;
    int beats;
    int job;
    int cq;
    int accept_cycle;
    int written;
  } request_rec_t;

  typedef struct {
    logic [63:0] addr;
    int len;
    int beat;
    int client;
    int serial;
    bit last;
    int id;
    int aw_cycle;
    int ready_cycle;
  } mem_burst_t;

  typedef struct {
    mel_wr_src_e src;
    int job;
    int cq;
    bit last;
    logic [1:0] resp;
  } bevt_rec_t;

  // test settings
  string mode;
  int unsigned seed;
  int run_cycles;
  bit inject_errors;
  bit do_resets;
  bit do_quiesce;
  int aw_stall_pct;
  int w_stall_pct;
  int data_gap_pct;
  int max_latency;
  int client_rate_pct[Clients];

  // clock, reset, watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int cycle = 0;
  int since_reset = 0;
  int errors = 0;
  int last_activity = 0;
  bit generating = 1'b1;

  always #5 clk = ~clk;

  // dut
  mel_ctrl_t ctrl;
  logic fatal;
  logic [Clients-1:0] req_valid;
  logic [Clients-1:0] req_ready;
  mel_wr_req_t req[Clients];
  logic [Clients-1:0] data_valid;
  logic [Clients-1:0] data_ready;
  mel_wr_data_t data[Clients];
  logic bevt_valid;
  mel_wr_bevt_t bevt;
  logic [31:0] job_busy;
  logic job_clear_valid;
  logic [MEL_JOB_W-1:0] job_clear_job;
  logic idle;
  logic progress;
  logic perf_beat;
  logic aw_valid;
  logic aw_ready;
  mel_axi_a_t aw;
  logic w_valid;
  logic w_ready;
  mel_axi_w_t w;
  logic b_valid;
  logic b_ready;
  mel_axi_b_t b;

  mel_wr dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .fatal          (fatal),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req            (req),
      .data_valid     (data_valid),
      .data_ready     (data_ready),
      .data           (data),
      .bevt_valid     (bevt_valid),
      .bevt           (bevt),
      .job_busy       (job_busy),
      .job_clear_valid(job_clear_valid),
      .job_clear_job  (job_clear_job),
      .idle           (idle),
      .progress       (progress),
      .perf_beat      (perf_beat),
      .aw_valid       (aw_valid),
      .aw_ready       (aw_ready),
      .aw             (aw),
      .w_valid        (w_valid),
      .w_ready        (w_ready),
      .w              (w),
      .b_valid        (b_valid),
      .b_ready        (b_ready),
      .b              (b)
  );

  // deterministic random source, the same in every simulator
  logic [63:0] prng_state;

  function automatic int unsigned rand_below(int unsigned limit);
    prng_state ^= prng_state << 13;
    prng_state ^= prng_state >> 7;
    prng_state ^= prng_state << 17;
    return (limit == 0) ? 0 : int'(prng_state[47:16] % limit);
  endfunction

  function automatic bit chance(int pct);
    return rand_below(100) < pct;
  endfunction

  function automatic mel_beat_t beat_data(logic [63:0] addr);
    mel_beat_t value;
    for (int i = 0; i < 8; i++) begin
      value[64*i+:64] = (addr + 64'(i)) * 64'hC2B2_AE3D_27D4_EB4F ^ 64'(i << 48);
    end
    return value;
  endfunction

  // output beats of the strobe mode enable a hashed set of whole words, as scale beats do
  function automatic mel_strb_t beat_strb(int client, logic [63:0] addr);
    logic [63:0] hash;
    logic [15:0] words;
    mel_strb_t strobes;
    if (client == MEL_WR_OUT && mode == "strobe") begin
      hash  = (addr >> 6) * 64'h9E37_79B9_7F4A_7C15;
      words = hash[47:32];
      if (hash[60:59] == 2'd0) words = 16'hFFFF;
      if (words == '0) words = 16'h0001 << hash[3:0];
      for (int w = 0; w < 16; w++) strobes[4*w+:4] = {4{words[w]}};
      return strobes;
    end
    if (client != MEL_WR_REC) return '1;
    return mel_strb_t'(64'hFFFF) << (16 * int'(addr[9:8]));
  endfunction

  function automatic logic [1:0] burst_resp(logic [63:0] addr);
    logic [63:0] hash;
    if (!inject_errors) return MEL_RESP_OKAY;
    hash = (addr >> 6) * 64'h2545_F491_4F6C_DD1D;
    case (hash[63:56] % 8'd23)
      8'd0: return MEL_RESP_SLVERR;
      8'd1: return MEL_RESP_DECERR;
      default: return MEL_RESP_OKAY;
    endcase
  endfunction

  // bursts a request splits into, counted beat by beat
  function automatic int burst_count(logic [63:0] addr, int beats);
    int count;
    count = 1;
    for (int b = 1; b < beats; b++) begin
      if (((addr >> 6) + 64'(b)) % 64 == 0) count++;
    end
    return count;
  endfunction

  // scoreboard
  request_rec_t requests[int];
  bit open_requests[int];
  int aw_order[Clients][$];
  logic [63:0] aw_next_addr[Clients];
  int aw_left[Clients];
  int next_serial = 0;
  int job_model[Jobs];
  int drive_serial[Clients];
  int directed_beats[Clients][$];
  int directed_cq[Clients][$];
  logic [63:0] data_queue[Clients][$];
  int owed_beats = 0;

  // memory model
  mem_burst_t w_expect[$];
  mem_burst_t b_queue[16][$];
  bevt_rec_t bevt_expect[$];
  int b_id_driven;
  bit b_fire_q = 1'b0;
  bit w_fire_q = 1'b0;
  bit kick = 1'b0;
  bit kick_held = 1'b0;
  bit stopped_before = 1'b0;
  bit req_held[Clients];
  bit hold_b = 1'b0;
  int b_release[16];
  bit aw_hold = 1'b0;
  bit data_hold[Clients];

  // write ids in use, as the memory sees them
  int id_open[16];
  int id_full_cycle = -1000;
  int aw_cycle[$];
  int client_aw[Clients];
  int aw_clients[$];
  int client_accepted[Clients];
  int next_write_id = FirstWriteId;
  int first_write_aw = -1;

  // statistics
  int stat_requests = 0;
  int stat_bursts = 0;
  int stat_beats = 0;
  int stat_bad = 0;
  int stat_resets = 0;
  int stat_clears = 0;
  int stat_window_cycles = 0;
  int stat_window_gaps = 0;
  int stat_copy_aw = 0;
  int stat_copy_window_aw = 0;
  int stat_copy_run = 0;
  int stat_copy_worst_run = 0;
  int stat_copy_record_pass = 0;
  int stat_copy_bevt = 0;
  int stat_copy_bad = 0;
  int stat_partial_beats = 0;
  int stat_partial_burst_beats = 0;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic void clear_model();
    requests.delete();
    open_requests.delete();
    for (int c = 0; c < Clients; c++) begin
      aw_order[c].delete();
      aw_left[c] = 0;
      data_queue[c].delete();
    end
    for (int j = 0; j < Jobs; j++) job_model[j] = 0;
    for (int i = 0; i < 16; i++) begin
      b_queue[i].delete();
      id_open[i] = 0;
    end
    aw_cycle.delete();
    w_expect.delete();
    bevt_expect.delete();
    b_fire_q = 1'b0;
    w_fire_q = 1'b0;
    owed_beats = 0;
    stat_copy_run = 0;
  endfunction

  function automatic mel_wr_req_t make_request(int c, output int serial, input int forced_beats = 0,
                                               input int forced_cq = -1);
    request_rec_t rec;
    mel_wr_req_t made;
    int beats;
    int line;
    case (c)
      MEL_WR_SPILL:
      beats = (mode == "throughput" || chance(50)) ? 256 * (1 + rand_below(4)) :
          1 + rand_below(130);
      MEL_WR_ZSPILL: beats = chance(50) ? 8 : 4;
      MEL_WR_OUT:
      beats = (mode == "strobe") ? (chance(60) ? 1 : 1 + rand_below(4)) : (chance(50) ? 4 : 2);
      MEL_WR_COPY: beats = chance(70) ? 64 : 1 + rand_below(64);
      default: beats = 1;
    endcase
    line = chance(50) ? 64 - rand_below(8) - 1 : rand_below(64);
    if (c == MEL_WR_SPILL && chance(50)) line = 0;
    // a copy write is one burst, from one half of the copy buffer
    if (c == MEL_WR_COPY) line = rand_below(64 - beats + 1);
    if (forced_beats != 0) begin
      beats = forced_beats;
      line  = 0;
    end
    rec.serial = next_serial++;
    rec.client = c;
    rec.addr = (64'(c) << 40) | (64'(rand_below(1 << 20)) << 12) | (64'(line) << 6);
    rec.beats = beats;
    rec.job = rand_below(Jobs);
    rec.cq = rand_below(4);
    if (forced_cq >= 0) rec.cq = forced_cq;
    rec.accept_cycle = -1;
    rec.written = 0;
    requests[rec.serial] = rec;
    made.addr = rec.addr;
    made.beats = MEL_BEATS_W'(beats);
    made.job = MEL_JOB_W'(rec.job);
    made.cq = 2'(rec.cq);
    for (int b = 0; b < beats; b++) data_queue[c].push_back(rec.addr + 64'(b) * 64);
    serial = rec.serial;
    return made;
  endfunction

  // outputs are taken before each rising edge, so the testbench never
  // reads a value the design has just updated in the same time step.
  logic [Clients-1:0] s_req_ready;
  logic [Clients-1:0] s_data_ready;
  logic s_aw_valid;
  mel_axi_a_t s_aw;
  logic s_w_valid;
  mel_axi_w_t s_w;
  logic s_perf_beat;
  logic s_b_ready;
  logic s_bevt_valid;
  mel_wr_bevt_t s_bevt;

  always @(negedge clk) begin
    s_req_ready = req_ready;
    s_data_ready = data_ready;
    s_aw_valid = aw_valid;
    s_aw = aw;
    s_w_valid = w_valid;
    s_w = w;
    s_perf_beat = perf_beat;
    s_b_ready = b_ready;
    s_bevt_valid = bevt_valid;
    s_bevt = bevt;
  end

  // settings and first reset
  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    prng_state = 64'h0FED_CBA9_8765_4321 ^ (64'(seed) * 64'h9E37_79B9_7F4A_7C15);
    run_cycles = 40000;
    inject_errors = 1'b1;
    do_resets = 1'b1;
    do_quiesce = 1'b1;
    aw_stall_pct = 30;
    w_stall_pct = 25;
    data_gap_pct = 20;
    max_latency = 80;
    client_rate_pct = '{3, 5, 10, 5, 10, 3};
    if (mode == "throughput") begin
      run_cycles = 12000;
      inject_errors = 1'b0;
      do_resets = 1'b0;
      do_quiesce = 1'b0;
      aw_stall_pct = 0;
      w_stall_pct = 0;
      data_gap_pct = 0;
      max_latency = 20;
      client_rate_pct = '{100, 100, 100, 30, 30, 0};
    end else if (mode == "copy") begin
      // the other writers always have a request waiting, so only the one-in-eight rule lets
      // a copy burst through
      run_cycles = 30000;
      inject_errors = 1'b1;
      do_resets = 1'b0;
      do_quiesce = 1'b0;
      aw_stall_pct = 0;
      w_stall_pct = 0;
      data_gap_pct = 0;
      max_latency = 40;
      client_rate_pct = '{100, 100, 100, 30, 30, 100};
    end else if (mode == "strobe") begin
      client_rate_pct = '{3, 5, 30, 5, 10, 3};
    end else if (mode == "copy_id" || mode == "copy_held") begin
      // directed requests first, then random traffic
      run_cycles = 15000;
      inject_errors = 1'b0;
      do_resets = 1'b0;
      do_quiesce = 1'b0;
      aw_stall_pct = 0;
      w_stall_pct = 0;
      data_gap_pct = 0;
      max_latency = 8;
      client_rate_pct = '{0, 0, 0, 0, 0, 0};
    end
    ctrl = '0;
    fatal = 1'b0;
    job_clear_valid = 1'b0;
    job_clear_job = '0;
    clear_model();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  // clients: requests, data and job clears
  always @(posedge clk) begin
    cycle <= cycle + 1;
    since_reset <= rst_n ? since_reset + 1 : 0;
    stopped_before <= ctrl.quiesce || fatal;
    if (!rst_n) begin
      req_held = '{default: 1'b0};
      data_valid <= '0;
      job_clear_valid <= 1'b0;
      if (!kick_held) req_valid <= '0;
      // a request waits at the first cycle out of reset
      if (kick && !kick_held) begin
        int serial;
        req[MEL_WR_REC] <= make_request(MEL_WR_REC, serial);
        req_valid[MEL_WR_REC] <= 1'b1;
        drive_serial[MEL_WR_REC] = serial;
        kick = 1'b0;
        kick_held = 1'b1;
      end
    end else begin
      kick_held = 1'b0;
      if (!$onehot0(s_req_ready)) fail($sformatf("ready raised for clients %b", s_req_ready));
      for (int c = 0; c < Clients; c++) begin
        // the readies are registers, so a ready goes only to a request that waited a cycle
        if (s_req_ready[c] && !(req_valid[c] && req_held[c]))
          fail($sformatf("ready for client %0d whose request did not wait a cycle", c));
        req_held[c] = req_valid[c] && !s_req_ready[c];
        if (req_valid[c] && s_req_ready[c]) begin
          request_rec_t rec;
          // a ready raised before the stop may still be taken in its first cycle
          if (stopped_before) fail($sformatf("client %0d accepted after a stop", c));
          rec = requests[drive_serial[c]];
          requests[drive_serial[c]].accept_cycle = cycle;
          open_requests[drive_serial[c]] = 1'b1;
          client_accepted[c]++;
          aw_order[c].push_back(rec.serial);
          job_model[rec.job] += burst_count(rec.addr, rec.beats);
          owed_beats += rec.beats;
          req_valid[c] <= 1'b0;
        end
        if (!(req_valid[c] && !s_req_ready[c])) begin
          if (directed_beats[c].size() != 0) begin
            int serial;
            req[c] <= make_request(
                c, serial, directed_beats[c].pop_front(), directed_cq[c].pop_front()
            );
            req_valid[c] <= 1'b1;
            drive_serial[c] = serial;
          end else if (generating && data_queue[c].size() < ((c == MEL_WR_COPY) ? CopyBeatsHeld : 2048)
              && chance(
                  client_rate_pct[c]
              )) begin
            int serial;
            req[c] <= make_request(c, serial);
            req_valid[c] <= 1'b1;
            drive_serial[c] = serial;
          end else begin
            req_valid[c] <= 1'b0;
          end
        end
        if (data_valid[c] && s_data_ready[c]) begin
          void'(data_queue[c].pop_front());
        end
        if (!(data_valid[c] && !s_data_ready[c])) begin
          if (data_queue[c].size() != 0 && !data_hold[c] && !chance(data_gap_pct)) begin
            logic [63:0] addr;
            addr = data_queue[c][0];
            data[c].data  <= beat_data(addr);
            data[c].strb  <= beat_strb(c, addr);
            data_valid[c] <= 1'b1;
          end else begin
            data_valid[c] <= 1'b0;
          end
        end
      end
      job_clear_valid <= 1'b0;
      if (chance(2)) begin
        int job;
        job = rand_below(Jobs);
        if (job_model[job] == 0 && !(s_bevt_valid && int'(s_bevt.job) == job)) begin
          bit driven;
          driven = 1'b0;
          for (int c = 0; c < Clients; c++) begin
            if (req_valid[c] && requests[drive_serial[c]].job == job) driven = 1'b1;
          end
          if (!driven) begin
            job_clear_valid <= 1'b1;
            job_clear_job   <= MEL_JOB_W'(job);
            stat_clears++;
          end
        end
      end
    end
  end

  // memory: address channel
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
    end else begin
      if (s_aw_valid && aw_ready) begin
        int c;
        int len;
        int to_boundary;
        mem_burst_t burst;
        c = int'(s_aw.addr[42:40]);
        len = int'(s_aw.len) + 1;
        to_boundary = 64 - int'(s_aw.addr[11:6]);
        if (s_aw.addr[5:0] != 0) fail("aw unaligned");
        if (len > to_boundary) fail($sformatf("aw %h len %0d crosses 4 KiB", s_aw.addr, len));
        burst.addr = s_aw.addr;
        burst.len = len;
        burst.beat = 0;
        burst.client = c;
        burst.id = int'(s_aw.id);
        burst.aw_cycle = cycle;
        burst.serial = -1;
        burst.last = 1'b0;
        if (c < Clients) client_aw[c]++;
        aw_clients.push_back(c);
        if (c != MEL_WR_REC) begin
          if (first_write_aw < 0) first_write_aw = c;
          next_write_id = (int'(s_aw.id) == FirstWriteId + WriteIds - 1) ? FirstWriteId : int'(s_aw.id) + 1;
        end
        if (aw_order[MEL_WR_COPY].size() != 0) begin
          stat_copy_window_aw++;
          if (c == MEL_WR_COPY) begin
            stat_copy_aw++;
            stat_copy_run = 0;
          end else if (c == MEL_WR_REC && aw_cycle.size() == AwQueue
                       && id_full_cycle + 2 >= aw_cycle[0]) begin
            // a record may pass a copy that a full write id holds back; the id counts as full
            // from the aw that may have been queued four ahead of this one
            stat_copy_record_pass++;
          end else begin
            stat_copy_run++;
            if (stat_copy_run > stat_copy_worst_run) stat_copy_worst_run = stat_copy_run;
            // seven grants may pass a waiting copy, and the aw queue and the acceptance
            // cycle hold up to five more that were granted before it waited
            if (stat_copy_run > CopyTurn - 1 + AwQueue + 1)
              fail($sformatf("%0d bursts passed a waiting copy", stat_copy_run));
          end
        end else begin
          stat_copy_run = 0;
        end
        if (c >= Clients || aw_order[c].size() == 0) begin
          fail($sformatf("aw %h matches no request", s_aw.addr));
        end else begin
          request_rec_t rec;
          rec = requests[aw_order[c][0]];
          if (aw_left[c] == 0) begin
            aw_next_addr[c] = rec.addr;
            aw_left[c] = rec.beats;
          end
          if (s_aw.addr != aw_next_addr[c])
            fail($sformatf("aw %h, expected %h", s_aw.addr, aw_next_addr[c]));
          if (len != ((aw_left[c] < to_boundary) ? aw_left[c] : to_boundary))
            fail($sformatf("aw len %0d not the longest legal burst of %0d left", len, aw_left[c]));
          if (c == MEL_WR_REC && int'(s_aw.id) != rec.cq)
            fail($sformatf("record on id %0d, ring %0d", s_aw.id, rec.cq));
          if (c != MEL_WR_REC && s_aw.id < 4) fail($sformatf("write on record id %0d", s_aw.id));
          aw_next_addr[c] += 64'(len) << 6;
          aw_left[c] -= len;
          burst.serial = rec.serial;
          burst.last   = aw_left[c] == 0;
          if (aw_left[c] == 0) void'(aw_order[c].pop_front());
        end
        w_expect.push_back(burst);
        stat_bursts++;
        id_open[s_aw.id]++;
        aw_cycle.push_back(cycle);
        if (aw_cycle.size() > AwQueue) void'(aw_cycle.pop_front());
      end
      // the aw queue can still hold one burst of each write id
      for (int i = FirstWriteId; i < 16; i++) begin
        if (id_open[i] >= IdDepth - 1) id_full_cycle = cycle;
      end
      aw_ready <= !aw_hold && !chance(aw_stall_pct);
    end
  end

  // memory: write data in address order
  always @(posedge clk) begin
    if (!rst_n) begin
      w_ready <= 1'b0;
      w_fire_q = 1'b0;
    end else begin
      if (s_perf_beat !== w_fire_q) fail("perf_beat not one cycle after a w beat");
      w_fire_q = s_w_valid && w_ready;
      if (s_w_valid && w_ready) begin
        last_activity = cycle;
        stat_beats++;
        owed_beats--;
        if (w_expect.size() == 0) begin
          fail("w beat with no burst");
        end else begin
          logic [63:0] addr;
          if (w_expect[0].aw_cycle >= cycle) fail("w beat not after its aw");
          addr = w_expect[0].addr + 64'(w_expect[0].beat) * 64;
          if (s_w.data !== beat_data(addr)) fail($sformatf("w data wrong for address %h", addr));
          if (s_w.strb !== beat_strb(w_expect[0].client, addr))
            fail($sformatf("w strobes wrong for address %h", addr));
          if (w_expect[0].client == MEL_WR_OUT && s_w.strb != '1) begin
            stat_partial_beats++;
            if (w_expect[0].len > 1) stat_partial_burst_beats++;
          end
          if (s_w.last !== (w_expect[0].beat == w_expect[0].len - 1)) fail("wlast out of place");
          if (w_expect[0].serial >= 0) begin
            requests[w_expect[0].serial].written++;
            if (requests[w_expect[0].serial].written == requests[w_expect[0].serial].beats)
              open_requests.delete(w_expect[0].serial);
          end
          w_expect[0].beat++;
          if (w_expect[0].beat == w_expect[0].len) begin
            mem_burst_t done_burst;
            done_burst = w_expect.pop_front();
            done_burst.ready_cycle = cycle + 1 + rand_below(max_latency);
            b_queue[done_burst.id].push_back(done_burst);
          end
        end
      end
      w_ready <= !chance(w_stall_pct);
    end
  end

  // memory: responses, reordered across ids
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_fire_q = 1'b0;
    end else begin
      bit fired;
      fired = b_valid && s_b_ready;
      if (s_b_ready !== 1'b1 && since_reset > 0) fail("b_ready low outside reset");
      if (s_bevt_valid !== b_fire_q) fail("bevt not one cycle after b");
      b_fire_q = fired;
      if (fired) begin
        mem_burst_t burst;
        bevt_rec_t  expected;
        last_activity = cycle;
        burst = b_queue[b_id_driven].pop_front();
        id_open[b_id_driven]--;
        if (b_release[b_id_driven] > 0) b_release[b_id_driven]--;
        expected.src  = mel_wr_src_e'(burst.client);
        expected.job  = (burst.serial >= 0) ? requests[burst.serial].job : -1;
        expected.cq   = (burst.serial >= 0) ? requests[burst.serial].cq : -1;
        expected.last = burst.last;
        expected.resp = burst_resp(burst.addr);
        bevt_expect.push_back(expected);
      end
      if (!(b_valid && !s_b_ready)) begin
        int ready_ids[$];
        ready_ids.delete();
        for (int i = 0; i < 16; i++) begin
          if (b_queue[i].size() != 0 && b_queue[i][0].ready_cycle <= cycle
              && !(hold_b && i >= FirstWriteId && b_release[i] == 0))
            ready_ids.push_back(i);
        end
        if (ready_ids.size() != 0 && chance(70)) begin
          int id;
          id = ready_ids[rand_below(ready_ids.size())];
          b_id_driven = id;
          b_valid <= 1'b1;
          b.id <= 4'(id);
          b.resp <= burst_resp(b_queue[id][0].addr);
        end else begin
          b_valid <= 1'b0;
        end
      end
    end
  end

  // response events and job tracking
  always @(posedge clk) begin
    if (rst_n && s_bevt_valid) begin
      if (bevt_expect.size() == 0) begin
        fail("bevt with no response");
      end else begin
        bevt_rec_t expected;
        expected = bevt_expect.pop_front();
        if (s_bevt.src !== expected.src || int'(s_bevt.job) != expected.job || int'(s_bevt.cq) != expected.cq
            || s_bevt.last !== expected.last || s_bevt.resp !== expected.resp
            || s_bevt.err !== expected.resp[1]) begin
          fail($sformatf(
               "bevt src %0d job %0d cq %0d last %b resp %0d, expected %0d %0d %0d %b %0d",
               s_bevt.src,
               s_bevt.job,
               s_bevt.cq,
               s_bevt.last,
               s_bevt.resp,
               expected.src,
               expected.job,
               expected.cq,
               expected.last,
               expected.resp
               ));
        end
        if (expected.job >= 0) job_model[expected.job]--;
        if (expected.src == MEL_WR_COPY) begin
          stat_copy_bevt++;
          if (expected.resp[1]) stat_copy_bad++;
        end
        if (expected.last) stat_requests++;
        if (expected.resp[1]) stat_bad++;
      end
    end
  end

  // job_busy, idle and progress, between edges
  always @(negedge clk) begin
    if (rst_n && since_reset > 1) begin
      int open_bursts;
      open_bursts = 0;
      for (int j = 0; j < Jobs; j++) begin
        open_bursts += job_model[j];
        if (job_busy[j] !== (job_model[j] != 0))
          fail($sformatf("job_busy[%0d] %b with %0d bursts open", j, job_busy[j], job_model[j]));
      end
      if (job_busy[31:Jobs] !== '0) fail("job_busy past the build");
      if (idle !== (open_bursts == 0))
        fail($sformatf("idle %b with %0d bursts open", idle, open_bursts));
      if (progress !== ((b_valid && b_ready) || (w_valid && w_ready)))
        fail("progress is not a response or beat");
    end
    // the w channel stays busy while requests accepted a few cycles ago owe beats
    if (rst_n && mode == "throughput" && cycle > 2000 && cycle <= run_cycles - 1000) begin
      int owed_old;
      owed_old = 0;
      foreach (open_requests[serial]) begin
        if (requests[serial].accept_cycle >= 0 && requests[serial].accept_cycle <= cycle - WritePipeline)
          owed_old += requests[serial].beats - requests[serial].written;
      end
      stat_window_cycles++;
      if (!w_valid && owed_old != 0) stat_window_gaps++;
    end
  end

  // bound on a directed wait, which fails the test when it runs out
  function automatic bit waited_too_long(int start, string what);
    if (cycle - start <= StallLimit) return 1'b0;
    fail($sformatf("no %s after %0d cycles", what, StallLimit));
    return 1'b1;
  endfunction

  function automatic void push_directed(int c, int beats, int cq = -1);
    directed_beats[c].push_back(beats);
    directed_cq[c].push_back(cq);
  endfunction

  // spill bursts whose responses are held fill the four places of every write id
  task automatic fill_write_ids();
    int spill_bursts;
    int start;
    spill_bursts = WriteIds * IdDepth;
    hold_b = 1'b1;
    for (int n = 0; n < spill_bursts / 16; n++) push_directed(MEL_WR_SPILL, 16 * 64);
    start = cycle;
    while (client_aw[MEL_WR_SPILL] < spill_bursts && !waited_too_long(
        start, "spill bursts up to the id depth"
    ))
      @(posedge clk);
  endtask

  // a copy is accepted and seven records pass it, which makes it due
  task automatic make_copy_due();
    int records;
    int start;
    push_directed(MEL_WR_COPY, 64);
    start = cycle;
    while (client_accepted[MEL_WR_COPY] < 1 && !waited_too_long(
        start, "copy accepted"
    ))
      @(posedge clk);
    records = client_aw[MEL_WR_REC] + CopyTurn - 1;
    for (int n = 0; n < CopyTurn - 1; n++) push_directed(MEL_WR_REC, 1, n % 4);
    start = cycle;
    while (client_aw[MEL_WR_REC] < records && !waited_too_long(
        start, "records before the copy turn"
    ))
      @(posedge clk);
  endtask

  // every write id is full of spill bursts whose responses are held, a copy is due, and a
  // record and a table write arrive: the record issues on its ring id past the copy, and the
  // copy takes the first write id that frees, ahead of the table write
  task automatic copy_id_sequence();
    int table_before;
    int copy_before;
    int start;
    fill_write_ids();
    make_copy_due();

    table_before = client_aw[MEL_WR_TABLE];
    copy_before  = client_aw[MEL_WR_COPY];
    push_directed(MEL_WR_REC, 1, 3);
    push_directed(MEL_WR_TABLE, 1);
    start = cycle;
    while (client_aw[MEL_WR_REC] < CopyTurn && cycle - start < CopyWait) @(posedge clk);
    if (client_aw[MEL_WR_REC] < CopyTurn)
      fail($sformatf(
           "record held for %0d cycles behind a copy due with every write id full", CopyWait));
    if (client_aw[MEL_WR_TABLE] != table_before || client_aw[MEL_WR_COPY] != copy_before)
      fail("write issued on a full id");

    first_write_aw = -1;
    b_release[next_write_id] = 1;
    start = cycle;
    while (first_write_aw < 0 && cycle - start < StallLimit) @(posedge clk);
    if (first_write_aw != MEL_WR_COPY)
      fail($sformatf("client %0d took the freed write id before the due copy", first_write_aw));
    hold_b = 1'b0;
    client_rate_pct = '{3, 5, 10, 5, 10, 3};
  endtask

  // a due copy held by a full write id and then by a full aw queue, with every other writer
  // waiting beside it and records arriving, and last a due copy whose write data is held back
  task automatic copy_held_sequence();
    int start;
    int target;
    int issued[Clients];
    int waiting[Clients];
    int accepted;
    int mark;
    int records_ahead;
    int copy_index;
    int behind;
    mel_wr_src_e others[4];
    others = '{MEL_WR_SPILL, MEL_WR_ZSPILL, MEL_WR_OUT, MEL_WR_TABLE};

    fill_write_ids();
    make_copy_due();

    // spill, z spill, output and table requests wait, split and ready, on the full write id
    foreach (others[i]) begin
      waiting[others[i]] = client_accepted[others[i]];
      push_directed(others[i], 1);
    end
    start = cycle;
    foreach (others[i]) begin
      while (client_accepted[others[i]] == waiting[others[i]] &&
             !waited_too_long(start, "bulk and table requests accepted")) @(posedge clk);
    end
    issued = client_aw;

    // records on every ring pass the held copy
    target = client_aw[MEL_WR_REC] + RecordsPast;
    for (int n = 0; n < RecordsPast; n++) push_directed(MEL_WR_REC, 1, n % 4);
    start = cycle;
    while (client_aw[MEL_WR_REC] < target && cycle - start < CopyWait) @(posedge clk);
    if (client_aw[MEL_WR_REC] < target)
      fail($sformatf(
           "%0d of %0d records issued in %0d cycles past a copy held by a full write id",
           RecordsPast - (target - client_aw[MEL_WR_REC]),
           RecordsPast,
           CopyWait
           ));
    foreach (client_aw[c]) begin
      if (c != MEL_WR_REC && client_aw[c] != issued[c])
        fail($sformatf("client %0d issued on a full write id", c));
    end

    // with aw held, four records fill the aw queue and a fifth waits beside the copy
    start = cycle;
    while (id_open[0] + id_open[1] + id_open[2] + id_open[3] != 0 && !waited_too_long(
        start, "record responses"
    ))
      @(posedge clk);
    aw_hold  = 1'b1;
    accepted = client_accepted[MEL_WR_REC] + AwQueue + 1;
    for (int n = 0; n < AwQueue + 1; n++) push_directed(MEL_WR_REC, 1, n % 4);
    start = cycle;
    while (client_accepted[MEL_WR_REC] < accepted && !waited_too_long(
        start, "records into the aw queue"
    ))
      @(posedge clk);
    repeat (4) @(posedge clk);

    // free one place of the next write id, then let aw go
    b_release[next_write_id] = 1;
    start = cycle;
    while (b_release[next_write_id] != 0 && !waited_too_long(
        start, "released response"
    ))
      @(posedge clk);
    repeat (2) @(posedge clk);
    mark = aw_clients.size();
    aw_hold = 1'b0;
    start = cycle;
    while (client_aw[MEL_WR_COPY] == issued[MEL_WR_COPY] && cycle - start < CopyWait)
      @(posedge clk);
    records_ahead = 0;
    copy_index = -1;
    for (int i = mark; i < aw_clients.size() && copy_index < 0; i++) begin
      if (aw_clients[i] == MEL_WR_COPY) begin
        copy_index = i;
      end else if (aw_clients[i] == MEL_WR_REC) begin
        records_ahead++;
      end else begin
        fail($sformatf("client %0d took the freed write id before the due copy", aw_clients[i]));
        break;
      end
    end
    if (copy_index < 0) fail($sformatf("no copy on aw %0d cycles after its id freed", CopyWait));
    if (records_ahead > AwQueue)
      fail($sformatf("%0d records issued ahead of a due copy that could go", records_ahead));
    hold_b = 1'b0;
    start  = cycle;
    foreach (others[i]) begin
      while (client_aw[others[i]] == issued[others[i]] &&
             !waited_too_long(start, "bulk and table bursts after the copy")) @(posedge clk);
    end

    // a due copy with no data still issues, and bursts behind it keep issuing
    // until the w queue behind the copy is full
    data_hold[MEL_WR_COPY] = 1'b1;
    issued = client_aw;
    push_directed(MEL_WR_COPY, 64);
    for (int n = 0; n < 2 * CopyTurn; n++) begin
      foreach (others[i]) push_directed(others[i], 1);
    end
    start = cycle;
    while (client_aw[MEL_WR_COPY] == issued[MEL_WR_COPY] && !waited_too_long(
        start, "copy aw with its data held"
    ))
      @(posedge clk);
    repeat (CopyWait) @(posedge clk);
    copy_index = -1;
    foreach (aw_clients[i]) if (aw_clients[i] == MEL_WR_COPY) copy_index = i;
    behind = aw_clients.size() - copy_index - 1;
    if (behind < WqDepth - 1)
      fail($sformatf("%0d bursts issued behind a copy waiting for its data", behind));
    if (w_expect.size() == 0 || w_expect[0].client != MEL_WR_COPY || w_expect[0].beat != 0)
      fail("the copy burst is not the next to take write data");
    data_hold[MEL_WR_COPY] = 1'b0;
    client_rate_pct = '{3, 5, 10, 5, 10, 3};
  endtask

  // test sequence
  initial begin
    int reset_at;
    int quiesce_at;
    reset_at   = do_resets ? run_cycles / 3 + rand_below(run_cycles / 3) : -1;
    quiesce_at = do_quiesce ? run_cycles / 5 : -1;
    wait (rst_n);
    if (mode == "copy_id") copy_id_sequence();
    if (mode == "copy_held") copy_held_sequence();
    while (cycle < run_cycles) begin
      @(posedge clk);
      if (cycle == quiesce_at || cycle == quiesce_at + 3 * run_cycles / 5) begin
        if (cycle == quiesce_at) ctrl.quiesce <= 1'b1;
        else fatal <= 1'b1;
        repeat (300 + rand_below(300)) @(posedge clk);
        ctrl.quiesce <= 1'b0;
        fatal <= 1'b0;
      end
      if (cycle == reset_at) begin
        rst_n <= 1'b0;
        stat_resets++;
        @(posedge clk);
        clear_model();
        repeat (1 + rand_below(3)) @(posedge clk);
        clear_model();
        kick = 1'b1;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    generating = 1'b0;
    while (w_expect.size() != 0 || bevt_expect.size() != 0 || req_valid != '0 || owed_beats != 0
           || !idle) begin
      @(posedge clk);
      if (cycle - last_activity > StallLimit) begin
        fail($sformatf("no progress with %0d beats owed", owed_beats));
        break;
      end
    end
    repeat (4) @(posedge clk);
    for (int i = 0; i < 16; i++) if (b_queue[i].size() != 0) fail("responses never taken");
    for (int j = 0; j < Jobs; j++) if (job_model[j] != 0) fail($sformatf("job %0d left open", j));
    if (job_busy != '0) fail("job_busy after the drain");
    if (!idle) fail("not idle after the drain");
    if (mode == "throughput" && stat_window_gaps != 0)
      fail($sformatf(
           "w idle on %0d of %0d cycles with data owed", stat_window_gaps, stat_window_cycles));
    if (stat_requests < 100) fail($sformatf("only %0d requests completed", stat_requests));
    if (mode == "strobe" && (stat_partial_beats < 100 || stat_partial_burst_beats < 20))
      fail($sformatf(
           "%0d partial output beats, %0d of them in longer bursts",
           stat_partial_beats,
           stat_partial_burst_beats
           ));
    if (mode == "copy" && (stat_copy_bevt < 50 || stat_copy_bad == 0))
      fail($sformatf("%0d copy writes answered, %0d with errors", stat_copy_bevt, stat_copy_bad));
    $display(
        "wr %s seed %0d: %0d requests, %0d bursts, %0d beats, %0d bad, %0d clears, %0d resets, w gaps %0d/%0d",
        mode, seed, stat_requests, stat_bursts, stat_beats, stat_bad, stat_clears, stat_resets,
        stat_window_gaps, stat_window_cycles);
    $display(
        "wr %s seed %0d: copy %0d of %0d aw while a copy waited, worst run %0d, %0d records passed a held copy, %0d copy b, %0d bad",
        mode, seed, stat_copy_aw, stat_copy_window_aw, stat_copy_worst_run, stat_copy_record_pass,
        stat_copy_bevt, stat_copy_bad);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_wr failed");
    end
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > run_cycles + 200000) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

endmodule
