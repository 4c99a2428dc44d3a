/* verilator lint_off UNUSEDSIGNAL */  // a monitor takes whole port structs and uses a few fields
module mel_ctx_track
  import mel_pkg::*;
#(
    parameter int unsigned JOBS = 2
) (
    input logic clk,
    input logic rst_n,
    input mel_ctrl_t ctrl,
    input logic lookup_valid,
    input logic lookup_ready,
    input mel_ctx_lookup_t lookup,
    input logic lookup_rsp_valid,
    input mel_ctx_lookup_rsp_t lookup_rsp,
    input logic [MEL_CSLOT_W-1:0] read_cslot,
    input mel_ctx_fields_t read_fields,
    input logic read_valid,
    input logic ctxu_valid,
    input logic ctxu_ready,
    input mel_ctxu_t ctxu,
    input logic ctxu_rsp_valid,
    input mel_ctxu_rsp_t ctxu_rsp,
    input logic unpin_valid,
    input logic [MEL_CSLOT_W-1:0] unpin_cslot,
    input logic rd_req_valid,
    input logic rd_req_ready,
    input mel_rd_req_t rd_req,
    input logic rd_beat_valid,
    input mel_rd_beat_t rd_beat,
    input logic rd_done_valid,
    input mel_rd_done_t rd_done,
    input logic wr_req_valid,
    input logic wr_req_ready,
    input mel_wr_req_t wr_req,
    input logic wr_data_valid,
    input logic wr_data_ready,
    input logic bevt_valid,
    input mel_wr_bevt_t bevt,

    // per job
    output logic [JOBS-1:0] lookup_pending,
    output logic [MEL_CTX_W-1:0] lookup_ctx[JOBS],
    output logic [JOBS-1:0] ctxu_pending,
    output logic [JOBS-1:0] write_out,
    output logic [JOBS-1:0] write_data_sent,

    // per line
    output logic [MEL_CACHE_ENTRIES-1:0] line_reading,
    output logic [MEL_CACHE_ENTRIES-1:0] line_beat_seen,
    output logic [MEL_CACHE_ENTRIES-1:0] line_beat_err,
    output logic [3:0] line_pins[MEL_CACHE_ENTRIES],

    // facts about this cycle's events
    output logic rd_fire,
    output logic [MEL_CSLOT_W-1:0] rd_line,
    output logic [MEL_CTX_W-1:0] rd_tag,
    output logic rd_line_holds,
    output logic [MEL_CTX_W-1:0] rd_line_tag,
    output logic rd_write_busy,
    output logic wr_fire,
    output logic wr_read_busy,
    output logic rsp_line_ok,
    output logic [MEL_CTX_W-1:0] rsp_line_tag,
    output logic prev_read_valid,
    output logic [MEL_CSLOT_W-1:0] shown_line,
    output logic [MEL_CSLOT_W-1:0] prev_shown_line,
    output logic [MEL_MAX_HEADS-1:0][MEL_AREA_W-1:0] prev_cur,
    output logic [MEL_MAX_HEADS-1:0][MEL_AREA_W-1:0] prev_run,
    output logic okay_open,

    // ring fields within their bounds
    output logic shown_cur_ok,
    output logic shown_run_ok,
    output logic beat_ring_ok,
    output logic update_ring_ok
);

  localparam int unsigned Lines = MEL_CACHE_ENTRIES;
  localparam int unsigned SeqW = 4;

  typedef logic [MEL_CTX_W-1:0] tag_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [MEL_AREA_W-1:0] area_t;

  // rings that a job accepts, and A/B pairs
  function automatic logic ring_accepted(input logic [MEL_AREA_W-1:0] ring);
    return ring == '0 || (ring >= 3 && 32'(ring) <= MEL_CFG_DEFAULT.ring_slots);
  endfunction

  function automatic logic cur_within(input mel_ctx_fields_t fields);
    logic  bounded;
    area_t areas;
    bounded = 1'b1;
    areas   = mel_area_count(fields.ring);
    for (int head = 0; head < MEL_MAX_HEADS; head++) begin
      if (ring_accepted(fields.ring) && fields.cur[head] >= areas) begin
        bounded = 1'b0;
      end
    end
    return bounded;
  endfunction

  function automatic logic run_within(input mel_ctx_fields_t fields);
    logic  bounded;
    area_t areas;
    bounded = 1'b1;
    areas   = mel_area_count(fields.ring);
    for (int head = 0; head < MEL_MAX_HEADS; head++) begin
      if (ring_accepted(fields.ring) && fields.run[head] > areas - area_t'(2)) begin
        bounded = 1'b0;
      end
    end
    return bounded;
  endfunction

  function automatic tag_t tag_of(input logic [MEL_ADDR_W-1:0] addr);
    logic [MEL_ADDR_W-1:0] offset;
    offset = addr - ctrl.ctx_table_base;
    return offset[6+:MEL_CTX_W];
  endfunction

  // events
  logic lookup_fire;
  logic ctxu_fire;
  logic beat_ctxe;
  logic done_ctxe;
  logic bevt_table;
  logic data_fire;
  tag_t wr_tag;

  assign lookup_fire = lookup_valid && lookup_ready;
  assign ctxu_fire = ctxu_valid && ctxu_ready;
  assign rd_fire = rd_req_valid && rd_req_ready;
  assign rd_line = rd_req.dst_idx[MEL_CSLOT_W-1:0];
  assign rd_tag = tag_of(rd_req.addr);
  assign wr_fire = wr_req_valid && wr_req_ready;
  assign wr_tag = tag_of(wr_req.addr);
  assign data_fire = wr_data_valid && wr_data_ready;
  assign beat_ctxe = rd_beat_valid && rd_beat.dst == MEL_RD_CTXE;
  assign done_ctxe = rd_done_valid && rd_done.dst == MEL_RD_CTXE;
  assign bevt_table = bevt_valid && bevt.src == MEL_WR_TABLE;

  // what each line was last asked to hold
  tag_t line_tag[Lines];
  logic [Lines-1:0] line_holds;
  logic [Lines-1:0] line_ok;

  // table writes, by job
  tag_t write_tag[JOBS];
  logic [MEL_CSLOT_W-1:0] write_line[JOBS];
  seq_t write_seq[JOBS];
  seq_t req_count;
  seq_t data_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_pending <= '0;
      ctxu_pending <= '0;
      write_out <= '0;
      req_count <= '0;
      data_count <= '0;
      for (int job = 0; job < JOBS; job++) begin
        lookup_ctx[job] <= '0;
        write_tag[job]  <= '0;
        write_line[job] <= '0;
        write_seq[job]  <= '0;
      end
    end else begin
      for (int job = 0; job < JOBS; job++) begin
        if (lookup_rsp_valid && int'(lookup_rsp.job) == job) begin
          lookup_pending[job] <= 1'b0;
        end
        if (lookup_fire && int'(lookup.job) == job) begin
          lookup_pending[job] <= 1'b1;
          lookup_ctx[job] <= lookup.ctx;
        end
        if (ctxu_rsp_valid && int'(ctxu_rsp.job) == job) begin
          ctxu_pending[job] <= 1'b0;
        end
        if (ctxu_fire && int'(ctxu.job) == job) begin
          ctxu_pending[job] <= 1'b1;
          write_line[job]   <= ctxu.cslot;
        end
        if (bevt_table && int'(bevt.job) == job) begin
          write_out[job] <= 1'b0;
        end
        if (wr_fire && int'(wr_req.job) == job) begin
          write_out[job] <= 1'b1;
          write_tag[job] <= wr_tag;
          write_seq[job] <= req_count;
        end
      end
      req_count  <= req_count + seq_t'(wr_fire);
      data_count <= data_count + seq_t'(data_fire);
    end
  end

  // data goes out in request order, so the count tells whose beat has left
  always_comb begin
    for (int job = 0; job < JOBS; job++) begin
      automatic seq_t ahead = data_count - write_seq[job];
      write_data_sent[job] = write_out[job] && ahead != '0 && int'(ahead) <= JOBS;
    end
  end

  // line reads and pins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_reading <= '0;
      line_beat_seen <= '0;
      line_beat_err <= '0;
      line_holds <= '0;
      line_ok <= '0;
      for (int line = 0; line < Lines; line++) begin
        line_tag[line]  <= '0;
        line_pins[line] <= '0;
      end
    end else begin
      for (int line = 0; line < Lines; line++) begin
        automatic logic [3:0] pins = line_pins[line];

        if (beat_ctxe && int'(rd_beat.dst_idx) == line) begin
          line_beat_seen[line] <= 1'b1;
          line_beat_err[line]  <= rd_beat.err;
        end
        if (done_ctxe && int'(rd_done.dst_idx) == line) begin
          line_reading[line] <= 1'b0;
          line_holds[line] <= !rd_done.err;
          line_ok[line] <= !rd_done.err;
        end
        if (rd_fire && int'(rd_line) == line) begin
          line_reading[line] <= 1'b1;
          line_beat_seen[line] <= 1'b0;
          line_tag[line] <= rd_tag;
          line_holds[line] <= 1'b1;
          if (!line_holds[line] || line_tag[line] != rd_tag) begin
            line_ok[line] <= 1'b0;
          end
        end

        if (lookup_rsp_valid && !lookup_rsp.err && int'(lookup_rsp.cslot) == line) begin
          pins = pins + 1'b1;
        end
        if (unpin_valid && int'(unpin_cslot) == line) begin
          pins = pins - 1'b1;
        end
        line_pins[line] <= pins;
      end
    end
  end

  // facts for this cycle
  always_comb begin
    rd_line_holds = line_holds[rd_line];
    rd_line_tag   = line_tag[rd_line];
    rd_write_busy = 1'b0;
    for (int job = 0; job < JOBS; job++) begin
      if (write_out[job] && (write_tag[job] == rd_tag || write_line[job] == rd_line)) begin
        rd_write_busy = 1'b1;
      end
    end
    wr_read_busy = 1'b0;
    for (int line = 0; line < Lines; line++) begin
      if (line_reading[line] && line_tag[line] == wr_tag) begin
        wr_read_busy = 1'b1;
      end
    end
    rsp_line_ok  = line_ok[lookup_rsp.cslot];
    rsp_line_tag = line_tag[lookup_rsp.cslot];
  end

  // The read port shows a line one cycle after it is named. Its current areas and runs may
  // change once an OKAY table write of the line is back, up to the cycle that answers the update.
  logic [Lines-1:0] okay_lines;
  logic [MEL_JOB_W-1:0] okay_job[Lines];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      okay_lines <= '0;
      for (int line = 0; line < Lines; line++) begin
        okay_job[line] <= '0;
      end
    end else begin
      for (int line = 0; line < Lines; line++) begin
        if (okay_lines[line] && ctxu_rsp_valid && ctxu_rsp.job == okay_job[line]) begin
          okay_lines[line] <= 1'b0;
        end
      end
      for (int job = 0; job < JOBS; job++) begin
        if (bevt_table && !bevt.err && int'(bevt.job) == job && write_out[job]) begin
          okay_lines[write_line[job]] <= 1'b1;
          okay_job[write_line[job]]   <= MEL_JOB_W'(job);
        end
      end
    end
  end

  assign okay_open = okay_lines[shown_line];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_line <= '0;
      prev_shown_line <= '0;
      prev_read_valid <= 1'b0;
      prev_cur <= '0;
      prev_run <= '0;
    end else begin
      shown_line <= read_cslot;
      prev_shown_line <= shown_line;
      prev_read_valid <= read_valid;
      prev_cur <= read_fields.cur;
      prev_run <= read_fields.run;
    end
  end

  // The host and the scheduler write only entries within these bounds, and the scheduler sends
  // a ROLLBACK only for heads that are not FRESH and whose run reaches back far enough. A
  // ROLLBACK is judged on the line shown at the read port, which is current whenever an update
  // is taken.
  mel_ctx_fields_t beat_fields;
  logic rollback_range_ok;
  logic write_ring_ok;

  assign beat_fields = mel_entry_fields(mel_ctx_entry_t'(rd_beat.data));

  always_comb begin
    rollback_range_ok = ctxu.cslot == shown_line && read_valid && read_fields.ring != '0 &&
        ring_accepted(read_fields.ring) && ctxu.positions != '0 &&
        32'(ctxu.positions) <= MEL_MAX_ROLLBACK;
    for (int head = 0; head < MEL_MAX_HEADS; head++) begin
      if (ctxu.head_mask[head] &&
          (read_fields.fresh[head] || read_fields.run[head] < ctxu.positions)) begin
        rollback_range_ok = 1'b0;
      end
    end
  end

  assign shown_cur_ok = cur_within(read_fields);
  assign shown_run_ok = run_within(read_fields);
  assign beat_ring_ok = cur_within(beat_fields) && run_within(beat_fields);
  assign write_ring_ok = cur_within(ctxu.fields) && run_within(ctxu.fields);
  assign update_ring_ok = (ctxu.op == MEL_CTXU_ROLLBACK) ? rollback_range_ok :
      (ctxu.op != MEL_CTXU_WRITE) || write_ring_ok;

endmodule
