module tb_norm;

  import mel_pkg::*;
  import mel_model_dpi::*;

  localparam int unsigned NumPages = MEL_CFG_DEFAULT.num_pages;
  localparam int unsigned ReadoutDelay = 25;
  localparam fp32_t One = 32'h3F80_0000;
  localparam longint unsigned ScaleBase = 64'h4000_0000;

  typedef struct {
    int unsigned page;
    logic dim128;
    int unsigned job;
    longint unsigned out_addr;
    longint unsigned scale_addr;
    int unsigned buf_idx;
    logic fp8;
    logic [7:0] out8[128];
    fp32_t scale_word;
    fp32_t k[128];
    fp32_t a[128];
    fp32_t q[128];
    fp32_t column[128];
    bf16_t out[128];
    logic nonfinite;
    logic last;
    int unsigned due;
  } pass_rec_t;

  typedef struct {
    int unsigned  due;
    mel_readout_t readout;
  } readout_event_t;

  typedef struct {
    fp32_t value;
    int unsigned page;
    bit written;
    int limit;
  } scale_slot_t;

  typedef struct {
    bit scale;
    longint unsigned addr;
  } write_kind_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned max_cycles = 300_000;
  int unsigned errors = 0;
  string mode;
  int unsigned seed;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // dut
  logic page_setup_valid = 1'b0;
  mel_page_setup_t page_setup = '0;
  logic rd_beat_valid = 1'b0;
  mel_rd_beat_t rd_beat = '0;
  mel_prof_params_t prof_params[MEL_NUM_BUFS];
  logic pass_ready;
  logic pass_start = 1'b0;
  mel_pass_t pass = '0;
  logic opnd_valid = 1'b0;
  mel_opnd_t opnd = '0;
  logic readout_valid = 1'b0;
  mel_readout_t readout = '0;
  logic norm_done_valid;
  logic [MEL_PAGE_W-1:0] norm_done_page;
  logic nonfinite_valid;
  logic [MEL_JOB_W-1:0] nonfinite_job;
  logic out_req_valid;
  logic out_req_ready = 1'b0;
  mel_wr_req_t out_req;
  logic out_data_valid;
  logic out_data_ready = 1'b0;
  mel_wr_data_t out_data;
  logic spill_valid = 1'b0;
  logic spill_ready;
  mel_spill_t spill = '0;
  logic zs_req_valid;
  logic zs_req_ready = 1'b0;
  mel_wr_req_t zs_req;
  logic zs_data_valid;
  logic zs_data_ready = 1'b0;
  mel_wr_data_t zs_data;
  logic spill_done_valid;
  logic [MEL_PAGE_W-1:0] spill_done_page;

  mel_norm dut (
      .clk(clk),
      .rst_n(rst_n),
      .page_setup_valid(page_setup_valid),
      .page_setup(page_setup),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat(rd_beat),
      .prof_params(prof_params),
      .pass_ready(pass_ready),
      .pass_start(pass_start),
      .pass(pass),
      .opnd_valid(opnd_valid),
      .opnd(opnd),
      .readout_valid(readout_valid),
      .readout(readout),
      .norm_done_valid(norm_done_valid),
      .norm_done_page(norm_done_page),
      .nonfinite_valid(nonfinite_valid),
      .nonfinite_job(nonfinite_job),
      .out_req_valid(out_req_valid),
      .out_req_ready(out_req_ready),
      .out_req(out_req),
      .out_data_valid(out_data_valid),
      .out_data_ready(out_data_ready),
      .out_data(out_data),
      .spill_valid(spill_valid),
      .spill_ready(spill_ready),
      .spill(spill),
      .zs_req_valid(zs_req_valid),
      .zs_req_ready(zs_req_ready),
      .zs_req(zs_req),
      .zs_data_valid(zs_data_valid),
      .zs_data_ready(zs_data_ready),
      .zs_data(zs_data),
      .spill_done_valid(spill_done_valid),
      .spill_done_page(spill_done_page)
  );

  // reference
  int unsigned clamp_rows = 0;
  int unsigned beat_of_pass = 0;
  fp32_t z_model[NumPages][128];
  logic page_dim[NumPages];

  function automatic logic fp_is_nan(fp32_t f);
    return (f[30:23] == 8'hFF) && (f[22:0] != 23'd0);
  endfunction

  // ordered compare on sign and magnitude, zeros equal
  function automatic logic fp_value_less(fp32_t a, fp32_t b);
    longint left;
    longint right;
    left  = a[31] ? -longint'(a[30:0]) : longint'(a[30:0]);
    right = b[31] ? -longint'(b[30:0]) : longint'(b[30:0]);
    return left < right;
  endfunction

  function automatic fp32_t tree16(input fp32_t x0, x1, x2, x3, x4, x5, x6, x7, x8, x9, x10, x11,
                                   x12, x13, x14, x15);
    fp32_t l1[8];
    fp32_t l2[4];
    fp32_t l3[2];
    l1[0] = mel_model_fp_add(x0, x1);
    l1[1] = mel_model_fp_add(x2, x3);
    l1[2] = mel_model_fp_add(x4, x5);
    l1[3] = mel_model_fp_add(x6, x7);
    l1[4] = mel_model_fp_add(x8, x9);
    l1[5] = mel_model_fp_add(x10, x11);
    l1[6] = mel_model_fp_add(x12, x13);
    l1[7] = mel_model_fp_add(x14, x15);
    for (int m = 0; m < 4; m++) l2[m] = mel_model_fp_add(l1[2*m], l1[2*m+1]);
    for (int m = 0; m < 2; m++) l3[m] = mel_model_fp_add(l2[2*m], l2[2*m+1]);
    return mel_model_fp_add(l3[0], l3[1]);
  endfunction

  function automatic void model_pass(ref pass_rec_t rec);
    int dim;
    fp32_t u[16];
    fp32_t den;
    fp32_t recip;
    fp32_t eps;
    fp32_t o_row[128];
    int row_exp;
    mel_prof_params_t params;
    params = prof_params[rec.buf_idx];
    for (int j = 0; j < 128; j++) o_row[j] = '0;
    eps = params.eps;
    dim = rec.dim128 ? 128 : 64;
    for (int i = 0; i < dim; i++) begin
      z_model[rec.page][i] = mel_model_fp_fma(rec.a[i], z_model[rec.page][i], rec.k[i]);
    end
    den = '0;
    for (int r = 0; r < dim / 16; r++) begin
      fp32_t group;
      for (int m = 0; m < 16; m++)
      u[m] = mel_model_fp_mul(rec.q[16*r+m], z_model[rec.page][16*r+m]);
      group = tree16(
          u[0],
          u[1],
          u[2],
          u[3],
          u[4],
          u[5],
          u[6],
          u[7],
          u[8],
          u[9],
          u[10],
          u[11],
          u[12],
          u[13],
          u[14],
          u[15]
      );
      den = (r == 0) ? group : mel_model_fp_add(den, group);
    end
    den = mel_model_fp_add(den, eps);
    if (!fp_is_nan(den) && fp_value_less(den, eps)) den = eps;
    recip = mel_model_recip(den);
    rec.nonfinite = 1'b0;
    rec.fp8 = params.fp8_out;
    mel_model_fp8_row_begin();
    for (int j = 0; j < dim; j++) begin
      o_row[j] = params.norm_en ? mel_model_fp_mul(rec.column[j], recip) : rec.column[j];
      if (o_row[j][30:23] == 8'hFF) rec.nonfinite = 1'b1;
      rec.out[j] = 16'(mel_model_fp32_to_bf16(o_row[j], int'(params.round_tz)));
      mel_model_fp8_row_add(o_row[j]);
    end
    row_exp = mel_model_fp8_row_exp();
    if (row_exp == -126 && o_row.or() != 0) clamp_rows++;
    rec.scale_word = mel_model_fp8_scale_word(row_exp);
    for (int j = 0; j < dim; j++) begin
      rec.out8[j] = 8'(mel_model_fp8_narrow(o_row[j], row_exp, int'(params.round_tz)));
    end
  endfunction

  // value sources
  int unsigned special_percent = 0;
  int unsigned sum_sign = 0;

  function automatic fp32_t random_value(int unsigned low_exp, int unsigned high_exp,
                                         int sign_mode);
    fp32_t value;
    int unsigned pick;
    pick = $urandom_range(0, 999);
    if (pick < special_percent) return 32'h7F80_0000;
    if (pick < 2 * special_percent) return 32'hFF80_0000;
    if (pick < 3 * special_percent) return 32'h7FC0_0000;
    if (pick < 3 * special_percent + 20) return 32'h0000_0000;
    value[31] = (sign_mode < 0) ? 1'b1 : (sign_mode > 0) ? 1'b0 : 1'($urandom_range(0, 1));
    value[30:23] = 8'($urandom_range(low_exp, high_exp));
    value[22:0] = 23'($urandom);
    return value;
  endfunction

  // FP32 pattern of n * 2^e, n below 2^25, cut to a subnormal below 2^-126
  function automatic fp32_t exact_value(logic sign, longint n, int e);
    int lead;
    fp32_t value;
    if (n == 0) return {sign, 31'd0};
    lead = 0;
    for (int b = 0; b < 40; b++) if (n[b]) lead = b;
    value[31] = sign;
    if (lead + e + 127 >= 1) begin
      value[30:23] = 8'(lead + e + 127);
      value[22:0]  = 23'((n << (23 - lead)) & 64'h7F_FFFF);
    end else begin
      value[30:23] = 8'd0;
      value[22:0]  = (e + 149 >= 0) ? 23'(n << (e + 149)) : 23'(n >> -(e + 149));
    end
    return value;
  endfunction

  // E4M3 rounding points of a row with exponent s: ties, neighbours of ties and exact values
  function automatic fp32_t boundary_value(int s);
    int unsigned code;
    longint n;
    int e;
    int kind;
    code = $urandom_range(0, 125);
    kind = $urandom_range(0, 4);
    if (code[6:3] == 0) begin
      n = longint'(code[2:0]);
      e = -9;
    end else begin
      n = 8 + longint'(code[2:0]);
      e = int'(code[6:3]) - 10;
    end
    case (kind)
      0: return exact_value(1'($urandom_range(0, 1)), n, e + s);
      1: return exact_value(1'($urandom_range(0, 1)), 2 * n + 1, e - 1 + s);
      2: return exact_value(1'($urandom_range(0, 1)), ((2 * n + 1) << 12) + 1, e - 13 + s);
      3: return exact_value(1'($urandom_range(0, 1)), ((2 * n + 1) << 12) - 1, e - 13 + s);
      default: return exact_value(1'($urandom_range(0, 1)), 1, -10 + s);
    endcase
  endfunction

  int unsigned fp8_rows = 0;

  // one row of a chosen shape, for the E4M3 edge cases
  function automatic void edge_row(inout fp32_t column[128]);
    int unsigned shape;
    int s;
    shape = $urandom_range(0, 7);
    for (int i = 0; i < 128; i++) column[i] = random_value(100, 140, 0);
    case (shape)
      0: for (int i = 0; i < 128; i++) column[i] = {1'($urandom_range(0, 1)), 31'd0};
      1: column[$urandom_range(0, 63)] = 32'h7FC0_0000;
      2:
      column[$urandom_range(0, 63)] = ($urandom_range(0, 1) == 1) ? 32'h7F80_0000 : 32'hFF80_0000;
      3: begin
        for (int i = 0; i < 128; i++) begin
          column[i] = random_value(1, 9, 0);
          if ($urandom_range(0, 3) == 0)
            column[i] = {1'($urandom_range(0, 1)), 8'd0, 23'($urandom)};
        end
      end
      4, 5: begin
        s = $urandom_range(0, 200) - 100;
        for (int i = 0; i < 128; i++) column[i] = boundary_value(s);
        column[$urandom_range(0, 63)] = exact_value(1'($urandom_range(0, 1)), 14, 5 + s);
      end
      6: begin
        s = -126;
        for (int i = 0; i < 128; i++) column[i] = boundary_value(s);
        column[$urandom_range(0, 63)] =
            exact_value(1'b0, 14 - longint'($urandom_range(0, 6)), 5 + s);
      end
      default: for (int i = 0; i < 128; i++) column[i] = random_value(0, 254, 0);
    endcase
  endfunction

  function automatic fp32_t random_decay();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 15) return 32'h0000_0000;
    if (pick < 35) return One;
    return {1'b0, 8'd126, 23'($urandom_range(23'h66_6666, 23'h7F_FFFF))};
  endfunction

  // passes in flight
  pass_rec_t started[$];
  pass_rec_t streaming[$];
  pass_rec_t writing[$];
  pass_rec_t requesting[$];
  int unsigned requests_accepted = 0;
  pass_rec_t finishing[$];
  readout_event_t readout_events[$];
  int unsigned stream_beat = 0;
  int unsigned passes_done = 0;
  int unsigned passes_written = 0;
  int unsigned nonfinite_seen = 0;
  int unsigned nonfinite_wanted = 0;
  int unsigned write_ready_percent = 70;
  int unsigned edge_percent = 0;
  int unsigned page_open[NumPages];
  longint unsigned scale_pending[NumPages][$];
  scale_slot_t scale_expect[longint unsigned];
  write_kind_t write_order[$];
  int unsigned beats_owed = 0;
  int unsigned scale_reqs_accepted = 0;
  int unsigned scale_beats_seen = 0;
  int unsigned scale_words_seen = 0;
  int unsigned scale_partial_beats = 0;
  int unsigned scale_full_beats = 0;
  int unsigned scale_shared_beats = 0;
  bit drop_last = 1'b0;

  // operand and readout drivers
  always @(posedge clk) begin
    if (!rst_n) begin
      opnd_valid <= 1'b0;
      readout_valid <= 1'b0;
      stream_beat = 0;
    end else begin
      opnd_valid <= 1'b0;
      readout_valid <= 1'b0;
      if (streaming.size() != 0 && cycle >= streaming[0].due) begin
        pass_rec_t   rec;
        mel_opnd_t   next_opnd;
        int unsigned tiles;
        int unsigned row_tile;
        int unsigned col_tile;
        rec = streaming[0];
        tiles = rec.dim128 ? 8 : 4;
        row_tile = stream_beat / tiles;
        col_tile = stream_beat % tiles;
        next_opnd.page = MEL_PAGE_W'(rec.page);
        next_opnd.row_tile = 3'(row_tile);
        next_opnd.col_tile = 3'(col_tile);
        next_opnd.first = (stream_beat == 0);
        next_opnd.last = (stream_beat == tiles * tiles - 1);
        for (int m = 0; m < 16; m++) begin
          next_opnd.k[m] = (col_tile == 0) ? rec.k[16*row_tile+m] : $urandom;
          next_opnd.a[m] = (col_tile == 0) ? rec.a[16*row_tile+m] : $urandom;
          next_opnd.q[m] = (col_tile == 0) ? rec.q[16*row_tile+m] : $urandom;
          next_opnd.v[m] = $urandom;
        end
        opnd_valid <= 1'b1;
        opnd <= next_opnd;
        if (stream_beat == tiles * tiles - 1) begin
          stream_beat = 0;
          void'(streaming.pop_front());
        end else begin
          stream_beat++;
        end
      end
      if (readout_events.size() != 0 && readout_events[0].due <= cycle) begin
        readout_valid <= 1'b1;
        readout <= readout_events[0].readout;
        void'(readout_events.pop_front());
      end
    end
  end

  function automatic void check_row_beat();
    pass_rec_t rec;
    int beats;
    rec   = writing[0];
    beats = rec.fp8 ? (rec.dim128 ? 2 : 1) : (rec.dim128 ? 4 : 2);
    if (out_data.strb != '1) begin
      errors++;
      $error("output strobes %h", out_data.strb);
    end
    for (int e = 0; e < 64 && rec.fp8; e++) begin
      logic [7:0] want;
      want = rec.out8[64*beat_of_pass+e];
      if (out_data.data[8*e+:8] !== want) begin
        errors++;
        if (errors < 20) begin
          $error("page %0d job %0d element %0d: %h, expected %h (o %h)", rec.page, rec.job,
                 64 * beat_of_pass + e, out_data.data[8*e+:8], want, rec.column[64*beat_of_pass+e]);
        end
      end
    end
    for (int e = 0; e < 32 && !rec.fp8; e++) begin
      bf16_t want;
      want = rec.out[32*beat_of_pass+e];
      if (out_data.data[16*e+:16] !== want) begin
        errors++;
        if (errors < 20) begin
          $error("page %0d job %0d element %0d: %h, expected %h (column %h)", rec.page, rec.job,
                 32 * beat_of_pass + e, out_data.data[16*e+:16], want,
                 rec.column[32*beat_of_pass+e]);
        end
      end
    end
    if (rec.fp8) fp8_rows += (beat_of_pass == 0);
    beat_of_pass++;
    if (beat_of_pass == beats) begin
      beat_of_pass = 0;
      finishing.push_back(writing.pop_front());
      passes_written++;
    end
  endfunction

  // every enabled word belongs to a row, is written once, after its request and in time
  function automatic void check_scale_beat(longint unsigned addr);
    int unsigned words;
    int unsigned pages_seen;
    int unsigned first_page;
    words = 0;
    pages_seen = 0;
    first_page = 0;
    for (int w = 0; w < 16; w++) begin
      longint unsigned word_addr;
      word_addr = addr + 4 * w;
      if (out_data.strb[4*w+:4] != 4'h0 && out_data.strb[4*w+:4] != 4'hF) begin
        errors++;
        $error("scale beat %h: strobes %h split a word", addr, out_data.strb);
      end
      if (out_data.strb[4*w] == 1'b0) continue;
      words++;
      if (!scale_expect.exists(word_addr)) begin
        errors++;
        $error("scale word %h written but no row has it", word_addr);
        continue;
      end
      if (words == 1) first_page = scale_expect[word_addr].page;
      else if (scale_expect[word_addr].page != first_page) pages_seen++;
      if (scale_expect[word_addr].written) begin
        errors++;
        $error("scale word %h written twice", word_addr);
      end
      if (out_data.data[32*w+:32] !== scale_expect[word_addr].value) begin
        errors++;
        $error("scale word %h: %h, expected %h", word_addr, out_data.data[32*w+:32],
               scale_expect[word_addr].value);
      end
      if (scale_expect[word_addr].limit >= 0 &&
          int'(scale_beats_seen) >= scale_expect[word_addr].limit) begin
        errors++;
        $error("scale word %h requested after its page reported done", word_addr);
      end
      scale_expect[word_addr].written = 1'b1;
      scale_words_seen++;
    end
    if (words == 0) begin
      errors++;
      $error("scale beat %h with no strobe", addr);
    end
    if (pages_seen != 0) begin
      errors++;
      $error("scale beat %h carries words of two heads", addr);
    end
    if (words != 16) scale_partial_beats++;
    else scale_full_beats++;
    for (int w = 0; w < 16; w++) begin
      if (out_data.strb[4*w] == 1'b0 && scale_expect.exists(
              addr + 4 * w
          ) && scale_expect[addr+4*w].page != first_page) begin
        scale_shared_beats++;
        break;
      end
    end
    scale_beats_seen++;
  endfunction

  // write engine model
  int unsigned spill_beat = 0;
  int unsigned spills_done = 0;
  int unsigned spill_page_expected = 0;
  int unsigned spill_dim_expected = 0;
  logic spill_req_seen = 1'b0;
  longint unsigned spill_addr_expected = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_req_ready  <= 1'b0;
      out_data_ready <= 1'b0;
      zs_req_ready   <= 1'b0;
      zs_data_ready  <= 1'b0;
      beat_of_pass = 0;
    end else begin
      out_req_ready <= ($urandom_range(0, 99) < write_ready_percent);
      zs_req_ready  <= ($urandom_range(0, 99) < write_ready_percent);
      zs_data_ready <= ($urandom_range(0, 99) < write_ready_percent);

      // The data of a write is taken only after its request, as the write engine does, so the
      // order of the requests tells scale beats from row beats.
      if (out_data_valid && out_data_ready) begin
        if (write_order.size() == 0) begin
          errors++;
          $error("output beat ahead of its request");
        end else if (write_order[0].scale) begin
          check_scale_beat(write_order[0].addr);
          void'(write_order.pop_front());
        end else begin
          check_row_beat();
          if (beat_of_pass == 0) void'(write_order.pop_front());
        end
        beats_owed--;
      end

      if (out_req_valid && out_req_ready) begin
        if (out_req.addr >= ScaleBase) begin
          if (out_req.beats != 1 || out_req.addr[5:0] != 0) begin
            errors++;
            $error("scale request addr %h beats %0d", out_req.addr, out_req.beats);
          end
          write_order.push_back('{scale: 1'b1, addr: out_req.addr});
          scale_reqs_accepted++;
          beats_owed++;
        end else begin
          pass_rec_t rec;
          int beats;
          rec   = requesting.pop_front();
          beats = rec.fp8 ? (rec.dim128 ? 2 : 1) : (rec.dim128 ? 4 : 2);
          if (out_req.addr != rec.out_addr || 32'(out_req.beats) != beats ||
              out_req.job != MEL_JOB_W'(rec.job)) begin
            errors++;
            $error("output request %0d: addr %h beats %0d job %0d", requests_accepted,
                   out_req.addr, out_req.beats, out_req.job);
          end
          write_order.push_back('{scale: 1'b0, addr: out_req.addr});
          requests_accepted++;
          beats_owed += beats;
        end
      end

      out_data_ready <= ($urandom_range(0, 99) < write_ready_percent) && beats_owed != 0;

      if (zs_req_valid && zs_req_ready) begin
        spill_req_seen = 1'b1;
        if (zs_req.addr != spill_addr_expected || zs_req.beats != spill_dim_expected / 16) begin
          errors++;
          $error("z spill request addr %h beats %0d", zs_req.addr, zs_req.beats);
        end
      end

      if (zs_data_valid && zs_data_ready) begin
        for (int e = 0; e < 16; e++) begin
          if (zs_data.data[32*e+:32] !== z_model[spill_page_expected][16*spill_beat+e]) begin
            errors++;
            $error("z spill page %0d element %0d: %h, expected %h", spill_page_expected,
                   16 * spill_beat + e, zs_data.data[32*e+:32],
                   z_model[spill_page_expected][16*spill_beat+e]);
          end
        end
        spill_beat++;
      end

      if (spill_done_valid) begin
        if (spill_done_page != MEL_PAGE_W'(spill_page_expected) ||
            spill_beat != spill_dim_expected / 16 || !spill_req_seen) begin
          errors++;
          $error("spill done page %0d after %0d beats", spill_done_page, spill_beat);
        end
        spills_done++;
      end

      if (nonfinite_valid) nonfinite_seen++;

      if (norm_done_valid) begin
        pass_rec_t rec;
        if (finishing.size() == 0) begin
          errors++;
          $error("norm done for page %0d before its output was written", norm_done_page);
        end else begin
          rec = finishing.pop_front();
          if (norm_done_page != MEL_PAGE_W'(rec.page) || requests_accepted <= passes_done) begin
            errors++;
            $error("norm done page %0d, expected %0d", norm_done_page, rec.page);
          end
          // with no later pass of the page started, its scale words must all be requested
          page_open[rec.page]--;
          if (page_open[rec.page] == 0) begin
            for (int i = 0; i < scale_pending[rec.page].size(); i++) begin
              if (scale_expect[scale_pending[rec.page][i]].limit < 0) begin
                scale_expect[scale_pending[rec.page][i]].limit = scale_reqs_accepted;
              end
            end
          end
        end
        passes_done++;
      end
    end
  end

  // scheduler side
  int unsigned job_counter = 0;
  int unsigned next_start = 0;
  int unsigned snapshot_percent = 0;
  int unsigned snapshots_taken = 0;
  bit snapshot_busy[NumPages];
  semaphore spill_lock = new(1);

  task automatic setup_page(int unsigned page, logic dim128, bit clear);
    @(posedge clk) #1;
    page_setup_valid <= 1'b1;
    page_setup <= '{page: MEL_PAGE_W'(page), dim128: dim128, clear: clear};
    page_dim[page] = dim128;
    for (int i = 0; i < 128; i++) z_model[page][i] = '0;
    @(posedge clk) #1;
    page_setup_valid <= 1'b0;
    if (!clear) begin
      for (int b = 0; b < (dim128 ? 8 : 4); b++) begin
        mel_beat_t data;
        for (int e = 0; e < 16; e++) begin
          z_model[page][16*b+e] = random_value(120, 133, (sum_sign == 2) ? -1 : 0);
          data[32*e+:32] = z_model[page][16*b+e];
        end
        rd_beat_valid <= 1'b1;
        rd_beat <= '{
            dst: MEL_RD_ZNORM,
            dst_idx: MEL_DSTIDX_W'(page),
            dst_off: MEL_DSTOFF_W'(b),
            err: 1'b0,
            data: data
        };
        @(posedge clk) #1;
        if ($urandom_range(0, 1) == 1) begin
          rd_beat_valid <= 1'b0;
          @(posedge clk) #1;
        end
      end
      rd_beat_valid <= 1'b0;
    end
  endtask

  task automatic start_pass(int unsigned page, int unsigned buf_idx, bit last,
                            longint unsigned scale_addr = 0);
    pass_rec_t rec;
    int dim;
    int sign_mode;
    @(posedge clk) #1;
    while (!(pass_ready && cycle >= next_start && !snapshot_busy[page])) @(posedge clk) #1;
    rec.page = page;
    rec.dim128 = page_dim[page];
    rec.job = job_counter % 16;
    rec.out_addr = 64'h0010_0000 + 64 * job_counter * 4;
    rec.buf_idx = buf_idx;
    rec.last = last;
    rec.scale_addr = scale_addr;
    dim = rec.dim128 ? 128 : 64;
    sign_mode = (sum_sign == 1) ? 1 : (sum_sign == 2) ? -1 : 0;
    for (int i = 0; i < 128; i++) begin
      rec.k[i] = random_value(118, 130, sign_mode);
      rec.a[i] = random_decay();
      rec.q[i] = random_value(118, 130, (sum_sign == 2) ? 1 : sign_mode);
      rec.column[i] = random_value(100, 140, 0);
      if (sum_sign == 3) rec.k[i] = '0;
    end
    if ($urandom_range(0, 99) < edge_percent) edge_row(rec.column);
    job_counter++;
    model_pass(rec);
    if (rec.nonfinite) nonfinite_wanted++;
    page_open[page]++;
    if (rec.fp8) begin
      if (scale_expect.exists(scale_addr)) begin
        errors++;
        $error("testbench reused scale word %h", scale_addr);
      end
      scale_expect[scale_addr] = '{value: rec.scale_word, page: page, written: 1'b0, limit: -1};
      scale_pending[page].push_back(scale_addr);
    end
    pass_start <= 1'b1;
    pass <= '{
        page: MEL_PAGE_W'(page),
        dim128: rec.dim128,
        job: MEL_JOB_W'(rec.job),
        buf_idx: MEL_BUF_W'(buf_idx),
        out_addr: rec.out_addr,
        scale_addr: scale_addr,
        last: last
    };
    rec.due = cycle + 1;
    streaming.push_back(rec);
    writing.push_back(rec);
    requesting.push_back(rec);
    for (int c = 0; c < dim / 16; c++) begin
      readout_event_t event_entry;
      mel_vec16_t column_tile;
      event_entry.due = cycle + 1 + (dim / 16 - 1) * (dim / 16) + c + ReadoutDelay +
          $urandom_range(0, 3);
      if (readout_events.size() != 0 && readout_events[$].due >= event_entry.due) begin
        event_entry.due = readout_events[$].due + 1;
      end
      event_entry.readout.page = MEL_PAGE_W'(page);
      event_entry.readout.col_tile = 3'(c);
      event_entry.readout.last = (c == dim / 16 - 1);
      for (int m = 0; m < 16; m++) column_tile[m] = rec.column[16*c+m];
      event_entry.readout.sum = column_tile;
      readout_events.push_back(event_entry);
    end
    next_start = cycle + (dim / 16) * (dim / 16);
    @(posedge clk) #1;
    pass_start <= 1'b0;
  endtask

  task automatic spill_page(int unsigned page, bit snapshot = 1'b0);
    spill_lock.get();
    @(posedge clk) #1;
    while (!spill_ready) @(posedge clk) #1;
    spill_page_expected = page;
    spill_dim_expected = page_dim[page] ? 128 : 64;
    spill_addr_expected = 64'h0800_0000 + 512 * page;
    spill_beat = 0;
    spill_req_seen = 1'b0;
    spill_valid <= 1'b1;
    spill <= '{
        page: MEL_PAGE_W'(page),
        dim128: page_dim[page],
        job: MEL_JOB_W'(page),
        state_addr: 64'h0,
        z_addr: spill_addr_expected,
        snapshot: snapshot
    };
    @(posedge clk) #1;
    spill_valid <= 1'b0;
    while (spills_done == 0 || spill_beat != spill_dim_expected / 16) @(posedge clk);
    spills_done = 0;
    spill_lock.put();
  endtask

  function automatic bit page_in_flight(int unsigned page);
    foreach (streaming[i]) if (streaming[i].page == page) return 1;
    foreach (writing[i]) if (writing[i].page == page) return 1;
    foreach (requesting[i]) if (requesting[i].page == page) return 1;
    foreach (finishing[i]) if (finishing[i].page == page) return 1;
    return page_open[page] != 0;
  endfunction

  // A snapshot spills z once the page's passes are done, while the other pages go on. The page's
  // next pass waits for it, and z must come through unchanged for the passes after it.
  task automatic snapshot_page(int unsigned page);
    while (page_in_flight(page)) @(posedge clk);
    spill_page(page, 1'b1);
    snapshots_taken++;
    snapshot_busy[page] = 1'b0;
  endtask

  task automatic wait_idle();
    while (streaming.size() != 0 || writing.size() != 0 || finishing.size() != 0 ||
           requesting.size() != 0 || snapshot_busy.or() != 0 || passes_done != job_counter) begin
      @(posedge clk);
    end
    repeat (5) @(posedge clk);
  endtask

  // run of several pages, passes interleaved round robin
  longint unsigned scale_next = ScaleBase;
  int buf_pick = -1;

  task automatic run_pages(int unsigned pages, int unsigned tokens, int unsigned mix);
    int unsigned buf_of[NumPages];
    longint unsigned scale_base;
    scale_next += 64 * $urandom_range(0, 2) + 4 * $urandom_range(0, 15);
    scale_base = scale_next;
    scale_next += 4 * pages * tokens;
    for (int p = 0; p < pages; p++) begin
      logic dim128;
      dim128 = (mix == 2) ? 1'($urandom_range(0, 1)) : 1'(mix);
      setup_page(p, dim128, $urandom_range(0, 1));
      buf_of[p] = (buf_pick >= 0) ? buf_pick : $urandom_range(0, MEL_NUM_BUFS - 1);
    end
    for (int t = 0; t < tokens; t++) begin
      for (int p = 0; p < pages; p++) begin
        longint unsigned word;
        word = longint'(p) * longint'(tokens) + longint'(t);
        start_pass(p, buf_of[p], t == tokens - 1 && !drop_last, scale_base + 4 * word);
        if (t != tokens - 1 && $urandom_range(0, 99) < snapshot_percent) begin
          snapshot_busy[p] = 1'b1;
          fork
            automatic int unsigned page = p;
            snapshot_page(page);
          join_none
        end
      end
    end
    wait_idle();
    for (int p = 0; p < pages; p++) spill_page(p);
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    mel_model_reset();
    for (int b = 0; b < MEL_NUM_BUFS; b++) begin
      prof_params[b] = '0;
      prof_params[b].norm_en = (b % 4 != 3);
      prof_params[b].round_tz = (b % 2 == 1);
      prof_params[b].eps = (b % 8 == 5) ?
          32'h3F00_0000 : {1'b0, 8'($urandom_range(100, 118)), 23'($urandom)};
    end
    for (int p = 0; p < NumPages; p++) begin
      page_dim[p] = 1'b0;
      snapshot_busy[p] = 1'b0;
      page_open[p] = 0;
    end
    if (mode.substr(0, 2) == "fp8") begin
      for (int b = 0; b < MEL_NUM_BUFS; b++) begin
        prof_params[b].norm_en  = (b % 4 < 2);
        prof_params[b].round_tz = (b % 2 == 1);
        prof_params[b].fp8_out  = (b < MEL_NUM_BUFS - 2);
      end
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    case (mode)
      "basic": begin
        write_ready_percent = 100;
        run_pages(1, 3, 1);
        run_pages(1, 3, 0);
      end
      "random": begin
        run_pages(3, 6, 2);
        sum_sign = 2;
        run_pages(2, 4, 2);
        sum_sign = 3;
        run_pages(2, 3, 2);
        sum_sign = 1;
        special_percent = 20;
        run_pages(4, 5, 2);
        special_percent = 0;
        sum_sign = 0;
        write_ready_percent = 20;
        run_pages(NumPages, 3, 2);
      end
      "reset": begin
        fork
          run_pages(NumPages, 6, 2);
        join_none
        repeat (300) @(posedge clk);
        #1;
        disable fork;
        spill_lock = new(1);
        rst_n <= 1'b0;
        pass_start <= 1'b0;
        spill_valid <= 1'b0;
        rd_beat_valid <= 1'b0;
        page_setup_valid <= 1'b0;
        repeat (4) @(posedge clk);
        #1;
        streaming.delete();
        writing.delete();
        requesting.delete();
        finishing.delete();
        readout_events.delete();
        write_order.delete();
        scale_expect.delete();
        for (int p = 0; p < NumPages; p++) begin
          scale_pending[p].delete();
          page_open[p] = 0;
        end
        beats_owed = 0;
        beat_of_pass = 0;
        scale_reqs_accepted = 0;
        scale_beats_seen = 0;
        job_counter = 0;
        passes_done = 0;
        passes_written = 0;
        requests_accepted = 0;
        nonfinite_seen = 0;
        nonfinite_wanted = 0;
        next_start = 0;
        spills_done = 0;
        rst_n <= 1'b1;
        page_setup_valid <= 1'b1;
        page_setup <= '{page: MEL_PAGE_W'(0), dim128: 1'b1, clear: 1'b1};
        page_dim[0] = 1'b1;
        for (int i = 0; i < 128; i++) z_model[0][i] = '0;
        @(posedge clk) #1;
        page_setup_valid <= 1'b0;
        for (int t = 0; t < 3; t++) start_pass(0, 2, t == 2);
        wait_idle();
        spill_page(0);
        run_pages(3, 4, 2);
      end
      "snapshot": begin
        snapshot_percent = 40;
        run_pages(3, 6, 2);
        write_ready_percent = 40;
        run_pages(NumPages, 5, 2);
        snapshot_percent = 80;
        write_ready_percent = 100;
        run_pages(2, 8, 1);
        if (snapshots_taken == 0) begin
          errors++;
          $error("no snapshot spill was taken");
        end
      end
      "backtoback": begin
        write_ready_percent = 100;
        run_pages(NumPages, 8, 0);
        run_pages(NumPages, 4, 1);
      end
      "fp8": begin
        run_pages(1, 3, 0);
        run_pages(1, 3, 1);
        run_pages(2, 20, 2);
        write_ready_percent = 30;
        run_pages(NumPages, 4, 2);
        write_ready_percent = 100;
        run_pages(2, 40, 0);
        special_percent = 20;
        run_pages(4, 6, 2);
      end
      "fp8_edge": begin
        edge_percent = 100;
        for (int round = 0; round < 8; round++) begin
          buf_pick = 2 + (round % 2);
          run_pages(2, 9, round % 3);
        end
        buf_pick = -1;
        edge_percent = 40;
        run_pages(NumPages, 4, 2);
        if (clamp_rows == 0) begin
          errors++;
          $error("no row reached the smallest scale");
        end
      end
      "fp8_stop": begin
        drop_last = 1'b1;
        run_pages(3, 5, 2);
        snapshot_percent = 40;
        run_pages(4, 7, 2);
        drop_last = 1'b0;
        write_ready_percent = 40;
        run_pages(NumPages, 5, 2);
        if (snapshots_taken == 0) begin
          errors++;
          $error("no snapshot spill was taken");
        end
      end
      default: begin
        $display("TEST FAILED: unknown mode %s", mode);
        $fatal(1, "mode");
      end
    endcase

    foreach (scale_expect[addr]) begin
      if (!scale_expect[addr].written) begin
        errors++;
        $error("scale word %h never written", addr);
      end
    end
    if (mode.substr(0, 2) == "fp8" && (fp8_rows == 0 || scale_partial_beats == 0)) begin
      errors++;
      $error("%0d E4M3 rows and %0d partial scale beats", fp8_rows, scale_partial_beats);
    end
    if (nonfinite_seen != nonfinite_wanted) begin
      errors++;
      $error("nonfinite flags %0d, expected %0d", nonfinite_seen, nonfinite_wanted);
    end
    $display("mode %s: %0d passes done, %0d nonfinite, %0d snapshots, %0d cycles", mode,
             passes_done, nonfinite_seen, snapshots_taken, cycle);
    $display("%0d E4M3 rows, %0d at the smallest scale, %0d scale beats (%0d full, %0d shared)",
             fp8_rows, clamp_rows, scale_beats_seen, scale_full_beats, scale_shared_beats);
    if (errors == 0 && passes_done == job_counter) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors, %0d of %0d passes done", errors, passes_done, job_counter);
      $fatal(1, "errors");
    end
  end

endmodule
