module tb_sbuf;

  import mel_pkg::*;

  typedef logic [MEL_PAGE_W-1:0] page_t;
  typedef logic [MEL_TWORD_W-1:0] word_t;

  typedef enum int {
    PAGE_IDLE,
    PAGE_FILL,
    PAGE_ARRAY,
    PAGE_SPILL_WAIT,
    PAGE_SPILL,
    PAGE_SNAPSHOT
  } phase_e;

  localparam int unsigned NumPages = MEL_CFG_DEFAULT.num_pages;
  localparam int unsigned MaxBeats = 1024;
  localparam int unsigned MaxPrinted = 10;
  // Every snapshot gives its page more array work, so the last busy page could otherwise be
  // snapshotted forever and its task never end.
  localparam int unsigned MaxSnapshots = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // dut
  logic page_setup_valid = 1'b0;
  mel_page_setup_t page_setup = '0;
  logic arr_rd_valid = 1'b0;
  page_t arr_rd_page = '0;
  word_t arr_rd_word = '0;
  mel_tile_t arr_rd_data;
  logic arr_wr_valid = 1'b0;
  page_t arr_wr_page = '0;
  word_t arr_wr_word = '0;
  mel_tile_t arr_wr_data = '0;
  logic rd_beat_valid = 1'b0;
  mel_rd_beat_t rd_beat = '0;
  logic spill_valid = 1'b0;
  logic spill_ready;
  mel_spill_t spill = '0;
  logic wr_req_valid;
  logic wr_req_ready = 1'b0;
  mel_wr_req_t wr_req;
  logic wr_data_valid;
  logic wr_data_ready = 1'b0;
  mel_wr_data_t wr_data;
  logic spill_done_valid;
  page_t spill_done_page;

  mel_sbuf u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .page_setup_valid(page_setup_valid),
      .page_setup      (page_setup),
      .arr_rd_valid    (arr_rd_valid),
      .arr_rd_page     (arr_rd_page),
      .arr_rd_word     (arr_rd_word),
      .arr_rd_data     (arr_rd_data),
      .arr_wr_valid    (arr_wr_valid),
      .arr_wr_page     (arr_wr_page),
      .arr_wr_word     (arr_wr_word),
      .arr_wr_data     (arr_wr_data),
      .rd_beat_valid   (rd_beat_valid),
      .rd_beat         (rd_beat),
      .spill_valid     (spill_valid),
      .spill_ready     (spill_ready),
      .spill           (spill),
      .wr_req_valid    (wr_req_valid),
      .wr_req_ready    (wr_req_ready),
      .wr_req          (wr_req),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_data         (wr_data),
      .spill_done_valid(spill_done_valid),
      .spill_done_page (spill_done_page)
  );

  // settings
  int unsigned task_count = 24;
  int unsigned req_ready_one_in = 3;
  int unsigned data_stall_one_in = 3;
  int unsigned reset_at = 0;
  int unsigned snapshot_one_in = 0;

  // page contents in memory order, beat = row * d / 16 + column tile
  mel_beat_t contents[NumPages][MaxBeats];
  phase_e phase[NumPages];
  int unsigned task_snapshots[NumPages];
  logic dim128[NumPages];
  int unsigned fill_order[NumPages][$];
  int unsigned array_ops[NumPages];
  int unsigned fill_drain[NumPages];
  int unsigned spill_job[NumPages];
  logic [63:0] spill_addr[NumPages];

  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned tasks_started = 0;
  int unsigned tasks_done = 0;
  int unsigned reads_checked = 0;
  int unsigned beats_filled = 0;
  int unsigned beats_spilled = 0;
  int unsigned foreign_beats = 0;
  int unsigned snapshots_done = 0;

  // pending array read, checked one cycle later
  logic read_pending = 1'b0;
  mel_tile_t read_expected;

  // running spill, seen from the write engine
  int spill_page = -1;
  logic spill_req_seen = 1'b0;
  int unsigned spill_beats_seen = 0;
  logic spill_all_seen = 1'b0;
  logic spill_snapshot = 1'b0;
  longint unsigned spill_start = 0;
  logic previous_req_stall = 1'b0;
  mel_wr_req_t previous_req;
  logic previous_data_stall = 1'b0;
  mel_beat_t previous_data;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxPrinted) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic coin(int unsigned one_in);
    return (one_in != 0) && (($urandom % one_in) == 0);
  endfunction

  function automatic int unsigned tiles_of(int page);
    return dim128[page] ? 8 : 4;
  endfunction

  function automatic int unsigned beats_of(int page);
    return tiles_of(page) * tiles_of(page) * MEL_TILE;
  endfunction

  function automatic mel_beat_t random_beat();
    mel_beat_t beat;
    for (int part = 0; part < MEL_AXI_DATA_W / 32; part++) beat[32*part+:32] = $urandom;
    return beat;
  endfunction

  // tile word w holds row tile w / C and column tile w % C, one tile row per bank
  function automatic int unsigned beat_of(int page, int unsigned word, int unsigned bank);
    int unsigned tiles = tiles_of(page);
    return ((word / tiles) * MEL_TILE + bank) * tiles + word % tiles;
  endfunction

  function automatic void start_task(int page);
    logic clear = coin(3);
    page_setup_valid = 1'b1;
    page_setup.page = page_t'(page);
    page_setup.dim128 = 1'($urandom);
    page_setup.clear = clear;
    dim128[page] = page_setup.dim128;
    for (int beat = 0; beat < MaxBeats; beat++) contents[page][beat] = '0;
    fill_order[page].delete();
    if (!clear) begin
      for (int beat = 0; beat < beats_of(page); beat++) fill_order[page].push_back(beat);
      fill_order[page].shuffle();
    end
    array_ops[page] = 20 + $urandom % 40;
    task_snapshots[page] = 0;
    fill_drain[page] = 3;
    phase[page] = PAGE_FILL;
    tasks_started++;
  endfunction

  function automatic int pick_page(phase_e wanted, int except = -1);
    int candidates[$];
    for (int page = 0; page < NumPages; page++) begin
      if (phase[page] == wanted && page != except) candidates.push_back(page);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  // write engine side and the read check
  always @(posedge clk) begin
    if (rst_n) begin
      if (read_pending) begin
        if (arr_rd_data !== read_expected) fail("array read data differs from the page contents");
        reads_checked++;
      end
      read_pending <= 1'b0;
      if (arr_rd_valid) begin
        for (int bank = 0; bank < MEL_TILE; bank++) begin
          read_expected[bank] <= contents[arr_rd_page][beat_of(arr_rd_page, arr_rd_word, bank)];
        end
        read_pending <= 1'b1;
      end

      if (previous_req_stall && !(wr_req_valid && wr_req == previous_req)) begin
        fail("spill request dropped or changed while stalled");
      end
      previous_req_stall = wr_req_valid && !wr_req_ready;
      previous_req = wr_req;
      if (previous_data_stall && !(wr_data_valid && wr_data.data == previous_data)) begin
        fail("spill data dropped or changed while stalled");
      end
      previous_data_stall = wr_data_valid && !wr_data_ready;
      previous_data = wr_data.data;

      if (wr_req_valid && wr_req_ready) begin
        if (spill_page < 0 || spill_req_seen) begin
          fail("spill request outside a spill");
        end else begin
          if (wr_req.addr != spill_addr[spill_page] || wr_req.job != 5'(spill_job[spill_page]) ||
              wr_req.beats != 11'(beats_of(
                  spill_page
              ))) begin
            fail($sformatf(
                 "spill request addr %h beats %0d job %0d", wr_req.addr, wr_req.beats, wr_req.job));
          end
          spill_req_seen = 1'b1;
        end
      end

      // after the first read the skid buffer keeps a beat on offer every cycle
      if (spill_page >= 0 && !spill_all_seen && cycle >= spill_start + 3 && !wr_data_valid) begin
        fail($sformatf("no spill beat on offer %0d cycles into the spill", cycle - spill_start));
      end

      if (wr_data_valid && wr_data_ready) begin
        if (spill_page < 0 || spill_all_seen) begin
          fail("spill beat outside a spill");
        end else begin
          if (wr_data.strb != '1) fail("spill beat with partial strobes");
          if (wr_data.data != contents[spill_page][spill_beats_seen]) begin
            fail($sformatf("spill beat %0d of page %0d differs", spill_beats_seen, spill_page));
          end
          spill_beats_seen++;
          beats_spilled++;
          if (spill_beats_seen == beats_of(spill_page)) spill_all_seen = 1'b1;
        end
      end

      if (spill_done_valid) begin
        if (spill_page < 0 || !spill_req_seen || !spill_all_seen) begin
          fail("spill_done before the request and every beat were taken");
        end else begin
          if (spill_done_page != page_t'(spill_page)) fail("spill_done for another page");
          if (spill_snapshot) begin
            phase[spill_page] = PAGE_ARRAY;
            array_ops[spill_page] += 5 + $urandom % 10;
            snapshots_done++;
          end else begin
            phase[spill_page] = PAGE_IDLE;
            tasks_done++;
          end
        end
        spill_page = -1;
      end
    end
  end

  task automatic step();
    int page;
    int write_page;
    int new_page = -1;

    page_setup_valid = 1'b0;
    arr_rd_valid = 1'b0;
    arr_wr_valid = 1'b0;
    rd_beat_valid = 1'b0;
    rd_beat = '0;
    spill_valid = 1'b0;
    arr_rd_page = page_t'($urandom);
    arr_wr_page = page_t'($urandom);
    arr_rd_word = word_t'($urandom);

    // the last fill beat lands one cycle after the bus, so the array waits for it
    for (int other = 0; other < NumPages; other++) begin
      if (phase[other] == PAGE_FILL && fill_order[other].size() == 0) begin
        fill_drain[other]--;
        if (fill_drain[other] == 0) phase[other] = PAGE_ARRAY;
      end
    end

    // new task on an idle page
    if (tasks_started < task_count && coin(4)) begin
      new_page = pick_page(PAGE_IDLE);
      if (new_page >= 0) start_task(new_page);
    end

    // fill beats in any order, with beats for other units between them
    if (coin(6)) begin
      rd_beat_valid = 1'b1;
      rd_beat.dst = mel_rd_dst_e'(coin(2) ? MEL_RD_ZNORM : MEL_RD_TOKEN);
      rd_beat.dst_idx = 6'($urandom);
      rd_beat.dst_off = 10'($urandom);
      rd_beat.data = random_beat();
      foreign_beats++;
    end else begin
      page = pick_page(PAGE_FILL, new_page);
      if (page >= 0 && fill_order[page].size() != 0 && !coin(4)) begin
        int unsigned beat = fill_order[page].pop_front();
        rd_beat_valid = 1'b1;
        rd_beat.dst = MEL_RD_STATE;
        rd_beat.dst_idx = 6'(page);
        rd_beat.dst_off = 10'(beat);
        rd_beat.err = coin(50);
        rd_beat.data = random_beat();
        contents[page][beat] = rd_beat.data;
        beats_filled++;
        if (fill_order[page].size() == 0) fill_drain[page] = 3;
      end
    end

    // array reads and writes, never one word of one page in the same cycle
    page = pick_page(PAGE_ARRAY);
    if (page >= 0 && coin(2)) begin
      arr_rd_valid = 1'b1;
      arr_rd_page  = page_t'(page);
      arr_rd_word  = word_t'($urandom % (tiles_of(page) * tiles_of(page)));
    end
    write_page = pick_page(PAGE_ARRAY);
    if (write_page >= 0 && coin(2)) begin
      word_t word = word_t'($urandom % (tiles_of(write_page) * tiles_of(write_page)));
      if (!(arr_rd_valid && arr_rd_page == page_t'(write_page) && arr_rd_word == word)) begin
        arr_wr_valid = 1'b1;
        arr_wr_page  = page_t'(write_page);
        arr_wr_word  = word;
        for (int bank = 0; bank < MEL_TILE; bank++) begin
          arr_wr_data[bank] = random_beat();
          contents[write_page][beat_of(write_page, word, bank)] = arr_wr_data[bank];
        end
        if (array_ops[write_page] != 0) array_ops[write_page]--;
      end
    end
    for (int other = 0; other < NumPages; other++) begin
      if (phase[other] == PAGE_ARRAY && array_ops[other] == 0 &&
          !(arr_rd_valid && arr_rd_page == page_t'(other))) begin
        phase[other] = PAGE_SPILL_WAIT;
      end
    end

    // one spill at a time, a snapshot of a page that goes on with its array work now and then
    if (spill_ready && spill_page < 0) begin
      logic snapshot = 1'b0;
      page = -1;
      if (coin(snapshot_one_in)) begin
        page = pick_page(coin(2) ? PAGE_ARRAY : PAGE_SPILL_WAIT);
        if (page >= 0 && (task_snapshots[page] == MaxSnapshots ||
                          (arr_rd_valid && arr_rd_page == page_t'(page)) ||
                          (arr_wr_valid && arr_wr_page == page_t'(page)))) begin
          page = -1;
        end
        snapshot = page >= 0;
      end
      if (page < 0) page = pick_page(PAGE_SPILL_WAIT);
      if (page >= 0) begin
        spill_valid = 1'b1;
        spill = '0;
        spill.snapshot = snapshot;
        spill.page = page_t'(page);
        spill.dim128 = dim128[page];
        spill.job = 5'($urandom);
        spill.state_addr = {$urandom, $urandom} & ~64'h3F;
        spill.z_addr = {$urandom, $urandom};
        spill_job[page] = spill.job;
        spill_addr[page] = spill.state_addr;
        phase[page] = snapshot ? PAGE_SNAPSHOT : PAGE_SPILL;
        spill_snapshot = snapshot;
        if (snapshot) task_snapshots[page]++;
        spill_page = page;
        spill_req_seen = 1'b0;
        spill_all_seen = 1'b0;
        spill_beats_seen = 0;
        spill_start = cycle;
      end
    end

    wr_req_ready  = coin(req_ready_one_in);
    wr_data_ready = !coin(data_stall_one_in);
  endtask

  task automatic restart();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    cycle += 2;
    for (int page = 0; page < NumPages; page++) begin
      phase[page]  = PAGE_IDLE;
      dim128[page] = 1'b0;
      for (int beat = 0; beat < MaxBeats; beat++) contents[page][beat] = '0;
    end
    spill_page = -1;
    read_pending = 1'b0;
    previous_req_stall = 1'b0;
    previous_data_stall = 1'b0;
    tasks_started = tasks_done;
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned watchdog_cycles;

    void'($value$plusargs("tasks=%d", task_count));
    void'($value$plusargs("snapshot=%d", snapshot_one_in));
    if ($test$plusargs("reset")) reset_at = 2000 + $urandom % 3000;
    watchdog_cycles = task_count * 6000 + 5000;
    fork
      begin
        repeat (watchdog_cycles) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", watchdog_cycles);
        $fatal(1, "watchdog");
      end
    join_none

    for (int page = 0; page < NumPages; page++) begin
      phase[page]  = PAGE_IDLE;
      dim128[page] = 1'b0;
      for (int beat = 0; beat < MaxBeats; beat++) contents[page][beat] = '0;
    end

    // a read of an unused page and a setup in the first cycle after reset
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    arr_rd_valid = 1'b1;
    arr_rd_page = page_t'(1);
    arr_rd_word = '0;
    start_task(0);
    @(posedge clk);
    #1;
    cycle++;

    while (tasks_done < task_count) begin
      step();
      @(posedge clk);
      #1;
      cycle++;
      if (reset_at != 0 && cycle == reset_at) restart();
    end

    repeat (8) @(posedge clk);
    if (wr_req_valid || wr_data_valid || !spill_ready) fail("spill activity after the last task");
    $display(
        "%0d tasks, %0d snapshots, %0d reads, %0d fill beats, %0d foreign beats, %0d spill beats",
        tasks_done, snapshots_done, reads_checked, beats_filled, foreign_beats, beats_spilled);
    if (snapshot_one_in != 0 && snapshots_done == 0) fail("no snapshot spill was taken");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "sbuf test failed");
    end
  end

endmodule
