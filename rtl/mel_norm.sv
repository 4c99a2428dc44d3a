module mel_norm
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type page_setup_t = mel_page_setup_t,
    parameter type pass_t = mel_pass_t,
    parameter type opnd_t = mel_opnd_t,
    parameter type readout_t = mel_readout_t,
    parameter type rd_beat_t = mel_rd_beat_t,
    parameter type spill_t = mel_spill_t,
    parameter type wr_req_t = mel_wr_req_t,
    parameter type wr_data_t = mel_wr_data_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              page_setup_valid,
    input  page_setup_t                       page_setup,
    input  logic                              rd_beat_valid,
    input  rd_beat_t                          rd_beat,
    input  mel_prof_params_t                  prof_params     [MEL_NUM_BUFS],
    // passes
    output logic                              pass_ready,
    input  logic                              pass_start,
    input  pass_t                             pass,
    input  logic                              opnd_valid,
    input  opnd_t                             opnd,
    input  logic                              readout_valid,
    input  readout_t                          readout,
    output logic                              norm_done_valid,
    output logic             [MEL_PAGE_W-1:0] norm_done_page,
    output logic                              nonfinite_valid,
    output logic             [ MEL_JOB_W-1:0] nonfinite_job,
    // output rows toward the write engine
    output logic                              out_req_valid,
    input  logic                              out_req_ready,
    output wr_req_t                           out_req,
    output logic                              out_data_valid,
    input  logic                              out_data_ready,
    output wr_data_t                          out_data,
    // normalizer spill
    input  logic                              spill_valid,
    output logic                              spill_ready,
    input  spill_t                            spill,
    output logic                              zs_req_valid,
    input  logic                              zs_req_ready,
    output wr_req_t                           zs_req,
    output logic                              zs_data_valid,
    input  logic                              zs_data_ready,
    output wr_data_t                          zs_data,
    output logic                              spill_done_valid,
    output logic             [MEL_PAGE_W-1:0] spill_done_page
);

  localparam int unsigned NumPages = CFG.num_pages;
  localparam int unsigned PageW = $clog2(NumPages);
  localparam int unsigned Lanes = MEL_TILE;
  localparam int unsigned PassSlots = 8;
  localparam int unsigned PassW = $clog2(PassSlots);
  localparam int unsigned ReadoutDepth = 32;
  localparam int unsigned ReadoutCreditW = $clog2(ReadoutDepth + 1);
  localparam int unsigned DataDepth = 4;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned RoundAt = MEL_FP_MUL_LAT;

  typedef logic [PageW-1:0] page_t;
  typedef logic [PassW:0] pass_ptr_t;

  typedef struct packed {
    page_t                 page;
    logic                  dim128;
    logic [MEL_JOB_W-1:0]  job;
    logic [MEL_ADDR_W-1:0] out_addr;
    logic [MEL_ADDR_W-1:0] scale_addr;
    logic                  head_last;
    fp32_t                 eps;
    logic                  round_tz;
    logic                  norm_en;
    logic                  fp8_out;
  } pass_entry_t;

  typedef struct packed {
    logic             valid;
    logic             first;
    logic             last;
    logic [PassW-1:0] slot;
    page_t            page;
    logic [2:0]       row;
  } den_ctrl_t;

  typedef struct packed {
    wr_data_t beat;
    logic     last;
  } out_beat_t;

  typedef struct packed {
    wr_req_t req;
    logic    pass_end;
  } out_req_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the low half of the rounded pattern is dropped by design
  function automatic bf16_t narrow(input fp32_t f, input logic round_tz);
    logic [31:0] rounded;
    if ((f[30:23] == 8'hFF) && (f[22:0] != 23'd0)) return 16'h7FC0;
    if (round_tz) return f[31:16];
    rounded = f + 32'h0000_7FFF + 32'(f[16]);
    return rounded[31:16];
  endfunction

  function automatic logic nonfinite(input fp32_t f);
    return f[30:23] == 8'hFF;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */  // fields that other units use, and queue levels kept for the assertions
  page_setup_t setup_unused;
  rd_beat_t beat_unused;
  pass_t pass_unused;
  opnd_t opnd_unused;
  spill_t spill_unused;
  mel_prof_params_t params_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign setup_unused = page_setup;
  assign beat_unused  = rd_beat;
  assign pass_unused  = pass;
  assign opnd_unused  = opnd;
  assign spill_unused = spill;

  // pass table
  pass_entry_t passes[PassSlots];
  fp32_t recip_of[PassSlots];
  logic [PassSlots-1:0] recip_ready;
  pass_ptr_t start_ptr;
  pass_ptr_t stream_ptr;
  pass_ptr_t zdone_ptr;
  pass_ptr_t out_ptr;
  pass_ptr_t req_ptr;
  pass_ptr_t data_ptr;
  pass_ptr_t done_ptr;
  logic [ReadoutCreditW-1:0] readout_credit;
  logic readout_pop;
  mel_prof_params_t start_params;
  logic [PassW-1:0] start_slot;
  logic [PassW-1:0] stream_slot;
  logic [PassW-1:0] out_slot;
  logic [PassW-1:0] done_slot;

  assign start_params = prof_params[pass.buf_idx];
  assign params_unused = start_params;
  assign start_slot = start_ptr[PassW-1:0];
  assign stream_slot = stream_ptr[PassW-1:0];
  assign out_slot = out_ptr[PassW-1:0];
  assign done_slot = done_ptr[PassW-1:0];
  assign pass_ready = (start_ptr - done_ptr) < pass_ptr_t'(PassSlots) &&
      readout_credit >= ReadoutCreditW'(8);

  always_ff @(posedge clk) begin
    if (pass_start) begin
      passes[start_slot].page <= page_t'(pass.page);
      passes[start_slot].dim128 <= pass.dim128;
      passes[start_slot].job <= pass.job;
      passes[start_slot].out_addr <= pass.out_addr;
      passes[start_slot].scale_addr <= pass.scale_addr;
      passes[start_slot].head_last <= pass.last;
      passes[start_slot].eps <= start_params.eps;
      passes[start_slot].round_tz <= start_params.round_tz;
      passes[start_slot].norm_en <= start_params.norm_en;
      passes[start_slot].fp8_out <= start_params.fp8_out;
    end
  end

  // z store
  mel_vec16_t z_store[NumPages][8];
  logic z_wb_valid;
  page_t z_wb_page;
  logic [2:0] z_wb_row;
  mel_vec16_t z_wb_data;
  page_t setup_page;
  page_t fill_page;
  logic fill_take;

  assign setup_page = page_t'(page_setup.page);
  assign fill_page  = page_t'(rd_beat.dst_idx);
  assign fill_take  = rd_beat_valid && (rd_beat.dst == MEL_RD_ZNORM);

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPages; p++) begin
      for (int row = 0; row < 8; row++) begin
        if (page_setup_valid && page_setup.clear && setup_page == page_t'(p)) begin
          z_store[p][row] <= '0;
        end
        if (fill_take && fill_page == page_t'(p) && rd_beat.dst_off[2:0] == 3'(row)) begin
          z_store[p][row] <= rd_beat.data;
        end
        if (z_wb_valid && z_wb_page == page_t'(p) && z_wb_row == 3'(row)) begin
          z_store[p][row] <= z_wb_data;
        end
      end
    end
  end

  // z update on the first column tile of each row
  logic zin_valid;
  den_ctrl_t zin_ctrl;
  mel_vec16_t zin_k;
  mel_vec16_t zin_a;
  mel_vec16_t zin_q;
  mel_vec16_t z_old;
  logic stream_last_row;

  assign stream_last_row = opnd.row_tile == (passes[stream_slot].dim128 ? 3'd7 : 3'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zin_valid <= 1'b0;
      zin_ctrl  <= '0;
    end else begin
      zin_valid <= opnd_valid && (opnd.col_tile == '0);
      zin_ctrl.valid <= opnd_valid && (opnd.col_tile == '0);
      zin_ctrl.first <= (opnd.row_tile == '0);
      zin_ctrl.last <= stream_last_row;
      zin_ctrl.slot <= stream_slot;
      zin_ctrl.page <= page_t'(opnd.page);
      zin_ctrl.row <= opnd.row_tile;
    end
  end

  // The old z row is read a cycle ahead, beside the operands, so that the store select does not
  // share a cycle with the first FMA stage. A write in that same cycle is forwarded.
  page_t z_rd_page;
  logic [2:0] z_rd_row;
  mel_vec16_t z_rd_data;

  assign z_rd_page = page_t'(opnd.page);
  assign z_rd_row  = opnd.row_tile;

  always_comb begin
    z_rd_data = z_store[z_rd_page][z_rd_row];
    if (page_setup_valid && page_setup.clear && setup_page == z_rd_page) begin
      z_rd_data = '0;
    end
    if (fill_take && fill_page == z_rd_page && rd_beat.dst_off[2:0] == z_rd_row) begin
      z_rd_data = rd_beat.data;
    end
    if (z_wb_valid && z_wb_page == z_rd_page && z_wb_row == z_rd_row) begin
      z_rd_data = z_wb_data;
    end
  end

  always_ff @(posedge clk) begin
    zin_k <= opnd.k;
    zin_a <= opnd.a;
    zin_q <= opnd.q;
    z_old <= z_rd_data;
  end

  mel_vec16_t z_new;
  mel_vec16_t q_line[MEL_FP_FMA_LAT];
  mel_vec16_t u;
  den_ctrl_t zctrl_line[MEL_FP_FMA_LAT];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_zlane
    mel_fp_fma u_z (
        .clk(clk),
        .a  (zin_a[lane]),
        .b  (z_old[lane]),
        .c  (zin_k[lane]),
        .y  (z_new[lane])
    );

    mel_fp_mul u_u (
        .clk(clk),
        .a  (q_line[MEL_FP_FMA_LAT-1][lane]),
        .b  (z_new[lane]),
        .y  (u[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < MEL_FP_FMA_LAT; stage++) zctrl_line[stage] <= '0;
    end else begin
      zctrl_line[0] <= zin_ctrl;
      for (int stage = 1; stage < MEL_FP_FMA_LAT; stage++) zctrl_line[stage] <= zctrl_line[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    q_line[0] <= zin_q;
    for (int stage = 1; stage < MEL_FP_FMA_LAT; stage++) q_line[stage] <= q_line[stage-1];
  end

  assign z_wb_valid = zctrl_line[MEL_FP_FMA_LAT-1].valid;
  assign z_wb_page  = zctrl_line[MEL_FP_FMA_LAT-1].page;
  assign z_wb_row   = zctrl_line[MEL_FP_FMA_LAT-1].row;
  assign z_wb_data  = z_new;

  // denominator and reciprocal
  logic [PassW-1:0] sum_slot;
  fp32_t recip;
  logic recip_valid;
  logic [PassW-1:0] recip_slot;

  mel_norm_den #(
      .SLOT_W  (PassW),
      .CTRL_LAT(MEL_FP_FMA_LAT + MEL_FP_MUL_LAT)
  ) u_den (
      .clk(clk),
      .rst_n(rst_n),
      .row_valid(zin_ctrl.valid),
      .row_first(zin_ctrl.first),
      .row_last(zin_ctrl.last),
      .row_slot(zin_ctrl.slot),
      .u(u),
      .sum_slot(sum_slot),
      .sum_eps(passes[sum_slot].eps),
      .recip_valid(recip_valid),
      .recip_slot(recip_slot),
      .recip(recip)
  );

  always_ff @(posedge clk) begin
    if (recip_valid) recip_of[recip_slot] <= recip;
  end

  // readout queue
  logic readout_push_ready;
  logic readout_head_valid;
  readout_t readout_head;
  logic [$clog2(ReadoutDepth+1)-1:0] readout_count;

  mel_fifo #(
      .T(readout_t),
      .DEPTH(ReadoutDepth)
  ) u_readout_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(readout_valid),
      .push_ready(readout_push_ready),
      .push_data(readout),
      .pop_valid(readout_head_valid),
      .pop_ready(readout_pop),
      .pop_data(readout_head),
      .count(readout_count)
  );

  // output scaling and rounding
  logic req_push_ready;
  logic data_push_ready;
  logic [$clog2(DataDepth+1)-1:0] data_count;
  logic [2:0] beats_promised;
  logic [MEL_FP_MUL_LAT:0] scale_valid;
  logic [MEL_FP_MUL_LAT:0] scale_odd;
  logic [MEL_FP_MUL_LAT:0] scale_last;
  logic [PassW-1:0] scale_slot[MEL_FP_MUL_LAT+1];
  mel_vec16_t raw_line[RoundAt+1];
  mel_vec16_t scaled;
  mel_vec16_t head_sum;

  assign head_sum = readout_head.sum;
  logic req_push;
  out_req_t req_entry;
  logic bf16_req_push;
  logic bf16_promise;
  logic fp8_req_valid;
  wr_req_t fp8_req;
  logic fp8_req_pass_end;
  logic fp8_promise;
  logic fp8_tile_room;
  logic fp8_quiet;
  logic beat_room;
  /* verilator lint_off UNUSEDSIGNAL */  // only the request fields are read here
  pass_entry_t out_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // A BF16 row waits until the FP8 rows ahead of it are written, because its request is queued
  // at once and would otherwise pass theirs.
  assign out_entry = passes[out_slot];
  assign beat_room = 32'(data_count) + 32'(beats_promised) < DataDepth;
  assign readout_pop = readout_head_valid && (out_ptr != zdone_ptr) && recip_ready[out_slot] &&
      (out_entry.fp8_out ? fp8_tile_room :
       readout_head.col_tile[0] ? beat_room :
       (readout_head.col_tile != '0 || (req_push_ready && fp8_quiet)));
  assign bf16_req_push = readout_pop && !out_entry.fp8_out && (readout_head.col_tile == '0);
  assign bf16_promise = readout_pop && !out_entry.fp8_out && readout_head.col_tile[0];
  assign req_push = bf16_req_push || fp8_req_valid;
  assign req_entry = fp8_req_valid ?
      '{req: fp8_req, pass_end: fp8_req_pass_end} :
      '{
          req: '{
              addr: out_entry.out_addr,
              beats: out_entry.dim128 ? MEL_BEATS_W'(4) : MEL_BEATS_W'(2),
              job: out_entry.job,
              cq: 2'd0
          },
          pass_end: 1'b1
      };

  // The operands are registered to keep the reciprocal select off the first multiply stage. The
  // reciprocal has one kept copy per group of four lanes, so that no register drives every lane.
  localparam int unsigned GroupSize = 4;
  localparam int unsigned Groups = Lanes / GroupSize;

  if (Lanes % GroupSize != 0) begin : g_group_check
    $error("mel_norm: the reciprocal copies need whole groups of lanes");
  end

  mel_vec16_t scale_sum;
  (* keep *) fp32_t scale_recip[Groups];

  always_ff @(posedge clk) begin
    scale_sum <= head_sum;
    for (int group = 0; group < Groups; group++) begin
      scale_recip[group] <= recip_of[out_slot];
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_scale
    mel_fp_mul u_scale (
        .clk(clk),
        .a  (scale_sum[lane]),
        .b  (scale_recip[lane/GroupSize]),
        .y  (scaled[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid <= '0;
      scale_odd   <= '0;
      scale_last  <= '0;
      for (int stage = 0; stage <= MEL_FP_MUL_LAT; stage++) scale_slot[stage] <= '0;
    end else begin
      scale_valid <= {scale_valid[MEL_FP_MUL_LAT-1:0], readout_pop};
      scale_odd <= {scale_odd[MEL_FP_MUL_LAT-1:0], readout_head.col_tile[0]};
      scale_last <= {scale_last[MEL_FP_MUL_LAT-1:0], readout_head.last};
      scale_slot[0] <= out_slot;
      for (int stage = 1; stage <= MEL_FP_MUL_LAT; stage++)
      scale_slot[stage] <= scale_slot[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    raw_line[0] <= head_sum;
    for (int stage = 1; stage <= RoundAt; stage++) raw_line[stage] <= raw_line[stage-1];
  end

  // narrow and pack
  logic at_round_valid;
  logic [PassW-1:0] at_round_slot;
  mel_vec16_t result;
  logic [255:0] half_beat;
  logic [255:0] low_half;
  logic result_nonfinite;
  logic pass_nonfinite;
  logic data_push;
  out_beat_t data_entry;
  logic at_round_fp8;
  logic bf16_data_push;
  logic fp8_data_valid;
  wr_data_t fp8_data;
  logic fp8_data_last;
  logic fp8_data_promised;

  assign at_round_valid = scale_valid[RoundAt];
  assign at_round_slot  = scale_slot[RoundAt];
  assign at_round_fp8   = passes[at_round_slot].fp8_out;

  always_comb begin
    result_nonfinite = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      result[lane] = passes[at_round_slot].norm_en ? scaled[lane] : raw_line[RoundAt][lane];
      half_beat[16*lane+:16] = narrow(result[lane], passes[at_round_slot].round_tz);
      result_nonfinite = result_nonfinite || nonfinite(result[lane]);
    end
  end

  assign bf16_data_push = at_round_valid && !at_round_fp8 && scale_odd[RoundAt];
  assign data_push = bf16_data_push || fp8_data_valid;
  assign data_entry = fp8_data_valid ?
      '{beat: fp8_data, last: fp8_data_last} :
      '{beat: '{data: {half_beat, low_half}, strb: '1}, last: scale_last[RoundAt]};

  // FP8 rows
  mel_norm_fp8 #(
      .NUM_PAGES(NumPages),
      .wr_req_t (wr_req_t),
      .wr_data_t(wr_data_t)
  ) u_fp8 (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (pass_start && start_params.fp8_out),
      .start_page     (page_t'(pass.page)),
      .claim          (readout_pop && out_entry.fp8_out),
      .tile_room      (fp8_tile_room),
      .quiet          (fp8_quiet),
      .tile_valid     (at_round_valid && at_round_fp8),
      .tile           (result),
      .tile_last      (scale_last[RoundAt]),
      .tile_page      (passes[at_round_slot].page),
      .tile_dim128    (passes[at_round_slot].dim128),
      .tile_job       (passes[at_round_slot].job),
      .tile_out_addr  (passes[at_round_slot].out_addr),
      .tile_scale_addr(passes[at_round_slot].scale_addr),
      .tile_head_last (passes[at_round_slot].head_last),
      .tile_round_tz  (passes[at_round_slot].round_tz),
      .req_room       (req_push_ready),
      .beat_room      (beat_room),
      .promise        (fp8_promise),
      .req_valid      (fp8_req_valid),
      .req            (fp8_req),
      .req_pass_end   (fp8_req_pass_end),
      .data_valid     (fp8_data_valid),
      .data           (fp8_data),
      .data_last      (fp8_data_last),
      .data_promised  (fp8_data_promised)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_nonfinite <= 1'b0;
      nonfinite_valid <= 1'b0;
      nonfinite_job <= '0;
      low_half <= '0;
    end else begin
      nonfinite_valid <= 1'b0;
      if (at_round_valid) begin
        if (!scale_odd[RoundAt]) low_half <= half_beat;
        if (scale_last[RoundAt]) begin
          pass_nonfinite  <= 1'b0;
          nonfinite_valid <= pass_nonfinite || result_nonfinite;
          nonfinite_job   <= passes[at_round_slot].job;
        end else begin
          pass_nonfinite <= pass_nonfinite || result_nonfinite;
        end
      end
    end
  end

  // write requests and beats
  out_beat_t data_head;
  out_req_t req_head;
  logic [$clog2(ReqDepth+1)-1:0] req_count;

  mel_fifo #(
      .T(out_req_t),
      .DEPTH(ReqDepth)
  ) u_req_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(req_push),
      .push_ready(req_push_ready),
      .push_data(req_entry),
      .pop_valid(out_req_valid),
      .pop_ready(out_req_ready),
      .pop_data(req_head),
      .count(req_count)
  );

  assign out_req = req_head.req;

  mel_fifo #(
      .T(out_beat_t),
      .DEPTH(DataDepth)
  ) u_data_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(data_push),
      .push_ready(data_push_ready),
      .push_data(data_entry),
      .pop_valid(out_data_valid),
      .pop_ready(out_data_ready),
      .pop_data(data_head),
      .count(data_count)
  );

  assign out_data = data_head.beat;

  // pass pointers and completion
  logic done_fire;
  logic promise;
  logic promise_kept;

  assign promise = bf16_promise || fp8_promise;
  assign promise_kept = bf16_data_push || (fp8_data_valid && fp8_data_promised);
  assign done_fire = (done_ptr != req_ptr) && (done_ptr != data_ptr) && (done_ptr != zdone_ptr);
  assign norm_done_valid = done_fire;
  assign norm_done_page = MEL_PAGE_W'(passes[done_slot].page);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_ptr <= '0;
      stream_ptr <= '0;
      zdone_ptr <= '0;
      out_ptr <= '0;
      req_ptr <= '0;
      data_ptr <= '0;
      done_ptr <= '0;
      recip_ready <= '0;
      readout_credit <= ReadoutCreditW'(ReadoutDepth);
      beats_promised <= '0;
    end else begin
      readout_credit <= readout_credit + ReadoutCreditW'(readout_pop) -
          (pass_start ? (pass.dim128 ? ReadoutCreditW'(8) : ReadoutCreditW'(4)) : '0);
      beats_promised <= beats_promised + 3'(promise) - 3'(promise_kept);
      if (pass_start) begin
        start_ptr <= start_ptr + 1'b1;
        recip_ready[start_slot] <= 1'b0;
      end
      if (opnd_valid && opnd.last) stream_ptr <= stream_ptr + 1'b1;
      if (z_wb_valid && zctrl_line[MEL_FP_FMA_LAT-1].last) zdone_ptr <= zdone_ptr + 1'b1;
      if (recip_valid) recip_ready[recip_slot] <= 1'b1;
      if (readout_pop && readout_head.last) out_ptr <= out_ptr + 1'b1;
      if (out_req_valid && out_req_ready && req_head.pass_end) req_ptr <= req_ptr + 1'b1;
      if (out_data_valid && out_data_ready && data_head.last) data_ptr <= data_ptr + 1'b1;
      if (done_fire) done_ptr <= done_ptr + 1'b1;
    end
  end

  // z spill
  logic spill_busy;
  page_t spill_page;
  logic [2:0] spill_beat;
  logic [2:0] spill_last_beat;
  logic spill_req_sent;
  logic spill_data_sent;

  assign spill_ready = !spill_busy;
  assign zs_data_valid = spill_busy && !spill_data_sent;
  assign zs_data = '{data: z_store[spill_page][spill_beat], strb: '1};
  assign spill_done_page = MEL_PAGE_W'(spill_page);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_busy <= 1'b0;
      spill_page <= '0;
      spill_beat <= '0;
      spill_last_beat <= '0;
      spill_req_sent <= 1'b0;
      spill_data_sent <= 1'b0;
      zs_req_valid <= 1'b0;
      zs_req <= '0;
      spill_done_valid <= 1'b0;
    end else begin
      spill_done_valid <= 1'b0;
      if (zs_req_valid && zs_req_ready) begin
        zs_req_valid   <= 1'b0;
        spill_req_sent <= 1'b1;
      end
      if (zs_data_valid && zs_data_ready) begin
        spill_beat <= spill_beat + 3'd1;
        if (spill_beat == spill_last_beat) spill_data_sent <= 1'b1;
      end
      if (spill_busy && spill_req_sent && spill_data_sent) begin
        spill_busy <= 1'b0;
        spill_done_valid <= 1'b1;
      end
      if (spill_valid && spill_ready) begin
        spill_busy <= 1'b1;
        spill_page <= page_t'(spill.page);
        spill_beat <= '0;
        spill_last_beat <= spill.dim128 ? 3'd7 : 3'd3;
        spill_req_sent <= 1'b0;
        spill_data_sent <= 1'b0;
        zs_req_valid <= 1'b1;
        zs_req <= '{
            addr: spill.z_addr,
            beats: spill.dim128 ? MEL_BEATS_W'(8) : MEL_BEATS_W'(4),
            job: spill.job,
            cq: 2'd0
        };
      end
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  a_readout_room :
  assert property (@(posedge clk) disable iff (!rst_n) readout_valid |-> readout_push_ready)
  else $error("mel_norm: readout queue overflow");

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> data_push_ready)
  else $error("mel_norm: output beat queue overflow");

  a_queue_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(readout_count) <= ReadoutDepth && 32'(req_count) <= ReqDepth)
  else $error("mel_norm: queue level out of range");

  a_start_room :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> pass_ready)
  else $error("mel_norm: pass start while not ready");

  a_readout_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   readout_pop |-> page_t'(readout_head.page) == out_entry.page &&
                   readout_head.last == (readout_head.col_tile == (out_entry.dim128 ? 3'd7 : 3'd3)))
  else $error("mel_norm: readout does not belong to the pass in order");

  a_opnd_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   opnd_valid |-> stream_ptr != start_ptr &&
                   page_t'(opnd.page) == passes[stream_slot].page)
  else $error("mel_norm: operand beat without a started pass");

  for (genvar stage = 0; stage < MEL_FP_FMA_LAT; stage++) begin : g_z_hazard
    a_z_hazard :
    assert property (@(posedge clk) disable iff (!rst_n)
                     zin_valid && zctrl_line[stage].valid |->
                     zctrl_line[stage].page != zin_ctrl.page || zctrl_line[stage].row != zin_ctrl.row)
    else
      $error(
          "mel_norm: z read of page %0d row %0d while its update is in flight",
          zin_ctrl.page,
          zin_ctrl.row
      );
  end

  a_fill_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_take |-> !(z_wb_valid && z_wb_page == fill_page))
  else $error("mel_norm: z fill of page %0d during its update", fill_page);

  a_req_push_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(bf16_req_push && fp8_req_valid) &&
                   !(bf16_data_push && fp8_data_valid) && !(bf16_promise && fp8_promise))
  else $error("mel_norm: BF16 and FP8 rows queued writes in one cycle");

  a_req_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_push |-> req_push_ready)
  else $error("mel_norm: output request queue overflow");

  a_out_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_req_valid && !out_req_ready |=> out_req_valid && $stable(
      out_req
  ))
  else $error("mel_norm: output request changed before it was taken");

  a_out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_data_valid && !out_data_ready |=> out_data_valid && $stable(
      out_data
  ))
  else $error("mel_norm: output beat changed before it was taken");

  a_zs_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   zs_req_valid && !zs_req_ready |=> zs_req_valid && $stable(
      zs_req
  ))
  else $error("mel_norm: z spill request changed before it was taken");

  a_zs_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   zs_data_valid && !zs_data_ready |=> zs_data_valid && $stable(
      zs_data
  ))
  else $error("mel_norm: z spill beat changed before it was taken");

  a_spill_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) spill_valid |-> spill_ready)
  else $error("mel_norm: spill strobe while a spill is running");

  // z of a page being spilled is read out in place, so nothing may write it meanwhile
  a_spill_z_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) spill_busy |->
                   !(zin_valid && zin_ctrl.page == spill_page) &&
                   !(z_wb_valid && z_wb_page == spill_page) &&
                   !(fill_take && fill_page == spill_page) &&
                   !(page_setup_valid && setup_page == spill_page))
  else $error("mel_norm: z of page %0d written while it is spilled", spill_page);

  // case equality, because the copies hold unknowns until the first pass has a reciprocal
  for (genvar group = 1; group < Groups; group++) begin : g_recip_copy
    a_recip_copies :
    assert property (@(posedge clk) disable iff (!rst_n) scale_recip[group] === scale_recip[0])
    else $error("mel_norm: reciprocal copy of group %0d differs from group 0", group);
  end
`endif

endmodule
