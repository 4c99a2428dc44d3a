module tb_fmap;

  import mel_pkg::*;
  import mel_model_dpi::*;

  localparam int unsigned NumPages = MEL_CFG_DEFAULT.num_pages;
  localparam int unsigned ProfileVersion = 1;

  typedef struct {
    int unsigned page;
    logic dim128;
    mel_fmap_e fmap;
    mel_gate_e gating;
    int unsigned buf_idx;
    int unsigned tokens;
    longint unsigned q_addr;
    longint unsigned k_addr;
    longint unsigned v_addr;
    longint unsigned g_addr;
    int unsigned stride;
    int unsigned g_stride;
    bit fp8;
    longint unsigned scale_addr[3];
    logic abort_after;
    int unsigned abort_pass;
  } head_t;

  typedef struct {
    mel_rd_req_t req;
    int unsigned sent;
  } pending_t;

  typedef struct {
    int unsigned page;
    int unsigned token;
    int unsigned head_index;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned max_cycles = 400_000;
  int unsigned errors = 0;
  int unsigned checked_beats = 0;
  int unsigned checked_passes = 0;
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
  logic task_valid = 1'b0;
  logic task_ready;
  mel_task_t task_cmd = '0;
  logic [15:0] page_abort = '0;
  logic [15:0] opnd_ready;
  logic rd_req_valid;
  logic rd_req_ready = 1'b0;
  mel_rd_req_t rd_req;
  logic rd_beat_valid = 1'b0;
  mel_rd_beat_t rd_beat = '0;
  logic rd_done_valid = 1'b0;
  mel_rd_done_t rd_done = '0;
  mel_prof_params_t prof_params[MEL_NUM_BUFS];
  logic tbl_rd_valid;
  logic [MEL_BUF_W-1:0] tbl_rd_buf;
  logic [5:0] tbl_rd_seg;
  logic [95:0] tbl_rd_data = '0;
  logic pass_start = 1'b0;
  mel_pass_t pass = '0;
  logic opnd_valid;
  mel_opnd_t opnd;

  mel_fmap dut (
      .clk(clk),
      .rst_n(rst_n),
      .task_valid(task_valid),
      .task_ready(task_ready),
      .task_cmd(task_cmd),
      .page_abort(page_abort),
      .opnd_ready(opnd_ready),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req(rd_req),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat(rd_beat),
      .rd_done_valid(rd_done_valid),
      .rd_done(rd_done),
      .prof_params(prof_params),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd_buf(tbl_rd_buf),
      .tbl_rd_seg(tbl_rd_seg),
      .tbl_rd_data(tbl_rd_data),
      .pass_start(pass_start),
      .pass(pass),
      .opnd_valid(opnd_valid),
      .opnd(opnd)
  );

  // device memory, bytes
  byte unsigned memory[longint unsigned];
  logic [31:0] quad_table[MEL_NUM_BUFS][192];

  function automatic bf16_t read16(longint unsigned addr);
    bf16_t value;
    value[7:0]  = memory.exists(addr) ? memory[addr] : 8'h00;
    value[15:8] = memory.exists(addr + 1) ? memory[addr+1] : 8'h00;
    return value;
  endfunction

  function automatic void write16(longint unsigned addr, bf16_t value);
    memory[addr]   = value[7:0];
    memory[addr+1] = value[15:8];
  endfunction

  function automatic logic [7:0] read8(longint unsigned addr);
    return memory.exists(addr) ? memory[addr] : 8'h00;
  endfunction

  function automatic logic [31:0] read32(longint unsigned addr);
    return {read16(addr + 2), read16(addr)};
  endfunction

  function automatic void write32(longint unsigned addr, logic [31:0] value);
    write16(addr, value[15:0]);
    write16(addr + 2, value[31:16]);
  endfunction

  function automatic bf16_t random_bf16(bit tame);
    int unsigned pick;
    bf16_t value;
    pick = $urandom_range(0, 99);
    if (!tame && pick < 3) return 16'h7F80;
    if (!tame && pick < 6) return 16'hFF80;
    if (!tame && pick < 8) return 16'h7FC1;
    if (pick < 11) return 16'h0000;
    if (pick < 13) return 16'h8000;
    if (pick < 15) return 16'h0001 | 16'($urandom_range(0, 16'h7F));
    if (pick < 17) return 16'h8001 | 16'($urandom_range(0, 16'h7F));
    value[15]   = $urandom_range(0, 1);
    value[14:7] = 8'($urandom_range(118, 131));
    value[6:0]  = 7'($urandom_range(0, 127));
    return value;
  endfunction

  // e4m3 elements, with the edge patterns often when not tame
  function automatic logic [7:0] random_e4m3(bit tame);
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (!tame && pick < 4) return 8'h7F;
    if (!tame && pick < 8) return 8'hFF;
    if (!tame && pick < 12) return 8'h7E;
    if (!tame && pick < 16) return 8'hFE;
    if (pick < 20) return 8'h00;
    if (pick < 24) return 8'h80;
    if (pick < 30) return {1'($urandom_range(0, 1)), 4'd0, 3'($urandom_range(1, 7))};
    if (pick < 33) return {1'($urandom_range(0, 1)), 7'h08};
    return {1'($urandom_range(0, 1)), 4'($urandom_range(1, 14)), 3'($urandom)};
  endfunction

  // row scales: zeros, subnormals, negatives, infinities and NaNs when not tame
  function automatic logic [31:0] random_scale(bit tame);
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (!tame && pick < 4) return 32'h0000_0000;
    if (!tame && pick < 6) return 32'h8000_0000;
    if (!tame && pick < 10) return {1'($urandom_range(0, 1)), 8'd0, 23'($urandom_range(1, 32'h7F_FFFF))};
    if (!tame && pick < 13) return 32'h7F80_0000;
    if (!tame && pick < 16) return 32'hFF80_0000;
    if (!tame && pick < 18) return 32'h7FC0_0000;
    if (!tame && pick < 20) return 32'hFFA0_0001;
    if (!tame && pick < 23) return {1'($urandom_range(0, 1)), 8'($urandom_range(247, 254)), 23'($urandom)};
    if (!tame && pick < 26) return {1'($urandom_range(0, 1)), 8'($urandom_range(1, 6)), 23'($urandom)};
    return {1'($urandom_range(0, 1)), 8'($urandom_range(120, 129)), 23'($urandom)};
  endfunction

  function automatic bf16_t random_gate();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 5) return 16'hFF80;
    if (pick < 10) return 16'h0000;
    if (pick < 13) return 16'h8000;
    if (pick < 15) return 16'h7FC0;
    if (pick < 17) return 16'h42F0;
    if (pick < 19) return 16'hC320;
    return {1'b1, 8'($urandom_range(112, 130)), 7'($urandom_range(0, 127))};
  endfunction

  // head set up
  function automatic mel_task_t task_of(head_t head, int unsigned index);
    mel_task_t cmd;
    cmd = '0;
    cmd.page = MEL_PAGE_W'(head.page);
    cmd.job = MEL_JOB_W'(index);
    cmd.buf_idx = MEL_BUF_W'(head.buf_idx);
    cmd.tokens = MEL_TOK_W'(head.tokens);
    cmd.q_addr = head.q_addr;
    cmd.k_addr = head.k_addr;
    cmd.v_addr = head.v_addr;
    cmd.g_addr = head.g_addr;
    cmd.token_stride = head.stride;
    cmd.g_token_stride = head.g_stride;
    cmd.q_scale = head.scale_addr[0];
    cmd.k_scale = head.scale_addr[1];
    cmd.v_scale = head.scale_addr[2];
    return cmd;
  endfunction

  head_t heads[$];
  int unsigned page_head[NumPages];
  logic page_busy[NumPages];
  int unsigned page_passes[NumPages];
  longint unsigned next_base = 64'h0001_0000;

  function automatic longint unsigned take_area(longint unsigned bytes);
    longint unsigned base;
    base = next_base;
    next_base += (bytes + 64'h1000) & ~64'hFFF;
    return base;
  endfunction

  // one profile buffer for each setting a test uses
  int unsigned buffer_of_setting[int unsigned];

  function automatic int unsigned profile_buffer(bit fp8, logic dim128, mel_fmap_e fmap,
                                                 mel_gate_e gating);
    int unsigned setting;
    int unsigned index;
    setting = {fp8, dim128, 2'(fmap), 2'(gating)};
    if (buffer_of_setting.exists(setting)) return buffer_of_setting[setting];
    index = buffer_of_setting.size();
    if (index >= MEL_NUM_BUFS) $fatal(1, "more profile settings than buffers");
    buffer_of_setting[setting] = index;
    prof_params[index].dim128 = dim128;
    prof_params[index].fmap = fmap;
    prof_params[index].gating = gating;
    prof_params[index].fp8_in = fp8;
    return index;
  endfunction

  // Scale words of a head start at a random word of a beat, and the words around them hold
  // other values, so that a wrong word or beat shows.
  function automatic longint unsigned add_scales(int unsigned tokens, bit tame);
    longint unsigned area;
    longint unsigned base;
    area = take_area(4 * tokens + 128);
    for (longint unsigned offset = 0; offset < 4 * tokens + 128; offset += 4) begin
      write32(area + offset, random_scale(1'b1));
    end
    base = area + 64 + 4 * $urandom_range(0, 15);
    for (int unsigned t = 0; t < tokens; t++) write32(base + 4 * t, random_scale(tame));
    return base;
  endfunction

  function automatic void add_head(int unsigned page, logic dim128, mel_fmap_e fmap,
                                   mel_gate_e gating, int unsigned tokens, bit contiguous,
                                   bit tame, int unsigned stride = 0, bit fp8 = 1'b0);
    head_t head;
    int unsigned dim;
    int unsigned row_bytes;
    dim = dim128 ? 128 : 64;
    row_bytes = fp8 ? dim : 2 * dim;
    head.page = page;
    head.dim128 = dim128;
    head.fmap = fmap;
    head.gating = gating;
    head.fp8 = fp8;
    head.buf_idx = profile_buffer(fp8, dim128, fmap, gating);
    head.tokens = tokens;
    head.stride = contiguous ? row_bytes : row_bytes + 64 * $urandom_range(1, 3);
    if (stride != 0) head.stride = stride;
    head.g_stride = head.stride;
    if (fp8) head.g_stride = contiguous ? 2 * dim : 2 * dim + 64 * $urandom_range(0, 2);
    head.q_addr = take_area(tokens * head.stride);
    head.k_addr = take_area(tokens * head.stride);
    head.v_addr = take_area(tokens * head.stride);
    if (gating == MEL_GATE_SCALAR) begin
      head.g_addr = take_area(2 * tokens + 64) + 2 * $urandom_range(0, 31);
    end else begin
      head.g_addr = take_area(tokens * head.g_stride);
    end
    for (int tensor = 0; tensor < 3; tensor++) begin
      head.scale_addr[tensor] = fp8 ? add_scales(tokens, tame) : 64'h0;
    end
    head.abort_after = 1'b0;
    head.abort_pass  = 0;
    for (int unsigned t = 0; t < tokens; t++) begin
      for (int unsigned i = 0; i < dim; i++) begin
        if (fp8) begin
          memory[head.q_addr+t*head.stride+i] = random_e4m3(tame);
          memory[head.k_addr+t*head.stride+i] = random_e4m3(tame);
          memory[head.v_addr+t*head.stride+i] = random_e4m3(tame);
        end else begin
          write16(head.q_addr + t * head.stride + 2 * i, random_bf16(tame));
          write16(head.k_addr + t * head.stride + 2 * i, random_bf16(tame));
          write16(head.v_addr + t * head.stride + 2 * i, random_bf16(tame));
        end
        if (gating == MEL_GATE_VECTOR)
          write16(head.g_addr + t * head.g_stride + 2 * i, random_gate());
      end
      if (gating == MEL_GATE_SCALAR) write16(head.g_addr + 2 * t, random_gate());
    end
    heads.push_back(head);
  endfunction

  // Rows that walk through every e4m3 pattern, each tensor from its own start, under scales of 1.0.
  function automatic void add_every_pattern_head(int unsigned page, logic dim128);
    head_t head;
    int unsigned dim;
    dim = dim128 ? 128 : 64;
    add_head(page, dim128, MEL_FMAP_IDENTITY, MEL_GATE_NONE, 256 / dim, 1'b1, 1'b1, 0, 1'b1);
    head = heads[heads.size()-1];
    for (int unsigned b = 0; b < 256; b++) begin
      memory[head.q_addr+b] = 8'(b);
      memory[head.k_addr+b] = 8'(b + 85);
      memory[head.v_addr+b] = 8'(b + 170);
    end
    for (int tensor = 0; tensor < 3; tensor++) begin
      for (int unsigned t = 0; t < head.tokens; t++) begin
        write32(head.scale_addr[tensor] + 4 * t, 32'h3F80_0000);
      end
    end
  endfunction

  // random heads, of which those with n % period == phase abort after a random pass
  function automatic void add_abort_heads(int count, int unsigned tokens_lo,
                                          int unsigned tokens_hi, int period, int phase);
    for (int n = 0; n < count; n++) begin
      add_head($urandom_range(0, NumPages - 1), $urandom_range(0, 1),
               mel_fmap_e'($urandom_range(0, 3)), mel_gate_e'($urandom_range(0, 2)),
               $urandom_range(tokens_lo, tokens_hi), $urandom_range(0, 1), 1'b0);
      if (n % period == phase) begin
        heads[n].abort_after = 1'b1;
        heads[n].abort_pass  = $urandom_range(0, heads[n].tokens - 1);
      end
    end
  endfunction

  // Start the next head so that its tensor of the given region (0 q to 3 g) crosses the boundary
  // between two of its tokens. Every region takes the same whole number of 4 KiB pages.
  function automatic void place_across(longint unsigned boundary, int unsigned region,
                                       int unsigned tokens, int unsigned stride);
    longint unsigned bytes;
    longint unsigned pages;
    bytes = longint'(tokens) * stride;
    pages = (bytes + 64'h1000) & ~64'hFFF;
    next_base = boundary - region * pages - longint'(stride) * $urandom_range(1, tokens - 1) +
        64 * $urandom_range(0, 1);
  endfunction

  // expected operands
  // element i of token t of tensor 0 (q), 1 (k) or 2 (v), before the feature map
  function automatic fp32_t expect_input(int unsigned head_index, int unsigned tensor,
                                         int unsigned token, int unsigned i);
    head_t head;
    longint unsigned base;
    head = heads[head_index];
    base = (tensor == 0) ? head.q_addr : (tensor == 1) ? head.k_addr : head.v_addr;
    if (head.fp8) begin
      return mel_model_fp8_input(read8(base + token * head.stride + i),
                                 read32(head.scale_addr[tensor] + 4 * token));
    end
    return mel_model_bf16_to_fp32(read16(base + token * head.stride + 2 * i));
  endfunction

  function automatic fp32_t expect_feature(int unsigned head_index, int unsigned tensor,
                                           int unsigned token, int unsigned i);
    head_t head;
    head = heads[head_index];
    return mel_model_fmap(
        expect_input(head_index, tensor, token, i), int'(head.fmap), int'(head.buf_idx),
        ProfileVersion
    );
  endfunction

  function automatic fp32_t expect_decay(int unsigned head_index, int unsigned token,
                                         int unsigned i);
    head_t head;
    head = heads[head_index];
    case (head.gating)
      MEL_GATE_SCALAR:
      return mel_model_exp(mel_model_bf16_to_fp32(read16(head.g_addr + 2 * token)));
      MEL_GATE_VECTOR:
      return mel_model_exp(
          mel_model_bf16_to_fp32(read16(head.g_addr + token * head.g_stride + 2 * i))
      );
      default: return 32'h3F80_0000;
    endcase
  endfunction

  expect_t expected[$];
  int unsigned beat_index = 0;

  always @(posedge clk) begin
    if (rst_n && opnd_valid) begin
      if (expected.size() == 0) begin
        errors++;
        $error("operand beat with no pass started");
      end else begin
        expect_t current;
        head_t head;
        int unsigned tiles;
        int unsigned row_tile;
        int unsigned col_tile;
        current = expected[0];
        head = heads[current.head_index];
        tiles = head.dim128 ? 8 : 4;
        row_tile = beat_index / tiles;
        col_tile = beat_index % tiles;
        if (opnd.page != MEL_PAGE_W'(current.page) || opnd.row_tile != 3'(row_tile) ||
            opnd.col_tile != 3'(col_tile) || opnd.first != (beat_index == 0) ||
            opnd.last != (beat_index == tiles * tiles - 1)) begin
          errors++;
          $error("page %0d token %0d beat %0d: tags page %0d tile %0d,%0d first %b last %b",
                 current.page, current.token, beat_index, opnd.page, opnd.row_tile, opnd.col_tile,
                 opnd.first, opnd.last);
        end
        for (int unsigned m = 0; m < 16; m++) begin
          int unsigned row;
          int unsigned col;
          fp32_t want_k;
          fp32_t want_q;
          fp32_t want_v;
          fp32_t want_a;
          row = 16 * row_tile + m;
          col = 16 * col_tile + m;
          want_q = expect_feature(current.head_index, 0, current.token, row);
          want_k = expect_feature(current.head_index, 1, current.token, row);
          want_v = expect_input(current.head_index, 2, current.token, col);
          want_a = expect_decay(current.head_index, current.token, row);
          if (mode == "fp8_widen") begin
            int unsigned first;
            first = current.token * (head.dim128 ? 128 : 64);
            want_q = mel_model_fp8_widen(8'(first + row));
            want_k = mel_model_fp8_widen(8'(first + row + 85));
            want_v = mel_model_fp8_widen(8'(first + col + 170));
          end
          if (opnd.k[m] !== want_k || opnd.q[m] !== want_q || opnd.v[m] !== want_v ||
              opnd.a[m] !== want_a) begin
            errors++;
            if (errors < 20) begin
              $error(
                  "page %0d token %0d row %0d col %0d map %0d gate %0d: k %h/%h q %h/%h v %h/%h a %h/%h",
                  current.page, current.token, row, col, head.fmap, head.gating, opnd.k[m], want_k,
                  opnd.q[m], want_q, opnd.v[m], want_v, opnd.a[m], want_a);
            end
          end
        end
        checked_beats++;
        if (beat_index == tiles * tiles - 1) begin
          beat_index = 0;
          checked_passes++;
          void'(expected.pop_front());
        end else begin
          beat_index++;
        end
      end
    end
  end

  // profile table port
  always @(posedge clk) begin
    if (tbl_rd_valid) begin
      tbl_rd_data <= {
        quad_table[tbl_rd_buf][3*tbl_rd_seg+2],
        quad_table[tbl_rd_buf][3*tbl_rd_seg+1],
        quad_table[tbl_rd_buf][3*tbl_rd_seg]
      };
    end else begin
      tbl_rd_data <= 'x;
    end
  end

  // read engine model: beats of different requests interleave
  pending_t pending[$];
  mel_rd_done_t done_queue[$];
  int unsigned ready_percent = 70;
  int unsigned beat_percent = 80;
  int unsigned requests_seen = 0;
  int unsigned multi_token_requests = 0;
  int unsigned scale_requests = 0;
  int unsigned page_pending[NumPages];
  int unsigned page_pending_peak = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      done_queue.delete();
      for (int p = 0; p < NumPages; p++) page_pending[p] = 0;
      rd_req_ready  <= 1'b0;
      rd_beat_valid <= 1'b0;
      rd_done_valid <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        pending_t entry;
        entry.req  = rd_req;
        entry.sent = 0;
        pending.push_back(entry);
        requests_seen++;
        page_pending[rd_req.dst_idx]++;
        if (page_pending[rd_req.dst_idx] > page_pending_peak)
          page_pending_peak = page_pending[rd_req.dst_idx];
        if (rd_req.dst_off[6:5] != 2'd3 && rd_req.beats > 4) multi_token_requests++;
        if (rd_req.dst_off[7]) scale_requests++;
        if (rd_req.addr[5:0] != 6'd0 || rd_req.dst != MEL_RD_TOKEN) begin
          errors++;
          $error("bad token request addr %h dst %0d", rd_req.addr, rd_req.dst);
        end
      end
      rd_req_ready  <= ($urandom_range(0, 99) < ready_percent);
      rd_beat_valid <= 1'b0;
      rd_done_valid <= 1'b0;
      if (done_queue.size() != 0) begin
        rd_done_valid <= 1'b1;
        rd_done <= done_queue.pop_front();
      end
      if (pending.size() != 0 && $urandom_range(0, 99) < beat_percent) begin
        int unsigned pick;
        mel_rd_req_t req;
        mel_beat_t   data;
        pick = $urandom_range(0, (pending.size() > 3) ? 2 : pending.size() - 1);
        req  = pending[pick].req;
        for (int unsigned b = 0; b < 64; b++) begin
          longint unsigned addr;
          addr = req.addr + 64 * pending[pick].sent + b;
          data[8*b+:8] = memory.exists(addr) ? memory[addr] : 8'h00;
        end
        rd_beat_valid <= 1'b1;
        rd_beat.dst <= req.dst;
        rd_beat.dst_idx <= req.dst_idx;
        rd_beat.dst_off <= req.dst_off + MEL_DSTOFF_W'(pending[pick].sent);
        rd_beat.err <= 1'b0;
        rd_beat.data <= data;
        pending[pick].sent++;
        if (pending[pick].sent == req.beats) begin
          mel_rd_done_t done;
          done.dst = req.dst;
          done.dst_idx = req.dst_idx;
          done.dst_off = req.dst_off;
          done.job = req.job;
          done.err = 1'b0;
          done.resp = MEL_RESP_OKAY;
          done_queue.push_back(done);
          page_pending[req.dst_idx]--;
          pending.delete(pick);
        end
      end
    end
  end

  // scheduler model: tasks and passes
  int unsigned next_head = 0;
  int unsigned hold_cycles = 0;
  int unsigned start_rr = 0;
  int unsigned start_percent = 100;
  int unsigned passes_started = 0;
  int unsigned passes_wanted = 0;
  int unsigned starved_cycles = 0;
  int unsigned round_heads = 0;

  // The first head of a round waits until every pass of the heads before it has been checked.
  function automatic bit round_open(int unsigned index);
    int unsigned tokens;
    if (round_heads == 0 || index % round_heads != 0) return 1'b1;
    tokens = 0;
    for (int unsigned n = 0; n < index; n++) tokens += heads[n].tokens;
    return checked_passes == tokens;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      task_valid  <= 1'b0;
      pass_start  <= 1'b0;
      hold_cycles <= 0;
    end else begin
      pass_start <= 1'b0;
      page_abort <= '0;

      if (task_valid && task_ready) begin
        task_valid <= 1'b0;
        page_busy[task_cmd.page]   = 1'b1;
        page_passes[task_cmd.page] = 0;
        page_head[task_cmd.page]   = next_head;
        next_head++;
      end else if (!task_valid && next_head < heads.size() && !page_busy[heads[next_head].page] &&
                   round_open(next_head)) begin
        task_valid <= 1'b1;
        task_cmd   <= task_of(heads[next_head], next_head);
      end

      if (hold_cycles > 1) begin
        hold_cycles <= hold_cycles - 1;
      end else if ($urandom_range(0, 99) < start_percent) begin
        bit any_ready;
        any_ready = 1'b0;
        for (int unsigned p = 0; p < NumPages; p++) any_ready |= page_busy[p] && opnd_ready[p];
        if (!any_ready && passes_started >= 8 && passes_started + 8 < passes_wanted) begin
          starved_cycles++;
        end
        for (int unsigned step = 1; step <= NumPages; step++) begin
          int unsigned p;
          p = (start_rr + step) % NumPages;
          if (page_busy[p] && opnd_ready[p] && !pass_start) begin
            head_t head;
            head = heads[page_head[p]];
            if (head.abort_after && page_passes[p] == head.abort_pass) begin
              page_abort[p] <= 1'b1;
              page_busy[p] = 1'b0;
              passes_wanted -= head.tokens - page_passes[p];
            end else begin
              pass_start <= 1'b1;
              pass.page <= MEL_PAGE_W'(p);
              pass.dim128 <= head.dim128;
              pass.buf_idx <= MEL_BUF_W'(head.buf_idx);
              expected.push_back('{page: p, token: page_passes[p], head_index: page_head[p]});
              page_passes[p]++;
              passes_started++;
              hold_cycles <= head.dim128 ? 64 : 16;
              start_rr = p;
              if (page_passes[p] == head.tokens) page_busy[p] = 1'b0;
            end
            break;
          end
        end
      end
    end
  end

  // sequencer cycles of each token, the lane work of its pass
  int unsigned prep_cycles = 0;
  int unsigned prep_worst = 0;

  always @(posedge clk) begin
    if (rst_n && dut.prep_busy) begin
      prep_cycles++;
      if (dut.prep_last_step) begin
        if (prep_cycles > prep_worst) prep_worst = prep_cycles;
        prep_cycles = 0;
      end
    end
  end

  // preparation order
  // A start shows in the cycle after its pick, so the eligible pages of the pick cycle are kept.
  // The first start after reset has no page before it and is not checked.
  logic [NumPages-1:0] pick_eligible = '0;
  logic pick_free = 1'b0;
  logic order_known = 1'b0;
  int unsigned order_last = 0;
  int unsigned order_starts = 0;
  int unsigned order_choices = 0;

  function automatic int unsigned next_eligible(logic [NumPages-1:0] eligible, int unsigned last);
    for (int unsigned step = 1; step <= NumPages; step++) begin
      if (eligible[(last+step)%NumPages]) return (last + step) % NumPages;
    end
    return last;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_free   = 1'b0;
      order_known = 1'b0;
    end else begin
      if (pick_free && pick_eligible != '0 && !dut.prep_busy) begin
        errors++;
        $error("no token preparation started while pages %b were eligible", pick_eligible);
      end else if (pick_free && dut.prep_busy) begin
        int unsigned page;
        int unsigned want;
        page = int'(dut.prep_page);
        if (pick_eligible == '0) begin
          errors++;
          $error("token preparation of page %0d started with no page eligible", page);
        end else if (order_known) begin
          want = next_eligible(pick_eligible, order_last);
          if (page != want) begin
            errors++;
            $error("preparation of page %0d after page %0d, eligible %b, want page %0d", page,
                   order_last, pick_eligible, want);
          end
          if ($countones(pick_eligible & ~(NumPages'(1) << order_last)) >= 2) order_choices++;
        end
        order_known = 1'b1;
        order_last  = page;
        order_starts++;
      end
      pick_free = !dut.prep_busy || dut.prep_last_step;
      pick_eligible = dut.u_prep.prep_eligible;
    end
  end

  function automatic int unsigned scale_beats_wanted();
    int unsigned beats;
    beats = 0;
    foreach (heads[n]) begin
      if (heads[n].fp8) begin
        for (int tensor = 0; tensor < 3; tensor++) begin
          beats += (heads[n].scale_addr[tensor][5:2] + heads[n].tokens - 1) / 16 + 1;
        end
      end
    end
    return beats;
  endfunction

  // stimulus
  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    mel_model_reset();
    for (int b = 0; b < MEL_NUM_BUFS; b++) begin
      prof_params[b] = '0;
      for (int w = 0; w < 192; w++) begin
        quad_table[b][w] = {1'($urandom_range(0, 1)), 8'($urandom_range(118, 130)), 23'($urandom)};
        if ($urandom_range(0, 9) == 0) quad_table[b][w] = '0;
        mel_model_profile_set_table(b, ProfileVersion, w, quad_table[b][w]);
      end
    end
    for (int p = 0; p < NumPages; p++) begin
      page_busy[p]   = 1'b0;
      page_passes[p] = 0;
      page_head[p]   = 0;
    end

    case (mode)
      "basic": begin
        add_head(0, 1'b1, MEL_FMAP_IDENTITY, MEL_GATE_SCALAR, 6, 1'b1, 1'b1);
        add_head(1, 1'b0, MEL_FMAP_IDENTITY, MEL_GATE_SCALAR, 6, 1'b1, 1'b1);
      end
      "maps": begin
        for (int fmap = 0; fmap < 4; fmap++) begin
          for (int gate = 0; gate < 3; gate++) begin
            for (int dim = 0; dim < 2; dim++) begin
              add_head($urandom_range(0, NumPages - 1), dim[0], mel_fmap_e'(fmap),
                       mel_gate_e'(gate), $urandom_range(1, 12), $urandom_range(0, 1), 1'b0);
            end
          end
        end
      end
      "prefill": begin
        ready_percent = 100;
        beat_percent  = 100;
        for (int p = 0; p < NumPages; p++) begin
          add_head(p, p[0], mel_fmap_e'(p % 4), mel_gate_e'(p % 3), 40, 1'b1, 1'b0);
        end
      end
      "reset": begin
        for (int n = 0; n < 10; n++) begin
          add_head(n % NumPages, $urandom_range(0, 1), mel_fmap_e'($urandom_range(0, 3)),
                   mel_gate_e'($urandom_range(0, 2)), $urandom_range(4, 16), $urandom_range(0, 1),
                   1'b0);
        end
      end
      "abort": add_abort_heads(12, 2, 20, 3, 1);
      "long_gate": begin
        for (int n = 0; n < 4; n++) begin
          add_head(n, n % 2, mel_fmap_e'($urandom_range(0, 3)), MEL_GATE_SCALAR,
                   $urandom_range(150, 300), n < 2, 1'b0);
        end
      end
      "long_abort": add_abort_heads(8, 60, 200, 2, 0);
      // Token rows across a 4 GiB boundary in each region, one where the upper half of the
      // address carries into bit 63, and strides near 4 GiB, whose token offsets pass 32 bits.
      "carry": begin
        place_across(64'h1_0000_0000, 0, 24, 256);
        add_head(0, 1'b1, MEL_FMAP_IDENTITY, MEL_GATE_SCALAR, 24, 1'b1, 1'b0);
        place_across(64'h2_0000_0000, 1, 40, 128);
        add_head(1, 1'b0, MEL_FMAP_IDENTITY, MEL_GATE_NONE, 40, 1'b1, 1'b0);
        place_across(64'h3_0000_0000, 2, 20, 384);
        add_head(2, 1'b1, MEL_FMAP_IDENTITY, MEL_GATE_VECTOR, 20, 1'b0, 1'b0, 384);
        place_across(64'h4_0000_0000, 3, 30, 128);
        add_head(3, 1'b0, MEL_FMAP_IDENTITY, MEL_GATE_VECTOR, 30, 1'b1, 1'b0);
        place_across(64'h8000_0000_0000_0000, 0, 16, 256);
        add_head(4, 1'b1, MEL_FMAP_IDENTITY, MEL_GATE_NONE, 16, 1'b1, 1'b0);
        next_base = 64'h0000_0010_FFFF_FF00;
        add_head(5, 1'b0, MEL_FMAP_IDENTITY, MEL_GATE_VECTOR, 5, 1'b0, 1'b0, 32'h8000_0040);
        add_head(6, 1'b1, MEL_FMAP_IDENTITY, MEL_GATE_SCALAR, 3, 1'b0, 1'b0, 32'hFFFF_FFC0);
      end
      // strided rows at d = 64 with vector gates keep 16 tokens of four reads each in flight
      "deep": begin
        ready_percent = 100;
        beat_percent  = 3;
        add_head(0, 1'b0, MEL_FMAP_IDENTITY, MEL_GATE_VECTOR, 40, 1'b0, 1'b0);
        add_head(1, 1'b0, MEL_FMAP_IDENTITY, MEL_GATE_VECTOR, 40, 1'b0, 1'b0);
      end
      "fp8_widen": begin
        add_every_pattern_head(0, 1'b0);
        add_every_pattern_head(1, 1'b1);
        for (int unsigned b = 0; b < 256; b++) begin
          fp32_t want;
          want = mel_model_fp8_widen(b);
          if (dut.u_map.widen8(8'(b)) !== want || dut.u_v.widen8(8'(b)) !== want) begin
            errors++;
            $error("widen8 of %h: lanes %h v %h, model %h", b, dut.u_map.widen8(8'(b)),
                   dut.u_v.widen8(8'(b)), want);
          end
        end
      end
      "fp8_maps": begin
        for (int fmap = 0; fmap < 4; fmap++) begin
          for (int gate = 0; gate < 3; gate++) begin
            for (int dim = 0; dim < 2; dim++) begin
              add_head($urandom_range(0, NumPages - 1), dim[0], mel_fmap_e'(fmap),
                       mel_gate_e'(gate), $urandom_range(1, 40), $urandom_range(0, 1),
                       $urandom_range(0, 1), 0, 1'b1);
            end
          end
        end
      end
      // rows of edge patterns and special scales, long enough to cross scale beats
      "fp8_edge": begin
        for (int n = 0; n < 12; n++) begin
          add_head(n % NumPages, n % 2, mel_fmap_e'(n % 4), mel_gate_e'((n / 4) % 3),
                   $urandom_range(17, 48), $urandom_range(0, 1), 1'b0, 0, 1'b1);
        end
      end
      // e4m3 and bf16 heads side by side, some aborted
      "fp8_mixed": begin
        for (int n = 0; n < 14; n++) begin
          bit fp8;
          fp8 = (n % 3 != 2);
          add_head($urandom_range(0, NumPages - 1), $urandom_range(0, 1),
                   fp8 ? mel_fmap_e'($urandom_range(0, 3)) : MEL_FMAP_IDENTITY,
                   mel_gate_e'($urandom_range(0, 2)), $urandom_range(2, 60), $urandom_range(0, 1),
                   1'b0, 0, fp8);
          if (n % 4 == 1) begin
            heads[n].abort_after = 1'b1;
            heads[n].abort_pass  = $urandom_range(0, heads[n].tokens - 1);
          end
        end
      end
      "fp8_prefill": begin
        ready_percent = 100;
        beat_percent  = 100;
        for (int p = 0; p < NumPages; p++) begin
          add_head(p, p[0], mel_fmap_e'(p % 4), mel_gate_e'(p % 3), 40, 1'b1, 1'b0, 0, 1'b1);
        end
      end
      // four pages of d = 64 rows with vector gates, so that passes can follow back to back
      "fp8_budget": begin
        ready_percent = 100;
        beat_percent  = 100;
        for (int p = 0; p < 4; p++) begin
          add_head(p, 1'b0, mel_fmap_e'(p), MEL_GATE_VECTOR, 48, 1'b1, 1'b1, 0, 1'b1);
        end
      end
      // Rounds of one head a page start together, so that tokens of several pages land while
      // the sequencer is busy and the next pick has a choice.
      "prep_order": begin
        ready_percent = 100;
        beat_percent  = 100;
        round_heads   = NumPages;
        for (int n = 0; n < 6 * NumPages; n++) begin
          add_head(n % NumPages, $urandom_range(0, 1), MEL_FMAP_IDENTITY,
                   mel_gate_e'($urandom_range(0, 2)), $urandom_range(2, 4), $urandom_range(0, 1),
                   1'b1, 0, $urandom_range(0, 1));
        end
      end
      default: begin
        $display("TEST FAILED: unknown mode %s", mode);
        $fatal(1, "mode");
      end
    endcase
    foreach (heads[n]) passes_wanted += heads[n].tokens;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // reset in mid-traffic, then a task in the first cycle out of reset
    if (mode == "reset") begin
      wait (passes_started >= 20);
      @(posedge clk) #1;
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      #1;
      expected.delete();
      beat_index = 0;
      heads.delete();
      next_head = 0;
      passes_started = 0;
      passes_wanted = 0;
      checked_passes = 0;
      for (int p = 0; p < NumPages; p++) page_busy[p] = 1'b0;
      for (int n = 0; n < 6; n++) begin
        add_head(n, n % 2, mel_fmap_e'(n % 4), mel_gate_e'(n % 3), 5, 1'b1, 1'b0);
      end
      foreach (heads[n]) passes_wanted += heads[n].tokens;
      rst_n <= 1'b1;
      task_valid <= 1'b1;
      task_cmd <= task_of(heads[0], 0);
      @(posedge clk);
      if (!task_ready) begin
        errors++;
        $error("task not taken in the first cycle after reset");
      end
    end

    wait (next_head == heads.size() && passes_started == passes_wanted && expected.size() == 0);
    repeat (50) @(posedge clk);

    if (mode == "deep" && page_pending_peak < 64) begin
      errors++;
      $error("at most %0d reads of one page were in flight, not 64", page_pending_peak);
    end
    if (mode.substr(0, 2) == "fp8" && mode != "fp8_mixed" && scale_requests != scale_beats_wanted())
    begin
      errors++;
      $error("%0d scale beats read, %0d wanted", scale_requests, scale_beats_wanted());
    end
    if (mode == "fp8_budget" && prep_worst > 12) begin
      errors++;
      $error("a d = 64 token took %0d lane cycles, more than 12", prep_worst);
    end
    if (mode == "fp8_budget" && starved_cycles != 0) begin
      errors++;
      $error("the array waited %0d cycles for operands", starved_cycles);
    end
    if ((mode == "prefill" || mode == "fp8_prefill") && multi_token_requests == 0) begin
      errors++;
      $error("contiguous tokens were never fetched several per request");
    end
    if (mode == "prep_order" && order_choices < 20) begin
      errors++;
      $error("%0d token preparations had a choice of pages, fewer than 20", order_choices);
    end
    if (checked_passes != passes_wanted) begin
      errors++;
      $error("checked %0d passes, expected %0d", checked_passes, passes_wanted);
    end
    $display("mode %s: %0d passes, %0d beats checked, %0d requests, %0d cycles", mode,
             checked_passes, checked_beats, requests_seen, cycle);
    $display("longest token in the lanes %0d cycles, %0d cycles without operands, %0d scale beats",
             prep_worst, starved_cycles, scale_requests);
    $display("%0d token preparations, %0d of them with a choice of pages", order_starts,
             order_choices);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
  end

endmodule
