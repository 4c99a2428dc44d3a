module mel_sbuf
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type page_setup_t = mel_page_setup_t,
    parameter type rd_beat_t = mel_rd_beat_t,
    parameter type spill_t = mel_spill_t,
    parameter type wr_req_t = mel_wr_req_t,
    parameter type wr_data_t = mel_wr_data_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          page_setup_valid,
    input  page_setup_t                   page_setup,
    // array tile ports
    input  logic                          arr_rd_valid,
    input  logic        [ MEL_PAGE_W-1:0] arr_rd_page,
    input  logic        [MEL_TWORD_W-1:0] arr_rd_word,
    output mel_tile_t                     arr_rd_data,
    input  logic                          arr_wr_valid,
    input  logic        [ MEL_PAGE_W-1:0] arr_wr_page,
    input  logic        [MEL_TWORD_W-1:0] arr_wr_word,
    input  mel_tile_t                     arr_wr_data,
    // fill beats from the read engine
    input  logic                          rd_beat_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the beat error is seen by mel_sched on the done bus
    input  rd_beat_t                      rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    // spill toward the write engine
    input  logic                          spill_valid,
    output logic                          spill_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the z address is for mel_norm, the kind for the checks
    input  spill_t                        spill,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          wr_req_valid,
    input  logic                          wr_req_ready,
    output wr_req_t                       wr_req,
    output logic                          wr_data_valid,
    input  logic                          wr_data_ready,
    output wr_data_t                      wr_data,
    output logic                          spill_done_valid,
    output logic        [ MEL_PAGE_W-1:0] spill_done_page
);

  localparam int unsigned NumPages = CFG.num_pages;
  localparam int unsigned Words = 2 ** MEL_TWORD_W;
  localparam int unsigned SkidDepth = 4;
  localparam int unsigned SkidCountWidth = $clog2(SkidDepth + 1);
  localparam int unsigned IndexWidth = (NumPages > 1) ? $clog2(NumPages) : 1;

  typedef logic [MEL_PAGE_W-1:0] page_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [MEL_TWORD_W-1:0] word_t;
  typedef logic [3:0] bank_t;
  typedef logic [MEL_BEATS_W-1:0] beats_t;

  // page setup and the cleared-word mask
  logic page_dim128[NumPages];
  logic [Words-1:0] word_valid[NumPages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int page = 0; page < NumPages; page++) begin
        page_dim128[page] <= 1'b0;
        word_valid[page]  <= '0;
      end
    end else begin
      for (int page = 0; page < NumPages; page++) begin
        if (page_setup_valid && 32'(page_setup.page) == page) begin
          page_dim128[page] <= page_setup.dim128;
          word_valid[page]  <= page_setup.clear ? '0 : '1;
        end else if (arr_wr_valid && 32'(arr_wr_page) == page) begin
          word_valid[page][arr_wr_word] <= 1'b1;
        end
      end
    end
  end

  // fill beats, registered before the bank write
  logic fill_hit;
  page_t fill_page_in;
  logic fill_valid;
  page_t fill_page;
  bank_t fill_bank;
  word_t fill_word;
  mel_beat_t fill_data;

  assign fill_page_in = rd_beat.dst_idx[MEL_PAGE_W-1:0];
  assign fill_hit = rd_beat_valid && rd_beat.dst == MEL_RD_STATE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
    end else begin
      fill_valid <= fill_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_hit) begin
      fill_page <= fill_page_in;
      fill_bank <= mel_state_bank(rd_beat.dst_off, page_dim128[index_t'(fill_page_in)]);
      fill_word <= mel_state_word(rd_beat.dst_off, page_dim128[index_t'(fill_page_in)]);
      fill_data <= rd_beat.data;
    end
  end

  // spill control
  logic spill_active;
  page_t spill_page;
  logic spill_dim128;
  beats_t spill_beats;
  beats_t issue_count;
  beats_t sent_count;
  logic req_done;
  logic data_done;
  logic spill_read;
  bank_t spill_bank;
  word_t spill_word;
  logic read_inflight;
  bank_t inflight_bank;
  logic inflight_valid_word;

  logic skid_push_ready;
  logic [SkidCountWidth-1:0] skid_count;
  mel_beat_t skid_push_data;
  mel_beat_t skid_pop_data;
  logic data_fire;
  logic last_beat_fire;

  assign spill_ready = !spill_active;
  assign spill_beats = spill_dim128 ? beats_t'(1024) : beats_t'(256);
  assign spill_bank = mel_state_bank(issue_count[MEL_DSTOFF_W-1:0], spill_dim128);
  assign spill_word = mel_state_word(issue_count[MEL_DSTOFF_W-1:0], spill_dim128);

  // a read is issued only when its beat is sure of a skid slot, counting the one in flight
  assign spill_read = spill_active && (issue_count != spill_beats) &&
      (32'(skid_count) + 32'(read_inflight) < SkidDepth);

  assign data_fire = wr_data_valid && wr_data_ready;
  assign last_beat_fire = data_fire && (sent_count == spill_beats - beats_t'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_active <= 1'b0;
      spill_page <= '0;
      spill_dim128 <= 1'b0;
      issue_count <= '0;
      sent_count <= '0;
      req_done <= 1'b0;
      data_done <= 1'b0;
      read_inflight <= 1'b0;
      inflight_bank <= '0;
      inflight_valid_word <= 1'b0;
      wr_req_valid <= 1'b0;
      wr_req <= '0;
      spill_done_valid <= 1'b0;
      spill_done_page <= '0;
    end else begin
      spill_done_valid <= 1'b0;
      read_inflight <= spill_read;
      if (spill_read) begin
        issue_count <= issue_count + beats_t'(1);
        inflight_bank <= spill_bank;
        inflight_valid_word <= word_valid[index_t'(spill_page)][spill_word];
      end
      if (spill_valid && spill_ready) begin
        spill_active <= 1'b1;
        spill_page <= spill.page;
        spill_dim128 <= spill.dim128;
        issue_count <= '0;
        sent_count <= '0;
        req_done <= 1'b0;
        data_done <= 1'b0;
        wr_req_valid <= 1'b1;
        wr_req <= '0;
        wr_req.addr <= spill.state_addr;
        wr_req.beats <= spill.dim128 ? beats_t'(1024) : beats_t'(256);
        wr_req.job <= spill.job;
      end else if (spill_active) begin
        if (wr_req_valid && wr_req_ready) begin
          wr_req_valid <= 1'b0;
          req_done <= 1'b1;
        end
        if (data_fire) begin
          sent_count <= sent_count + beats_t'(1);
        end
        if (last_beat_fire) begin
          data_done <= 1'b1;
        end
        if (req_done && data_done) begin
          spill_active <= 1'b0;
          spill_done_valid <= 1'b1;
          spill_done_page <= spill_page;
        end
      end
    end
  end

  // page RAMs, 16 banks each
  mel_beat_t bank_rd_data[NumPages][MEL_TILE];

  for (genvar page = 0; page < NumPages; page++) begin : g_page
    logic arr_rd_hit;
    logic arr_wr_hit;
    logic spill_hit;
    logic fill_page_hit;

    assign arr_rd_hit = arr_rd_valid && 32'(arr_rd_page) == page;
    assign arr_wr_hit = arr_wr_valid && 32'(arr_wr_page) == page;
    assign spill_hit = spill_read && 32'(spill_page) == page;
    assign fill_page_hit = fill_valid && 32'(fill_page) == page;

    for (genvar bank = 0; bank < MEL_TILE; bank++) begin : g_bank
      logic wr_en;
      word_t wr_addr;
      mel_beat_t wr_data_bank;
      logic rd_en;
      word_t rd_addr;

      assign wr_en = arr_wr_hit || (fill_page_hit && 32'(fill_bank) == bank);
      assign wr_addr = arr_wr_hit ? arr_wr_word : fill_word;
      assign wr_data_bank = arr_wr_hit ? arr_wr_data[bank] : fill_data;
      assign rd_en = arr_rd_hit || (spill_hit && 32'(spill_bank) == bank);
      assign rd_addr = arr_rd_hit ? arr_rd_word : spill_word;

      mel_ram_1r1w #(
          .WIDTH(MEL_AXI_DATA_W),
          .DEPTH(Words)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data_bank),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(bank_rd_data[page][bank])
      );
    end
  end

  // array read data, zero where the word was cleared
  index_t arr_rd_page_q;
  logic   arr_rd_valid_word;

  always_ff @(posedge clk) begin
    if (arr_rd_valid) begin
      arr_rd_page_q <= index_t'(arr_rd_page);
      arr_rd_valid_word <= word_valid[index_t'(arr_rd_page)][arr_rd_word];
    end
  end

  always_comb begin
    for (int bank = 0; bank < MEL_TILE; bank++) begin
      arr_rd_data[bank] = arr_rd_valid_word ? bank_rd_data[arr_rd_page_q][bank] : '0;
    end
  end

  // spill beats through the skid buffer
  assign skid_push_data = inflight_valid_word ? bank_rd_data[index_t'(spill_page)][inflight_bank] : '0;

  mel_fifo #(
      .T    (mel_beat_t),
      .DEPTH(SkidDepth)
  ) u_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_inflight),
      .push_ready(skid_push_ready),
      .push_data (skid_push_data),
      .pop_valid (wr_data_valid),
      .pop_ready (wr_data_ready),
      .pop_data  (skid_pop_data),
      .count     (skid_count)
  );

  assign wr_data.data = skid_pop_data;
  assign wr_data.strb = '1;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  // a page stays with its head after a snapshot spill and is let go by the last spill
  logic [NumPages-1:0] page_released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_released <= '0;
    end else begin
      for (int page = 0; page < NumPages; page++) begin
        if (page_setup_valid && 32'(page_setup.page) == page) begin
          page_released[page] <= 1'b0;
        end else if (spill_valid && spill_ready && !spill.snapshot && 32'(spill.page) == page) begin
          page_released[page] <= 1'b1;
        end
      end
    end
  end

  a_released_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(arr_rd_valid && page_released[index_t'(arr_rd_page)]) &&
                   !(arr_wr_valid && page_released[index_t'(arr_wr_page)]) &&
                   !(fill_hit && page_released[index_t'(fill_page_in)]))
  else $error("mel_sbuf: array or fill access to a page after its last spill");

  a_spill_held_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   spill_valid |-> !page_released[index_t'(spill.page)])
  else $error("mel_sbuf: spill of page %0d after its last spill", spill.page);

  a_spill_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) spill_valid |-> spill_ready)
  else $error("mel_sbuf: spill while a spill is running");

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req
  ))
  else $error("mel_sbuf: spill request dropped or changed before it was taken");

  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_inflight |-> skid_push_ready)
  else $error("mel_sbuf: spill beat with no skid slot");

  a_data_in_spill :
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_valid |-> spill_active)
  else $error("mel_sbuf: spill data outside a spill");

  a_data_count :
  assert property (@(posedge clk) disable iff (!rst_n) data_fire |-> sent_count < spill_beats)
  else $error("mel_sbuf: more spill beats than requested");

  a_array_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   arr_rd_valid && arr_wr_valid && arr_rd_page == arr_wr_page |->
                   arr_rd_word != arr_wr_word)
  else $error("mel_sbuf: array reads and writes word %0d of page %0d", arr_rd_word, arr_rd_page);

  a_fill_not_array :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_valid |-> !(arr_rd_valid && arr_rd_page == fill_page) &&
                   !(arr_wr_valid && arr_wr_page == fill_page))
  else $error("mel_sbuf: fill and array on page %0d", fill_page);

  a_spill_not_array :
  assert property (@(posedge clk) disable iff (!rst_n)
                   spill_active |-> !(arr_rd_valid && arr_rd_page == spill_page) &&
                   !(arr_wr_valid && arr_wr_page == spill_page))
  else $error("mel_sbuf: array access to page %0d while it is spilled", spill_page);

  a_spill_not_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
                   spill_active && fill_valid |-> fill_page != spill_page)
  else $error("mel_sbuf: fill beat for page %0d while it is spilled", spill_page);

  a_spill_not_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
                   spill_active && page_setup_valid |-> page_setup.page != spill_page)
  else $error("mel_sbuf: setup of page %0d while it is spilled", spill_page);

  a_setup_not_array :
  assert property (@(posedge clk) disable iff (!rst_n)
                   page_setup_valid && arr_wr_valid |-> page_setup.page != arr_wr_page)
  else $error("mel_sbuf: setup of page %0d while the array writes it", arr_wr_page);

  a_fill_page :
  assert property (@(posedge clk) disable iff (!rst_n) fill_hit |-> 32'(rd_beat.dst_idx) < NumPages)
  else $error("mel_sbuf: fill beat for page %0d past the last page", rd_beat.dst_idx);

  a_fill_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_hit && !page_dim128[index_t'(fill_page_in)] |-> rd_beat.dst_off < 10'd256)
  else $error("mel_sbuf: fill beat %0d past a d = 64 page", rd_beat.dst_off);

  a_array_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   arr_rd_valid && !page_dim128[index_t'(arr_rd_page)] |-> arr_rd_word < word_t'(16))
  else $error("mel_sbuf: array read of word %0d past a d = 64 page", arr_rd_word);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
