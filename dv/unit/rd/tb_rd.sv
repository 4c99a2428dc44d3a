module tb_rd;

  import mel_pkg::*;

  localparam int unsigned Clients = MEL_RD_CLIENTS;
  localparam int unsigned MaxBursts = MEL_MAX_RD_BURSTS;
  localparam int unsigned FillCap = 8;
  localparam int unsigned ArQueue = 2;
  localparam int unsigned TokenIssueBound = 4;
  localparam int unsigned CopyTurn = 8;
  localparam int unsigned CopyHalves = 2;
  localparam int unsigned StallLimit = 20000;
  localparam int unsigned ReturnSeen = 2;
  localparam int unsigned CapWait = 64;
  localparam int unsigned Pages = mel_pkg::MEL_CFG_DEFAULT.num_pages;

  typedef struct {
    int serial;
    int client;
    logic [63:0] addr;
    int beats;
    mel_rd_dst_e dst;
    int dst_idx;
    int dst_off;
    int job;
    int received;
    int last_beat_cycle;
    int accept_cycle;
    bit first_ar_seen;
    bit bad;
    logic [1:0] resp;
  } request_rec_t;

  typedef struct {
    logic [63:0] addr;
    int len;
    int beat;
    int ready_cycle;
    int client;
  } mem_burst_t;

  // test settings
  string mode;
  int unsigned seed;
  int run_cycles;
  bit inject_errors;
  bit do_resets;
  bit do_quiesce;
  int ar_stall_pct;
  int r_gap_pct;
  int max_latency;
  int client_rate_pct[Clients];
  bit serial;

  // clock, reset, watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int cycle = 0;
  int errors = 0;
  int last_activity = 0;
  int since_reset = 0;
  bit generating = 1'b1;

  always #5 clk = ~clk;

  // dut
  mel_ctrl_t ctrl;
  logic fatal;
  logic [Clients-1:0] req_valid;
  logic [Clients-1:0] req_ready;
  mel_rd_req_t req[Clients];
  logic beat_valid;
  mel_rd_beat_t beat;
  logic done_valid;
  mel_rd_done_t done;
  logic [15:0] page_busy;
  logic idle;
  logic progress;
  logic perf_beat;
  logic ar_valid;
  logic ar_ready;
  mel_axi_a_t ar;
  logic r_valid;
  logic r_ready;
  mel_axi_r_t r;

  mel_rd dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl      (ctrl),
      .fatal     (fatal),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req       (req),
      .beat_valid(beat_valid),
      .beat      (beat),
      .done_valid(done_valid),
      .done      (done),
      .page_busy (page_busy),
      .idle      (idle),
      .progress  (progress),
      .perf_beat (perf_beat),
      .ar_valid  (ar_valid),
      .ar_ready  (ar_ready),
      .ar        (ar),
      .r_valid   (r_valid),
      .r_ready   (r_ready),
      .r         (r)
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

  // memory contents and injected errors
  function automatic mel_beat_t mem_data(logic [63:0] addr);
    mel_beat_t value;
    for (int i = 0; i < 8; i++) begin
      value[64*i+:64] = (addr + 64'(i)) * 64'h9E37_79B9_7F4A_7C15 ^ 64'(i << 56);
    end
    return value;
  endfunction

  function automatic logic [1:0] mem_resp(logic [63:0] addr);
    logic [63:0] hash;
    if (!inject_errors) return MEL_RESP_OKAY;
    hash = (addr >> 6) * 64'h2545_F491_4F6C_DD1D;
    case (hash[63:56] % 8'd97)
      8'd0: return MEL_RESP_SLVERR;
      8'd1: return MEL_RESP_DECERR;
      default: return MEL_RESP_OKAY;
    endcase
  endfunction

  function automatic int slot_key(mel_rd_dst_e dst, int dst_idx, int offset);
    return (int'(dst) << 16) | (dst_idx << 10) | offset;
  endfunction

  function automatic bit is_page_dst(mel_rd_dst_e dst);
    return dst inside {MEL_RD_STATE, MEL_RD_ZNORM, MEL_RD_TOKEN};
  endfunction

  // scoreboard
  request_rec_t requests[int];
  int slot_map[int];
  bit delivered[int];
  int start_map[int];
  int ar_order[Clients][$];
  logic [63:0] ar_next_addr[Clients];
  int ar_left[Clients];
  int next_serial = 0;
  int page_model[Pages];
  int client_outstanding[Clients];

  // client drivers
  int drive_serial[Clients];
  int directed_beats[Clients][$];

  // memory model state
  mem_burst_t id_queue[16][$];
  int axi_bursts = 0;
  int fill_bursts = 0;
  logic [3:0] r_id_driven;
  bit r_fire_q = 1'b0;
  bit r_fire_q2 = 1'b0;
  mel_beat_t r_data_q;
  mel_beat_t r_data_q2;
  bit kick = 1'b0;
  bit kick_held = 1'b0;
  bit stopped_before = 1'b0;
  int quiesce_ar_count = 0;
  bit hold_capped = 1'b0;
  int capped_release = 0;

  // capped bursts as the engine counts them, which sees a return two cycles after rlast
  int capped_view = 0;
  int capped_return_cycle[$];
  int capped_full_cycle = -1000;
  int ar_cycle[$];
  int client_ar[Clients];
  int first_capped_ar = -1;

  // statistics
  int stat_requests = 0;
  int stat_beats = 0;
  int stat_bad = 0;
  int stat_ar = 0;
  int stat_resets = 0;
  int stat_window_cycles = 0;
  int stat_window_ar = 0;
  int stat_token_worst = 0;
  int stat_copy_ar = 0;
  int stat_copy_window_ar = 0;
  int stat_copy_run = 0;
  int stat_copy_worst_run = 0;
  int stat_copy_capped_pass = 0;
  int stat_copy_done = 0;
  int stat_copy_bad = 0;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic void clear_model();
    requests.delete();
    slot_map.delete();
    delivered.delete();
    start_map.delete();
    for (int c = 0; c < Clients; c++) begin
      ar_order[c].delete();
      ar_left[c] = 0;
      client_outstanding[c] = 0;
    end
    for (int i = 0; i < 16; i++) id_queue[i].delete();
    for (int p = 0; p < Pages; p++) page_model[p] = 0;
    axi_bursts  = 0;
    fill_bursts = 0;
    capped_view = 0;
    capped_return_cycle.delete();
    ar_cycle.delete();
    r_fire_q = 1'b0;
    r_fire_q2 = 1'b0;
    stat_copy_run = 0;
  endfunction

  // build a request and reserve its destination slots
  function automatic bit make_request(int c, output mel_rd_req_t made, output int serial,
                                      input int forced_beats = 0);
    request_rec_t rec;
    int beats;
    int offset;
    int idx;
    mel_rd_dst_e dst;
    logic [63:0] page;
    int line;
    case (c)
      MEL_RDC_DESC: begin
        dst   = MEL_RD_DESC;
        beats = 1;
        idx   = rand_below(64);
      end
      MEL_RDC_CTXE: begin
        dst   = MEL_RD_CTXE;
        beats = chance(80) ? 1 : 1 + rand_below(4);
        idx   = rand_below(64);
      end
      MEL_RDC_FILL: begin
        dst   = chance(50) ? MEL_RD_STATE : MEL_RD_ZNORM;
        beats = (mode == "priority" || chance(40)) ? 256 + rand_below(769) : 1 + rand_below(70);
        idx   = rand_below(Pages);
      end
      MEL_RDC_TOKEN: begin
        dst   = MEL_RD_TOKEN;
        beats = chance(70) ? 1 + rand_below(8) : 1 + rand_below(130);
        idx   = rand_below(Pages);
      end
      default: begin
        dst   = MEL_RD_COPY;
        beats = chance(70) ? 64 : 1 + rand_below(64);
        idx   = rand_below(CopyHalves);
      end
    endcase
    if (mode == "throughput") beats = 1;
    if (mode == "serial") beats = 1 + rand_below(4);
    if (forced_beats != 0) beats = forced_beats;
    // a copy read is one burst into its half of the copy buffer
    offset = (dst == MEL_RD_COPY) ? rand_below(64 - beats + 1) : rand_below(1024 - beats + 1);
    for (int b = 0; b < beats; b++) begin
      if (slot_map.exists(slot_key(dst, idx, offset + b))) return 1'b0;
    end
    page = 64'(rand_below(1 << 20));
    line = chance(50) ? 64 - rand_below(8) - 1 : rand_below(64);
    if (dst == MEL_RD_COPY) line = rand_below(64 - beats + 1);
    if (forced_beats != 0) line = 0;
    rec.serial = next_serial++;
    rec.client = c;
    rec.addr = (64'(c) << 40) | (page << 12) | (64'(line) << 6);
    rec.beats = beats;
    rec.dst = dst;
    rec.dst_idx = idx;
    rec.dst_off = offset;
    rec.job = rand_below(32);
    rec.received = 0;
    rec.last_beat_cycle = -1;
    rec.accept_cycle = -1;
    rec.first_ar_seen = 1'b0;
    rec.bad = 1'b0;
    rec.resp = MEL_RESP_OKAY;
    requests[rec.serial] = rec;
    for (int b = 0; b < beats; b++) slot_map[slot_key(dst, idx, offset+b)] = rec.serial;
    start_map[slot_key(dst, idx, offset)] = rec.serial;
    made.addr = rec.addr;
    made.beats = MEL_BEATS_W'(beats);
    made.dst = dst;
    made.dst_idx = MEL_DSTIDX_W'(idx);
    made.dst_off = MEL_DSTOFF_W'(offset);
    made.job = MEL_JOB_W'(rec.job);
    serial = rec.serial;
    return 1'b1;
  endfunction

  // reset sequence and settings
  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    prng_state = 64'h1234_5678_9ABC_DEF1 ^ (64'(seed) * 64'h9E37_79B9_7F4A_7C15);
    inject_errors = 1'b0;
    do_resets = 1'b0;
    do_quiesce = 1'b0;
    ar_stall_pct = 0;
    r_gap_pct = 0;
    case (mode)
      "throughput": begin
        run_cycles = 6000;
        max_latency = 8;
        client_rate_pct = '{100, 100, 100, 100, 0};
      end
      "priority": begin
        run_cycles = 20000;
        max_latency = 150;
        client_rate_pct = '{0, 0, 100, 5, 0};
      end
      // each request completes before the next, so every one after the first
      // 32 reuses a freed request index
      "serial": begin
        run_cycles = 8000;
        max_latency = 8;
        client_rate_pct = '{50, 50, 50, 50, 50};
      end
      // token and fill requests wait on every cycle, so only the one-in-eight rule lets a
      // copy burst through
      "copy": begin
        run_cycles = 30000;
        inject_errors = 1'b1;
        max_latency = 60;
        client_rate_pct = '{20, 20, 100, 100, 100};
      end
      // directed requests first, then random traffic
      "copy_cap": begin
        run_cycles = 12000;
        max_latency = 8;
        client_rate_pct = '{0, 0, 0, 0, 0};
      end
      // random, with errors, resets, quiesce and stalls
      default: begin
        run_cycles = 40000;
        inject_errors = 1'b1;
        do_resets = 1'b1;
        do_quiesce = 1'b1;
        ar_stall_pct = 30;
        r_gap_pct = 20;
        max_latency = 120;
        client_rate_pct = '{20, 20, 10, 30, 10};
      end
    endcase
    serial = mode == "serial";
    ctrl   = '0;
    fatal  = 1'b0;
    clear_model();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  // outputs are taken before each rising edge, so the testbench never
  // reads a value the design has just updated in the same time step.
  logic [Clients-1:0] s_req_ready;
  logic s_ar_valid;
  mel_axi_a_t s_ar;
  logic s_r_ready;
  logic s_perf_beat;
  logic s_beat_valid;
  mel_rd_beat_t s_beat;
  logic s_done_valid;
  mel_rd_done_t s_done;

  always @(negedge clk) begin
    s_req_ready = req_ready;
    s_ar_valid = ar_valid;
    s_ar = ar;
    s_r_ready = r_ready;
    s_perf_beat = perf_beat;
    s_beat_valid = beat_valid;
    s_beat = beat;
    s_done_valid = done_valid;
    s_done = done;
  end

  // clients
  always @(posedge clk) begin
    cycle <= cycle + 1;
    since_reset <= rst_n ? since_reset + 1 : 0;
    stopped_before <= ctrl.quiesce || fatal;
    if (!rst_n) begin
      mel_rd_req_t first;
      int first_serial;
      if (!kick_held) req_valid <= '0;
      // a request waits at the first cycle out of reset
      if (kick && !kick_held && make_request(MEL_RDC_TOKEN, first, first_serial)) begin
        req[MEL_RDC_TOKEN] <= first;
        req_valid[MEL_RDC_TOKEN] <= 1'b1;
        drive_serial[MEL_RDC_TOKEN] = first_serial;
        kick = 1'b0;
        kick_held = 1'b1;
      end
    end else begin
      int open_total;
      open_total = 0;
      for (int c = 0; c < Clients; c++) open_total += client_outstanding[c] + int'(req_valid[c]);
      kick_held = 1'b0;
      for (int c = 0; c < Clients; c++) begin
        if (req_valid[c] && s_req_ready[c]) begin
          // a ready raised before the stop may still be taken in its first cycle
          if (stopped_before) fail($sformatf("client %0d accepted after a stop", c));
          requests[drive_serial[c]].accept_cycle = cycle;
          ar_order[c].push_back(drive_serial[c]);
          client_outstanding[c]++;
          if (is_page_dst(req[c].dst)) page_model[req[c].dst_idx]++;
          req_valid[c] <= 1'b0;
        end
        if (!(req_valid[c] && !s_req_ready[c])) begin
          bit want;
          want = generating && client_outstanding[c] < ((c == MEL_RDC_COPY) ? CopyHalves : 12) &&
              chance(client_rate_pct[c]) && !(serial && open_total != 0);
          if (directed_beats[c].size() != 0) want = 1'b1;
          if (want) begin
            mel_rd_req_t made;
            int made_serial;
            int forced_beats;
            forced_beats = (directed_beats[c].size() != 0) ? directed_beats[c][0] : 0;
            if (make_request(c, made, made_serial, forced_beats)) begin
              if (forced_beats != 0) void'(directed_beats[c].pop_front());
              req[c] <= made;
              req_valid[c] <= 1'b1;
              drive_serial[c] = made_serial;
              open_total++;
            end else begin
              req_valid[c] <= 1'b0;
            end
          end else begin
            req_valid[c] <= 1'b0;
          end
        end
      end
    end
  end

  // memory: address channel
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
    end else begin
      while (capped_return_cycle.size() != 0 && capped_return_cycle[0] + ReturnSeen <= cycle) begin
        void'(capped_return_cycle.pop_front());
        capped_view--;
      end
      if (s_ar_valid && ar_ready) begin
        int c;
        int len;
        int to_boundary;
        int serial;
        mem_burst_t burst;
        stat_ar++;
        if (ctrl.quiesce || fatal) quiesce_ar_count++;
        c = int'(s_ar.addr[42:40]);
        len = int'(s_ar.len) + 1;
        to_boundary = 64 - int'(s_ar.addr[11:6]);
        if (c < Clients) client_ar[c]++;
        if (first_capped_ar < 0 && c inside {MEL_RDC_FILL, MEL_RDC_COPY}) first_capped_ar = c;
        if (s_ar.addr[5:0] != 0) fail("ar unaligned");
        if (len > to_boundary) fail($sformatf("ar %h len %0d crosses 4 KiB", s_ar.addr, len));
        if (s_ar.id < 4) fail($sformatf("ar on record id %0d", s_ar.id));
        if (ar_order[MEL_RDC_COPY].size() != 0) begin
          stat_copy_window_ar++;
          if (c == MEL_RDC_COPY) begin
            stat_copy_ar++;
            stat_copy_run = 0;
          end else if (c inside {MEL_RDC_TOKEN, MEL_RDC_DESC, MEL_RDC_CTXE}
                       && ar_cycle.size() == ArQueue && capped_full_cycle + ReturnSeen >= ar_cycle[0]) begin
            // a burst outside the cap may pass a copy that the full cap holds back; the cap
            // counts as full from two ar before this one, which may have been queued ahead of it
            stat_copy_capped_pass++;
          end else begin
            stat_copy_run++;
            if (stat_copy_run > stat_copy_worst_run) stat_copy_worst_run = stat_copy_run;
            // seven grants may pass a waiting copy, and the ar queue and the acceptance
            // cycle hold up to three more that were granted before it waited
            if (stat_copy_run > CopyTurn - 1 + ArQueue + 1)
              fail($sformatf("%0d bursts passed a waiting copy", stat_copy_run));
          end
        end else begin
          stat_copy_run = 0;
        end
        if (c >= Clients || ar_order[c].size() == 0) begin
          fail($sformatf("ar %h matches no request", s_ar.addr));
        end else begin
          serial = ar_order[c][0];
          if (ar_left[c] == 0) begin
            ar_next_addr[c] = requests[serial].addr;
            ar_left[c] = requests[serial].beats;
          end
          if (s_ar.addr != ar_next_addr[c])
            fail($sformatf("ar %h, expected %h", s_ar.addr, ar_next_addr[c]));
          if (len != ((ar_left[c] < to_boundary) ? ar_left[c] : to_boundary))
            fail($sformatf("ar len %0d not the longest legal burst of %0d left", len, ar_left[c]));
          if (!requests[serial].first_ar_seen) begin
            requests[serial].first_ar_seen = 1'b1;
            if (c == MEL_RDC_TOKEN && mode == "priority") begin
              int wait_cycles;
              wait_cycles = cycle - requests[serial].accept_cycle;
              if (wait_cycles > stat_token_worst) stat_token_worst = wait_cycles;
              if (wait_cycles > TokenIssueBound)
                fail($sformatf("token request waited %0d cycles for its ar", wait_cycles));
            end
          end
          ar_next_addr[c] += 64'(len) << 6;
          ar_left[c] -= len;
          if (ar_left[c] == 0) void'(ar_order[c].pop_front());
        end
        burst.addr = s_ar.addr;
        burst.len = len;
        burst.beat = 0;
        burst.ready_cycle = cycle + 1 + rand_below(max_latency);
        burst.client = c;
        id_queue[s_ar.id].push_back(burst);
        axi_bursts++;
        if (c == MEL_RDC_FILL || c == MEL_RDC_COPY) begin
          fill_bursts++;
          capped_view++;
        end
        ar_cycle.push_back(cycle);
        if (ar_cycle.size() > ArQueue) void'(ar_cycle.pop_front());
        if (axi_bursts > MaxBursts) fail($sformatf("%0d read bursts outstanding", axi_bursts));
        if (fill_bursts > FillCap)
          fail($sformatf("%0d fill and copy bursts outstanding", fill_bursts));
      end
      // one capped burst of the engine's count can still wait in the ar queue
      if (capped_view >= FillCap - 1) capped_full_cycle = cycle;
      if (!(ctrl.quiesce || fatal)) quiesce_ar_count = 0;
      if (quiesce_ar_count > ArQueue) fail("ar issued while stopped");
      ar_ready <= !chance(ar_stall_pct);
    end
  end

  // memory: data channel, interleaved and reordered across ids
  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r_fire_q = 1'b0;
    end else begin
      bit fired;
      fired = r_valid && s_r_ready;
      if (s_r_ready !== 1'b1 && since_reset > 0) fail("s_r_ready low outside reset");
      if (s_beat_valid !== r_fire_q2) fail("beat bus not two cycles after r");
      if (s_perf_beat !== r_fire_q) fail("perf_beat not one cycle after r");
      if (s_beat_valid && s_beat.data !== r_data_q2) fail("beat data differs from r");
      r_fire_q2 = r_fire_q;
      r_data_q2 = r_data_q;
      r_fire_q  = fired;
      r_data_q  = r.data;
      if (fired) begin
        last_activity = cycle;
        id_queue[r_id_driven][0].beat++;
        if (r.last) begin
          if (id_queue[r_id_driven][0].client inside {MEL_RDC_FILL, MEL_RDC_COPY}) begin
            fill_bursts--;
            capped_return_cycle.push_back(cycle);
            if (capped_release > 0) capped_release--;
          end
          void'(id_queue[r_id_driven].pop_front());
          axi_bursts--;
        end
      end
      if (!(r_valid && !s_r_ready)) begin
        int ready_ids[$];
        ready_ids.delete();
        for (int i = 0; i < 16; i++) begin
          if (id_queue[i].size() != 0 && id_queue[i][0].ready_cycle <= cycle
              && !(hold_capped && capped_release == 0
                   && id_queue[i][0].client inside {MEL_RDC_FILL, MEL_RDC_COPY}))
            ready_ids.push_back(i);
        end
        if (ready_ids.size() != 0 && !chance(r_gap_pct)) begin
          int id;
          logic [63:0] addr;
          id = ready_ids[rand_below(ready_ids.size())];
          addr = id_queue[id][0].addr + 64'(id_queue[id][0].beat) * 64;
          r_id_driven = 4'(id);
          r_valid <= 1'b1;
          r.id <= 4'(id);
          r.data <= mem_data(addr);
          r.resp <= mem_resp(addr);
          r.last <= id_queue[id][0].beat == id_queue[id][0].len - 1;
        end else begin
          r_valid <= 1'b0;
        end
      end
    end
  end

  // beats and completions
  always @(posedge clk) begin
    if (rst_n) begin
      if (s_beat_valid) begin
        int key;
        key = slot_key(s_beat.dst, int'(s_beat.dst_idx), int'(s_beat.dst_off));
        if (!slot_map.exists(key) || delivered.exists(key)) begin
          fail($sformatf(
               "beat at unreserved or repeated slot %0d/%0d/%0d",
               s_beat.dst,
               s_beat.dst_idx,
               s_beat.dst_off
               ));
        end else begin
          int serial;
          logic [63:0] addr;
          logic [1:0] resp;
          serial = slot_map[key];
          delivered[key] = 1'b1;
          addr = requests[serial].addr + 64'(int'(s_beat.dst_off) - requests[serial].dst_off) * 64;
          resp = mem_resp(addr);
          if (s_beat.data !== mem_data(addr))
            fail($sformatf("beat data wrong for address %h", addr));
          if (s_beat.err !== resp[1])
            fail($sformatf("beat err %b for address %h", s_beat.err, addr));
          if (s_beat.dst == MEL_RD_COPY
              && int'(s_beat.dst_off) != requests[serial].dst_off + requests[serial].received)
            fail($sformatf("copy beat %0d out of order", s_beat.dst_off));
          if (resp[1] && !requests[serial].bad) begin
            requests[serial].bad  = 1'b1;
            requests[serial].resp = resp;
          end
          requests[serial].received++;
          requests[serial].last_beat_cycle = cycle;
          stat_beats++;
          if (resp[1]) stat_bad++;
        end
      end
      if (s_done_valid) begin
        int key;
        key = slot_key(s_done.dst, int'(s_done.dst_idx), int'(s_done.dst_off));
        last_activity = cycle;
        if (!start_map.exists(key)) begin
          fail($sformatf(
               "done for no request at %0d/%0d/%0d", s_done.dst, s_done.dst_idx, s_done.dst_off));
        end else begin
          int serial;
          request_rec_t rec;
          serial = start_map[key];
          rec = requests[serial];
          if (rec.received != rec.beats)
            fail($sformatf("done after %0d of %0d beats", rec.received, rec.beats));
          if (rec.last_beat_cycle >= cycle) fail("done not after the last beat");
          if (int'(s_done.job) != rec.job) fail("done job wrong");
          if (s_done.err !== rec.bad)
            fail($sformatf("done err %b, expected %b", s_done.err, rec.bad));
          if (rec.bad && s_done.resp !== rec.resp) fail("done resp is not the first bad one");
          if (is_page_dst(rec.dst)) page_model[rec.dst_idx]--;
          if (rec.dst == MEL_RD_COPY) begin
            stat_copy_done++;
            if (rec.bad) stat_copy_bad++;
          end
          client_outstanding[rec.client]--;
          for (int b = 0; b < rec.beats; b++) begin
            slot_map.delete(slot_key(rec.dst, rec.dst_idx, rec.dst_off + b));
            delivered.delete(slot_key(rec.dst, rec.dst_idx, rec.dst_off + b));
          end
          start_map.delete(key);
          requests.delete(serial);
          stat_requests++;
        end
      end
    end
  end

  // page busy and idle, between edges
  always @(negedge clk) begin
    if (rst_n && cycle > 2) begin
      int open_requests;
      open_requests = 0;
      for (int c = 0; c < Clients; c++) open_requests += client_outstanding[c];
      if (done_valid) open_requests--;
      for (int p = 0; p < Pages; p++) begin
        int expected;
        expected = page_model[p];
        if (done_valid && is_page_dst(done.dst) && int'(done.dst_idx) == p) expected--;
        if (page_busy[p] !== (expected != 0))
          fail($sformatf("page_busy[%0d] %b, %0d open", p, page_busy[p], expected));
      end
      if (page_busy[15:Pages] != '0) fail("page_busy past the build");
      if (!(ctrl.quiesce || fatal) && idle !== (open_requests == 0))
        fail($sformatf("idle %b with %0d open requests", idle, open_requests));
      if (idle && axi_bursts != 0) fail("idle with bursts outstanding");
      if (progress !== (r_valid && r_ready)) fail("progress is not the r handshake");
    end
  end

  // wait for a condition with a bound, and fail on the bound
  // bound on a directed wait, which fails the test when it runs out
  function automatic bit waited_too_long(int start, string what);
    if (cycle - start <= StallLimit) return 1'b0;
    fail($sformatf("no %s after %0d cycles", what, StallLimit));
    return 1'b1;
  endfunction

  // the cap is full of fill bursts whose data is held, a copy is due, and token and
  // descriptor requests arrive: they issue past the copy, and the copy takes the first slot
  // that a returning fill frees, ahead of the fill bursts still waiting
  task automatic copy_cap_sequence();
    int token_before;
    int desc_before;
    int copy_before;
    int fill_before;
    int start;
    hold_capped = 1'b1;
    directed_beats[MEL_RDC_FILL].push_back(16 * 64);
    start = cycle;
    while (client_ar[MEL_RDC_FILL] < FillCap && !waited_too_long(
        start, "fill bursts up to the cap"
    ))
      @(posedge clk);
    repeat (16) @(posedge clk);
    if (client_ar[MEL_RDC_FILL] != FillCap)
      fail($sformatf("%0d fill bursts issued with the cap at %0d", client_ar[MEL_RDC_FILL], FillCap
           ));

    directed_beats[MEL_RDC_COPY].push_back(64);
    start = cycle;
    while (client_outstanding[MEL_RDC_COPY] < 1 && !waited_too_long(
        start, "copy accepted"
    ))
      @(posedge clk);
    directed_beats[MEL_RDC_TOKEN].push_back((CopyTurn - 1) * 64);
    start = cycle;
    while (client_ar[MEL_RDC_TOKEN] < CopyTurn - 1 && !waited_too_long(
        start, "token bursts before the copy turn"
    ))
      @(posedge clk);

    token_before = client_ar[MEL_RDC_TOKEN];
    desc_before  = client_ar[MEL_RDC_DESC];
    copy_before  = client_ar[MEL_RDC_COPY];
    fill_before  = client_ar[MEL_RDC_FILL];
    directed_beats[MEL_RDC_TOKEN].push_back(1);
    directed_beats[MEL_RDC_DESC].push_back(1);
    start = cycle;
    while (!(client_ar[MEL_RDC_TOKEN] > token_before && client_ar[MEL_RDC_DESC] > desc_before)
           && cycle - start < CapWait)
      @(posedge clk);
    if (client_ar[MEL_RDC_TOKEN] == token_before || client_ar[MEL_RDC_DESC] == desc_before)
      fail($sformatf(
           "token and descriptor bursts held for %0d cycles behind a copy due with the cap full",
           CapWait
           ));
    if (client_ar[MEL_RDC_COPY] != copy_before || client_ar[MEL_RDC_FILL] != fill_before)
      fail("capped burst issued while no capped burst returned");

    first_capped_ar = -1;
    capped_release = 1;
    start = cycle;
    while (first_capped_ar < 0 && cycle - start < StallLimit) @(posedge clk);
    if (first_capped_ar != MEL_RDC_COPY)
      fail($sformatf("client %0d took the freed cap slot before the due copy", first_capped_ar));
    hold_capped = 1'b0;
    client_rate_pct = '{20, 20, 10, 30, 10};
  endtask

  // test sequence: traffic, stops, resets, drain
  initial begin
    int reset_at;
    int quiesce_at;
    reset_at   = do_resets ? run_cycles / 3 + rand_below(run_cycles / 3) : -1;
    quiesce_at = do_quiesce ? run_cycles / 5 : -1;
    wait (rst_n);
    if (mode == "copy_cap") copy_cap_sequence();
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
      if (mode == "throughput" && cycle > 1000 && cycle <= run_cycles - 500) begin
        stat_window_cycles++;
        if (s_ar_valid && ar_ready) stat_window_ar++;
      end
    end
    generating = 1'b0;
    while (requests.size() != 0 || axi_bursts != 0 || req_valid != '0) begin
      @(posedge clk);
      if (cycle - last_activity > StallLimit) begin
        fail($sformatf("no progress with %0d requests open", requests.size()));
        break;
      end
    end
    repeat (4) @(posedge clk);
    if (slot_map.size() != 0) fail($sformatf("%0d reserved slots never written", slot_map.size()));
    if (!idle) fail("not idle after the drain");
    if (page_busy != '0) fail("page_busy after the drain");
    if (mode == "throughput" && stat_window_ar * 100 < stat_window_cycles * 95)
      fail($sformatf("ar issued on %0d of %0d cycles", stat_window_ar, stat_window_cycles));
    if (stat_requests < 100) fail($sformatf("only %0d requests completed", stat_requests));
    if (mode == "copy" && (stat_copy_done < 50 || stat_copy_bad == 0))
      fail($sformatf("%0d copy reads completed, %0d with errors", stat_copy_done, stat_copy_bad));
    $display(
        "rd %s seed %0d: %0d requests, %0d beats, %0d bad, %0d ar, %0d resets, ar rate %0d/%0d, worst token wait %0d",
        mode, seed, stat_requests, stat_beats, stat_bad, stat_ar, stat_resets, stat_window_ar,
        stat_window_cycles, stat_token_worst);
    $display(
        "rd %s seed %0d: copy %0d of %0d ar while a copy waited, worst run %0d, %0d passed under the cap, %0d copies done, %0d bad",
        mode, seed, stat_copy_ar, stat_copy_window_ar, stat_copy_worst_run, stat_copy_capped_pass,
        stat_copy_done, stat_copy_bad);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_rd failed");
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
