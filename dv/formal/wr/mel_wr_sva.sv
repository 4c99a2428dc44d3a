/* verilator lint_off UNUSEDSIGNAL */  // a monitor takes whole port structs and uses a few fields
module mel_wr_sva
  import mel_pkg::*;
#(
    parameter int unsigned JOBS = 2
) (
    input logic clk,
    input logic rst_n,
    input mel_ctrl_t ctrl,
    input logic fatal,
    input logic [MEL_WR_CLIENTS-1:0] req_valid,
    input logic [MEL_WR_CLIENTS-1:0] req_ready,
    input mel_wr_req_t req[MEL_WR_CLIENTS],
    input logic [MEL_WR_CLIENTS-1:0] data_valid,
    input logic [MEL_WR_CLIENTS-1:0] data_ready,
    input logic bevt_valid,
    input mel_wr_bevt_t bevt,
    input logic [31:0] job_busy,
    input logic aw_valid,
    input logic aw_ready,
    input mel_axi_a_t aw,
    input mel_wr_src_e aw_src,
    input logic w_valid,
    input logic w_ready,
    input mel_axi_w_t w,
    input logic b_valid,
    input logic b_ready,
    input mel_axi_b_t b,
    input logic [MEL_WR_CLIENTS-1:0] active
);

  localparam int unsigned Clients = MEL_WR_CLIENTS;

  typedef struct {
    logic [MEL_JOB_W-1:0] job;
    int beats;
  } request_t;

  // the job of each burst, from the requests of its client in order
  request_t requests[Clients][$];
  logic [MEL_JOB_W-1:0] head_job[Clients];
  logic [MEL_JOB_W-1:0] aw_job;

  /* verilator lint_off BLKSEQ */  // queue updates are blocking by nature
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int client = 0; client < Clients; client++) begin
        requests[client].delete();
        head_job[client] <= '0;
      end
    end else begin
      for (int client = 0; client < Clients; client++) begin
        if (aw_valid && aw_ready && int'(aw_src) == client && requests[client].size() != 0) begin
          requests[client][0].beats -= int'(aw.len) + 1;
          if (requests[client][0].beats <= 0) begin
            void'(requests[client].pop_front());
          end
        end
        if (req_valid[client] && req_ready[client]) begin
          requests[client].push_back('{job: req[client].job, beats: int'(req[client].beats)});
        end
        head_job[client] <= (requests[client].size() != 0) ? requests[client][0].job : '0;
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  assign aw_job = head_job[aw_src];

  logic [JOBS-1:0] job_open;
  logic [Clients-1:0] data_owed;
  logic aw_overrun;
  logic [MEL_AXI_IDS-1:0] id_open;
  logic [MEL_AXI_IDS-1:0] id_data_done;
  logic expect_bevt;
  mel_wr_src_e expect_src;
  logic [MEL_JOB_W-1:0] expect_job;

  mel_wr_track #(
      .JOBS(JOBS)
  ) track (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .data_valid(data_valid),
      .data_ready(data_ready),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw(aw),
      .aw_src(aw_src),
      .aw_job(aw_job),
      .w_valid(w_valid),
      .w_ready(w_ready),
      .w_last(w.last),
      .b_valid(b_valid),
      .b_ready(b_ready),
      .b(b),
      .job_open(job_open),
      .data_owed(data_owed),
      .aw_overrun(aw_overrun),
      .id_open(id_open),
      .id_data_done(id_data_done),
      .expect_bevt(expect_bevt),
      .expect_src(expect_src),
      .expect_job(expect_job)
  );

  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  for (genvar job = 0; job < JOBS; job++) begin : g_job
    a_busy_while_open :
    assert property (@(posedge clk) disable iff (!rst_n) job_open[job] |-> job_busy[job])
    else $error("mel_wr_sva: job %0d not busy with a burst outstanding", job);
  end

  a_aw_within_request :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid && aw_ready |-> !aw_overrun)
  else $error("mel_wr_sva: burst beyond the beats accepted from client %0d", aw_src);

  a_bevt_once :
  assert property (@(posedge clk) disable iff (!rst_n) bevt_valid == expect_bevt)
  else $error("mel_wr_sva: bevt %b with %0d b responses last cycle", bevt_valid, expect_bevt);

  a_bevt_owner :
  assert property (@(posedge clk) disable iff (!rst_n) bevt_valid |->
                   bevt.src == expect_src && bevt.job == expect_job)
  else
    $error(
        "mel_wr_sva: bevt names source %0d job %0d, burst was %0d job %0d",
        bevt.src,
        bevt.job,
        expect_src,
        expect_job
    );

  // ready from registers
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> req_ready == '0)
  else $error("mel_wr_sva: ready raised in reset");

  a_ready_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready))
  else $error("mel_wr_sva: ready raised for two clients");

  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready != '0 |->
                   (req_ready & active) == '0)
  else $error("mel_wr_sva: ready raised for a client whose split is busy");

  a_ready_taken :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready != '0 |->
                   (req_ready & req_valid) != '0)
  else $error("mel_wr_sva: ready raised for a client with no request waiting");

  a_ready_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.quiesce || fatal |=> req_ready == '0)
  else $error("mel_wr_sva: ready raised after a stop");

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid && b_ready |-> id_open[b.id])
  else $error("mel_wr_sva: b on id %0d with no burst", b.id);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mel_wr mel_wr_sva #(
    .JOBS(CFG.num_jobs)
) u_wr_sva (
    .*,
    .aw_src(aw_head.src)
);
