module tb_array;

  import mel_pkg::*;
  import mel_model_dpi::*;

  typedef logic [31:0] word_t;
  typedef logic [MEL_PAGE_W-1:0] page_t;

  typedef struct {
    longint unsigned due;
    mel_opnd_t beat;
  } timed_opnd_t;

  typedef struct {
    page_t page;
    logic [MEL_TWORD_W-1:0] word;
    mel_tile_t data;
  } tile_write_t;

  typedef struct {
    page_t page;
    int unsigned write_end;
  } pass_record_t;

  localparam int unsigned NumPages = MEL_CFG_DEFAULT.num_pages;
  localparam int unsigned MaxDim = MEL_MAX_DIM;
  localparam int unsigned MaxWords = 64;
  localparam int unsigned HoldLimit = 16;
  localparam int unsigned MaxPrinted = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // dut
  logic pass_ready;
  logic [15:0] page_hold;
  logic pass_start = 1'b0;
  mel_pass_t pass = '0;
  logic opnd_valid = 1'b0;
  mel_opnd_t opnd = '0;
  logic sbuf_rd_valid;
  page_t sbuf_rd_page;
  logic [MEL_TWORD_W-1:0] sbuf_rd_word;
  mel_tile_t sbuf_rd_data = '0;
  logic sbuf_wr_valid;
  page_t sbuf_wr_page;
  logic [MEL_TWORD_W-1:0] sbuf_wr_word;
  mel_tile_t sbuf_wr_data;
  logic readout_valid;
  mel_readout_t readout;
  logic pass_done_valid;
  page_t pass_done_page;
  logic busy;

  mel_array u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pass_ready     (pass_ready),
      .page_hold      (page_hold),
      .pass_start     (pass_start),
      .pass           (pass),
      .opnd_valid     (opnd_valid),
      .opnd           (opnd),
      .sbuf_rd_valid  (sbuf_rd_valid),
      .sbuf_rd_page   (sbuf_rd_page),
      .sbuf_rd_word   (sbuf_rd_word),
      .sbuf_rd_data   (sbuf_rd_data),
      .sbuf_wr_valid  (sbuf_wr_valid),
      .sbuf_wr_page   (sbuf_wr_page),
      .sbuf_wr_word   (sbuf_wr_word),
      .sbuf_wr_data   (sbuf_wr_data),
      .readout_valid  (readout_valid),
      .readout        (readout),
      .pass_done_valid(pass_done_valid),
      .pass_done_page (pass_done_page),
      .busy           (busy)
  );

  // test settings
  string scenario = "mixed";
  int unsigned pass_count = 200;
  int unsigned special_one_in = 400;
  int unsigned gap_one_in = 8;
  int unsigned same_page_one_in = 3;
  int unsigned retask_one_in = 0;
  int unsigned zero_column_one_in = 6;
  int unsigned reset_at = 0;
  int dim_choice = -1;

  // state buffer model and the reference state
  mel_tile_t memory[NumPages][MaxWords];
  word_t reference[NumPages][MaxDim][MaxDim];
  logic page_dim128[NumPages];
  logic write_pending[NumPages][MaxWords];
  int unsigned in_flight[NumPages];
  longint unsigned last_start[NumPages];
  logic started_ever[NumPages];

  // expectations in pass order
  timed_opnd_t opnd_queue[$];
  tile_write_t write_queue[$];
  mel_readout_t readout_queue[$];
  pass_record_t done_queue[$];

  longint unsigned cycle = 0;
  longint unsigned previous_start = 0;
  int unsigned previous_tiles = 0;
  logic any_start = 1'b0;
  int unsigned errors = 0;
  int unsigned passes_started = 0;
  int unsigned tiles_started = 0;
  int unsigned busy_cycles = 0;
  int unsigned writes_checked = 0;
  int unsigned writes_planned = 0;
  int unsigned readouts_checked = 0;
  int unsigned dones_checked = 0;
  int unsigned specials_used = 0;
  int unsigned zero_columns = 0;
  longint unsigned nonfinite_states = 0;
  int unsigned negative_zero_readouts = 0;

  // page_hold seen per cycle, and the first-tile timing of each pass
  logic [15:0] hold_history[64];
  longint unsigned start_cycles[NumPages][$];
  longint unsigned first_reads[NumPages][$];

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxPrinted) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic coin(int unsigned one_in);
    return (one_in != 0) && (($urandom % one_in) == 0);
  endfunction

  function automatic word_t special_value();
    case ($urandom % 12)
      0: return 32'h0000_0000;
      1: return 32'h8000_0000;
      2: return 32'h7F80_0000;
      3: return 32'hFF80_0000;
      4: return 32'h7FC0_0000;
      5: return {1'($urandom), 8'hFF, 23'($urandom) | 23'd1};
      6: return {1'($urandom), 8'h00, 23'($urandom)};
      7: return {1'($urandom), 8'hFE, 23'($urandom)};
      8: return {1'($urandom), 8'h01, 23'($urandom)};
      9: return {1'($urandom), 8'd127, 23'd0};
      10: return {1'($urandom), 8'($urandom % 20 + 1), 23'($urandom)};
      default: return {1'($urandom), 8'(235 + $urandom % 20), 23'($urandom)};
    endcase
  endfunction

  // decay mostly in (0, 1], the rest of moderate size so that a state stays finite
  function automatic word_t random_value(int low, int high, logic positive = 1'b0);
    if (coin(special_one_in)) begin
      specials_used++;
      return special_value();
    end
    return {positive ? 1'b0 : 1'($urandom), 8'(low + $urandom % (high - low + 1)), 23'($urandom)};
  endfunction

  function automatic word_t random_decay();
    if (coin(8)) return 32'h3F80_0000;
    return random_value(120, 126, 1'b1);
  endfunction

  function automatic int unsigned dim_of(logic dim128);
    return dim128 ? 128 : 64;
  endfunction

  function automatic logic [MEL_TWORD_W-1:0] tile_word(int r, int c, logic dim128);
    return MEL_TWORD_W'(r * (dim_of(dim128) / MEL_TILE) + c);
  endfunction

  // new contents and dimension for an idle page
  function automatic void setup_page(int page, logic dim128);
    int unsigned dim = dim_of(dim128);
    int unsigned tiles = dim / MEL_TILE;
    page_dim128[page] = dim128;
    for (int row = 0; row < dim; row++) begin
      for (int col = 0; col < dim; col++) begin
        reference[page][row][col] = random_value(110, 135);
      end
    end
    for (int r = 0; r < tiles; r++) begin
      for (int c = 0; c < tiles; c++) begin
        for (int i = 0; i < MEL_TILE; i++) begin
          for (int j = 0; j < MEL_TILE; j++) begin
            memory[page][tile_word(r, c, dim128)][i][j] = reference[page][16*r+i][16*c+j];
          end
        end
      end
    end
  endfunction

  function automatic logic pick_dim();
    if (dim_choice == 64) return 1'b0;
    if (dim_choice == 128) return 1'b1;
    return 1'($urandom);
  endfunction

  // one token through the reference: expected writes, readouts and the operand beats
  function automatic void model_pass(int page, longint unsigned start);
    logic dim128 = page_dim128[page];
    int unsigned dim = dim_of(dim128);
    int unsigned tiles = dim / MEL_TILE;
    word_t k[MaxDim];
    word_t a[MaxDim];
    word_t q[MaxDim];
    word_t v[MaxDim];
    word_t sum[MaxDim];
    word_t product[MEL_TILE];
    word_t partial;
    int n = 0;

    for (int index = 0; index < dim; index++) begin
      k[index] = random_value(118, 130);
      a[index] = random_decay();
      q[index] = random_value(118, 130);
      v[index] = random_value(118, 130);
    end

    // state update first, since a signed-zero pass picks q from the new state
    for (int r = 0; r < tiles; r++) begin
      for (int c = 0; c < tiles; c++) begin
        tile_write_t write;
        write.page = page_t'(page);
        write.word = tile_word(r, c, dim128);
        for (int i = 0; i < MEL_TILE; i++) begin
          for (int j = 0; j < MEL_TILE; j++) begin
            int row = 16 * r + i;
            int col = 16 * c + j;
            word_t kv = mel_model_fp_mul(k[row], v[col]);
            reference[page][row][col] = mel_model_fp_fma(a[row], reference[page][row][col], kv);
            write.data[i][j] = reference[page][row][col];
          end
        end
        write_queue.push_back(write);
      end
    end

    // zeros of opposite sign to one column, whose readout is then -0
    if (coin(zero_column_one_in)) begin
      int unsigned column = $urandom % dim;
      for (int row = 0; row < dim; row++) begin
        q[row] = {~reference[page][row][column][31], 31'd0};
      end
      zero_columns++;
    end

    for (int r = 0; r < tiles; r++) begin
      for (int c = 0; c < tiles; c++) begin
        timed_opnd_t timed;
        timed.due = start + MEL_OPND_LAT + n;
        timed.beat = '0;
        timed.beat.page = page_t'(page);
        timed.beat.row_tile = 3'(r);
        timed.beat.col_tile = 3'(c);
        timed.beat.first = (n == 0);
        timed.beat.last = (n == tiles * tiles - 1);
        for (int m = 0; m < MEL_TILE; m++) begin
          timed.beat.k[m] = k[16*r+m];
          timed.beat.a[m] = a[16*r+m];
          timed.beat.q[m] = q[16*r+m];
          timed.beat.v[m] = v[16*c+m];
        end
        opnd_queue.push_back(timed);

        for (int j = 0; j < MEL_TILE; j++) begin
          int col = 16 * c + j;
          for (int i = 0; i < MEL_TILE; i++) begin
            product[i] = mel_model_fp_mul(q[16*r+i], reference[page][16*r+i][col]);
          end
          for (int width = MEL_TILE / 2; width >= 1; width /= 2) begin
            for (int m = 0; m < width; m++) begin
              product[m] = mel_model_fp_add(product[2*m], product[2*m+1]);
            end
          end
          partial  = product[0];
          sum[col] = (r == 0) ? partial : mel_model_fp_add(sum[col], partial);
        end
        n++;
      end
    end

    for (int c = 0; c < tiles; c++) begin
      mel_readout_t expected = '0;
      mel_vec16_t   expected_sum;
      expected.page = page_t'(page);
      expected.col_tile = 3'(c);
      expected.last = (c == tiles - 1);
      for (int j = 0; j < MEL_TILE; j++) expected_sum[j] = sum[16*c+j];
      expected.sum = expected_sum;
      readout_queue.push_back(expected);
    end
    writes_planned += tiles * tiles;
    done_queue.push_back('{page: page_t'(page), write_end: writes_planned});
  endfunction

  // a start of the page must be held until tile 0 of the previous pass is written
  function automatic void check_hold(int page);
    longint unsigned start;
    longint unsigned first_read;
    if (start_cycles[page].size() == 0 || first_reads[page].size() == 0) begin
      fail($sformatf("write of tile 0 of page %0d with no start or read", page));
      return;
    end
    start = start_cycles[page].pop_front();
    first_read = first_reads[page].pop_front();
    for (longint unsigned held = start + 1; held <= start + (cycle - first_read); held++) begin
      if (!hold_history[held%64][page]) begin
        fail($sformatf(
             "page_hold[%0d] low %0d cycles after a start, before tile 0 was written",
             page,
             held - start
             ));
      end
    end
  endfunction

  function automatic void flush_after_reset();
    opnd_queue.delete();
    write_queue.delete();
    readout_queue.delete();
    done_queue.delete();
    for (int page = 0; page < NumPages; page++) begin
      in_flight[page] = 0;
      started_ever[page] = 1'b0;
      for (int word = 0; word < MaxWords; word++) write_pending[page][word] = 1'b0;
      start_cycles[page].delete();
      first_reads[page].delete();
      setup_page(page, pick_dim());
    end
    any_start = 1'b0;
    busy_cycles = 0;
    tiles_started = 0;
    passes_started = 0;
    dones_checked = 0;
    writes_checked = 0;
    writes_planned = 0;
  endfunction

  // sbuf reads answer one cycle later, writes are checked against the reference in order
  always @(posedge clk) begin
    if (rst_n) begin
      if (busy) busy_cycles++;
      hold_history[cycle%64] = page_hold;

      if (sbuf_rd_valid) begin
        if (write_pending[sbuf_rd_page][sbuf_rd_word]) begin
          fail($sformatf(
               "wavefront: page %0d word %0d read before its write back", sbuf_rd_page, sbuf_rd_word
               ));
        end
        write_pending[sbuf_rd_page][sbuf_rd_word] = 1'b1;
        if (sbuf_rd_word == 0) first_reads[sbuf_rd_page].push_back(cycle);
        sbuf_rd_data <= memory[sbuf_rd_page][sbuf_rd_word];
      end else begin
        sbuf_rd_data <= 'x;
      end

      if (sbuf_wr_valid) begin
        if (!write_pending[sbuf_wr_page][sbuf_wr_word]) begin
          fail($sformatf("page %0d word %0d written without a read", sbuf_wr_page, sbuf_wr_word));
        end
        write_pending[sbuf_wr_page][sbuf_wr_word] = 1'b0;
        if (sbuf_wr_word == 0) check_hold(sbuf_wr_page);
        memory[sbuf_wr_page][sbuf_wr_word] = sbuf_wr_data;
        if (write_queue.size() == 0) begin
          fail("tile write with none expected");
        end else begin
          automatic tile_write_t expected = write_queue.pop_front();
          if (expected.page != sbuf_wr_page || expected.word != sbuf_wr_word) begin
            fail($sformatf(
                 "tile write to page %0d word %0d, expected page %0d word %0d",
                 sbuf_wr_page,
                 sbuf_wr_word,
                 expected.page,
                 expected.word
                 ));
          end
          for (int i = 0; i < MEL_TILE; i++) begin
            for (int j = 0; j < MEL_TILE; j++) begin
              if (sbuf_wr_data[i][j] !== expected.data[i][j]) begin
                fail($sformatf(
                     "page %0d word %0d state (%0d, %0d) is %08h, expected %08h",
                     sbuf_wr_page,
                     sbuf_wr_word,
                     i,
                     j,
                     sbuf_wr_data[i][j],
                     expected.data[i][j]
                     ));
              end
            end
          end
          for (int i = 0; i < MEL_TILE; i++) begin
            for (int j = 0; j < MEL_TILE; j++) begin
              if (expected.data[i][j][30:23] == 8'hFF) nonfinite_states++;
            end
          end
          writes_checked++;
        end
      end

      if (readout_valid) begin
        if (readout_queue.size() == 0) begin
          fail("readout with none expected");
        end else begin
          automatic mel_readout_t expected = readout_queue.pop_front();
          automatic mel_vec16_t   seen_sum = readout.sum;
          automatic mel_vec16_t   expected_sum = expected.sum;
          if (readout.page != expected.page || readout.col_tile != expected.col_tile ||
              readout.last != expected.last) begin
            fail($sformatf(
                 "readout page %0d column tile %0d last %0d, expected %0d %0d %0d",
                 readout.page,
                 readout.col_tile,
                 readout.last,
                 expected.page,
                 expected.col_tile,
                 expected.last
                 ));
          end
          for (int j = 0; j < MEL_TILE; j++) begin
            if (seen_sum[j] !== expected_sum[j]) begin
              fail($sformatf(
                   "readout page %0d column %0d is %08h, expected %08h",
                   readout.page,
                   16 * readout.col_tile + j,
                   seen_sum[j],
                   expected_sum[j]
                   ));
            end
            if (expected_sum[j] == 32'h8000_0000) negative_zero_readouts++;
          end
          readouts_checked++;
        end
      end

      if (pass_done_valid) begin
        if (done_queue.size() == 0) begin
          fail("pass_done with no pass running");
        end else begin
          automatic pass_record_t expected = done_queue.pop_front();
          if (pass_done_page != expected.page) begin
            fail($sformatf("pass_done for page %0d, expected %0d", pass_done_page, expected.page));
          end
          if (writes_checked < expected.write_end) begin
            fail($sformatf("pass_done for page %0d before its last tile was written", expected.page
                 ));
          end
          in_flight[expected.page]--;
          dones_checked++;
        end
      end
    end
  end

  // pass starts and operand beats
  task automatic drive();
    int next_page = -1;
    int streak_page = 0;
    int unsigned planned = 0;

    while (planned < pass_count || write_queue.size() != 0 || readout_queue.size() != 0 ||
           done_queue.size() != 0) begin
      @(posedge clk);
      #1;
      cycle++;
      pass_start = 1'b0;
      pass = '0;

      // reset in mid-traffic, then a start in the first cycle after it
      if (reset_at != 0 && cycle == reset_at) begin
        rst_n = 1'b0;
        opnd_valid = 1'b0;
        repeat (3) @(posedge clk);
        #1;
        cycle += 3;
        flush_after_reset();
        rst_n = 1'b1;
        next_page = 0;
      end

      if (planned < pass_count && next_page < 0) begin
        if (coin(same_page_one_in)) begin
          next_page = streak_page;
        end else begin
          next_page = $urandom % NumPages;
        end
        if (coin(retask_one_in) && in_flight[next_page] == 0) begin
          setup_page(next_page, pick_dim());
        end
      end

      // the array must take a pass as soon as the previous one has issued its tiles
      if (any_start && cycle >= previous_start + previous_tiles && !pass_ready) begin
        fail("pass_ready low after the previous pass issued its tiles");
      end
      for (int page = 0; page < NumPages; page++) begin
        if (started_ever[page] && cycle >= last_start[page] + HoldLimit && page_hold[page]) begin
          fail($sformatf("page_hold[%0d] still high %0d cycles after its start", page, HoldLimit));
        end
      end
      for (int page = NumPages; page < 16; page++) begin
        if (page_hold[page]) fail("page_hold set past the last page");
      end

      if (next_page >= 0 && pass_ready && !page_hold[next_page] &&
          (reset_at != 0 && cycle == reset_at + 3 || !coin(
              gap_one_in
          ))) begin
        pass_start = 1'b1;
        pass.page = page_t'(next_page);
        pass.dim128 = page_dim128[next_page];
        pass.job = 5'($urandom);
        pass.buf_idx = 5'($urandom);
        pass.out_addr = {$urandom, $urandom};
        pass.last = coin(4);
        model_pass(next_page, cycle);
        previous_start = cycle;
        previous_tiles = (dim_of(page_dim128[next_page]) / MEL_TILE) ** 2;
        any_start = 1'b1;
        last_start[next_page] = cycle;
        start_cycles[next_page].push_back(cycle);
        started_ever[next_page] = 1'b1;
        in_flight[next_page]++;
        tiles_started += previous_tiles;
        passes_started++;
        planned++;
        streak_page = next_page;
        next_page   = -1;
      end

      if (opnd_queue.size() != 0 && opnd_queue[0].due == cycle) begin
        timed_opnd_t timed = opnd_queue.pop_front();
        opnd_valid = 1'b1;
        opnd = timed.beat;
      end else begin
        opnd_valid = 1'b0;
        opnd = mel_opnd_t'({$urandom, $urandom, $urandom, $urandom});
      end
    end
  endtask

  // pipeline must be empty at the end
  task automatic drain();
    repeat (64) begin
      @(posedge clk);
      cycle++;
      if (sbuf_rd_valid || sbuf_wr_valid || readout_valid || pass_done_valid || busy) begin
        fail("activity after the last pass");
      end
    end
    for (int page = 0; page < NumPages; page++) begin
      int unsigned tiles = dim_of(page_dim128[page]) / MEL_TILE;
      for (int r = 0; r < tiles; r++) begin
        for (int c = 0; c < tiles; c++) begin
          for (int i = 0; i < MEL_TILE; i++) begin
            for (int j = 0; j < MEL_TILE; j++) begin
              if (memory[page][tile_word(
                      r, c, page_dim128[page]
                  )][i][j] !== reference[page][16*r+i][16*c+j]) begin
                fail($sformatf(
                     "final state of page %0d differs at (%0d, %0d)", page, 16 * r + i, 16 * c + j
                     ));
              end
            end
          end
        end
      end
    end
  endtask

  initial begin
    int unsigned watchdog_cycles;

    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("passes=%d", pass_count));
    case (scenario)
      "d128": begin
        dim_choice = 128;
        gap_one_in = 6;
      end
      "d64": begin
        dim_choice = 64;
        same_page_one_in = 2;
        gap_one_in = 10;
      end
      "specials": begin
        special_one_in = 12;
        retask_one_in  = 3;
      end
      "reset": begin
        retask_one_in = 6;
        reset_at = 300 + $urandom % 400;
      end
      default: begin
        retask_one_in = 4;
        gap_one_in = 12;
      end
    endcase

    for (int page = 0; page < NumPages; page++) begin
      setup_page(page, pick_dim());
      in_flight[page] = 0;
      started_ever[page] = 1'b0;
      for (int word = 0; word < MaxWords; word++) write_pending[page][word] = 1'b0;
    end

    watchdog_cycles = pass_count * 80 + 2000;
    fork
      begin
        repeat (watchdog_cycles) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", watchdog_cycles);
        $fatal(1, "watchdog");
      end
    join_none

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    drive();
    drain();

    if (busy_cycles != tiles_started) begin
      fail($sformatf("busy on %0d cycles for %0d tiles", busy_cycles, tiles_started));
    end
    if (dones_checked != passes_started) begin
      fail($sformatf("%0d pass_done for %0d passes", dones_checked, passes_started));
    end

    $display("scenario %s: %0d passes, %0d tiles, %0d writes, %0d readouts, %0d specials", scenario,
             passes_started, tiles_started, writes_checked, readouts_checked, specials_used);
    $display("%0d signed-zero passes, %0d readouts of -0, %0d of %0d states written not finite",
             zero_columns, negative_zero_readouts, nonfinite_states, writes_checked * 256);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "array test failed");
    end
  end

endmodule
