/* verilator lint_off UNUSEDSIGNAL */  // a monitor takes whole port structs and uses a few fields
module mel_ctx_sva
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
    input mel_wr_bevt_t bevt
);

  localparam int unsigned Lines = MEL_CACHE_ENTRIES;
  localparam int unsigned JobIndexW = (JOBS > 1) ? $clog2(JOBS) : 1;

  logic [JOBS-1:0] lookup_pending;
  logic [MEL_CTX_W-1:0] lookup_ctx[JOBS];
  logic [JOBS-1:0] ctxu_pending;
  logic [JOBS-1:0] write_out;
  logic [JOBS-1:0] write_data_sent;
  logic [Lines-1:0] line_reading;
  logic [Lines-1:0] line_beat_seen;
  logic [Lines-1:0] line_beat_err;
  logic [3:0] line_pins[Lines];
  logic rd_fire;
  logic [MEL_CSLOT_W-1:0] rd_line;
  logic [MEL_CTX_W-1:0] rd_tag;
  logic rd_line_holds;
  logic [MEL_CTX_W-1:0] rd_line_tag;
  logic rd_write_busy;
  logic wr_fire;
  logic wr_read_busy;
  logic rsp_line_ok;
  logic [MEL_CTX_W-1:0] rsp_line_tag;
  logic prev_read_valid;
  logic [MEL_CSLOT_W-1:0] shown_line;
  logic [MEL_CSLOT_W-1:0] prev_shown_line;
  logic [MEL_MAX_HEADS-1:0][MEL_AREA_W-1:0] prev_cur;
  logic [MEL_MAX_HEADS-1:0][MEL_AREA_W-1:0] prev_run;
  logic okay_open;
  logic shown_cur_ok;
  logic shown_run_ok;
  logic beat_ring_ok;
  logic update_ring_ok;

  mel_ctx_track #(
      .JOBS(JOBS)
  ) track (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .lookup_valid(lookup_valid),
      .lookup_ready(lookup_ready),
      .lookup(lookup),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp(lookup_rsp),
      .read_cslot(read_cslot),
      .read_fields(read_fields),
      .read_valid(read_valid),
      .ctxu_valid(ctxu_valid),
      .ctxu_ready(ctxu_ready),
      .ctxu(ctxu),
      .ctxu_rsp_valid(ctxu_rsp_valid),
      .ctxu_rsp(ctxu_rsp),
      .unpin_valid(unpin_valid),
      .unpin_cslot(unpin_cslot),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req(rd_req),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat(rd_beat),
      .rd_done_valid(rd_done_valid),
      .rd_done(rd_done),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req(wr_req),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .bevt_valid(bevt_valid),
      .bevt(bevt),
      .lookup_pending(lookup_pending),
      .lookup_ctx(lookup_ctx),
      .ctxu_pending(ctxu_pending),
      .write_out(write_out),
      .write_data_sent(write_data_sent),
      .line_reading(line_reading),
      .line_beat_seen(line_beat_seen),
      .line_beat_err(line_beat_err),
      .line_pins(line_pins),
      .rd_fire(rd_fire),
      .rd_line(rd_line),
      .rd_tag(rd_tag),
      .rd_line_holds(rd_line_holds),
      .rd_line_tag(rd_line_tag),
      .rd_write_busy(rd_write_busy),
      .wr_fire(wr_fire),
      .wr_read_busy(wr_read_busy),
      .rsp_line_ok(rsp_line_ok),
      .rsp_line_tag(rsp_line_tag),
      .prev_read_valid(prev_read_valid),
      .shown_line(shown_line),
      .prev_shown_line(prev_shown_line),
      .prev_cur(prev_cur),
      .prev_run(prev_run),
      .okay_open(okay_open),
      .shown_cur_ok(shown_cur_ok),
      .shown_run_ok(shown_run_ok),
      .beat_ring_ok(beat_ring_ok),
      .update_ring_ok(update_ring_ok)
  );

  logic [JobIndexW-1:0] rsp_job;
  logic [JobIndexW-1:0] update_job;

  assign rsp_job = lookup_rsp.job[JobIndexW-1:0];
  assign update_job = ctxu_rsp.job[JobIndexW-1:0];

  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  // eviction
  a_evict_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_fire && !(rd_line_holds && rd_tag == rd_line_tag) |-> line_pins[rd_line] == '0)
  else $error("mel_ctx_sva: line %0d refilled with another context while pinned", rd_line);

  a_evict_not_filling :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> !line_reading[rd_line])
  else $error("mel_ctx_sva: second fill of line %0d while its read is outstanding", rd_line);

  a_fill_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> !rd_write_busy)
  else $error("mel_ctx_sva: fill of line %0d with a table write outstanding", rd_line);

  a_write_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> !wr_read_busy)
  else $error("mel_ctx_sva: table write issued while a read of the entry is outstanding");

  // answers
  a_lookup_names_line :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid && !lookup_rsp.err |->
                   rsp_line_ok && rsp_line_tag == lookup_ctx[rsp_job])
  else
    $error(
        "mel_ctx_sva: lookup of job %0d answered with line %0d, which does not hold it",
        lookup_rsp.job,
        lookup_rsp.cslot
    );

  a_lookup_once :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid |->
                   int'(lookup_rsp.job) < JOBS && lookup_pending[rsp_job])
  else $error("mel_ctx_sva: lookup answer for job %0d with none pending", lookup_rsp.job);

  a_ctxu_once :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_rsp_valid |->
                   int'(ctxu_rsp.job) < JOBS && ctxu_pending[update_job])
  else $error("mel_ctx_sva: update answer for job %0d with none pending", ctxu_rsp.job);

  // cached ring fields
  a_ring_on_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_valid && prev_read_valid && shown_line == prev_shown_line &&
                   (read_fields.cur != prev_cur || read_fields.run != prev_run) |-> okay_open)
  else
    $error(
        "mel_ctx_sva: current area or run of line %0d changed without an OKAY table write",
        shown_line
    );

  a_cur_bound :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> shown_cur_ok)
  else $error("mel_ctx_sva: line %0d names a current area outside its ring", shown_line);

  a_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> shown_run_ok)
  else $error("mel_ctx_sva: line %0d holds a run above R-2", shown_line);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mel_ctx mel_ctx_sva #(.JOBS(CFG.num_jobs)) u_ctx_sva (.*);
