/* verilator lint_off UNUSEDSIGNAL */  // outputs that no property reads are left open
/* verilator lint_off PROCASSINIT */  // the start flag needs a known first value, which a proof may assume
/* verilator lint_off SYNCASYNCNET */  // rst_n also gates the checks, which is no logic
module mel_wr_formal
  import mel_pkg::*;
#(
    parameter int unsigned JOBS = 2,
    parameter int unsigned MAX_BEATS = 2,
    parameter logic [MEL_WR_CLIENTS-1:0] CLIENTS_ON = 6'b011001
) (
    input logic clk,
    input logic rst_n,
    input logic quiesce,
    input logic fatal,
    input logic [MEL_WR_CLIENTS-1:0] req_valid,
    input mel_wr_req_t req_in[MEL_WR_CLIENTS],
    input logic [MEL_WR_CLIENTS-1:0] data_valid,
    input logic job_clear_valid,
    input logic [MEL_JOB_W-1:0] job_clear_job,
    input logic aw_ready,
    input logic w_ready,
    input logic b_valid,
    input mel_axi_b_t b
);

  localparam int unsigned Clients = MEL_WR_CLIENTS;
  localparam mel_cfg_t Cfg = '{num_ctx: 4096, num_pages: 8, num_jobs: JOBS, ring_slots: 10};
  localparam int unsigned JobIndexW = (JOBS > 1) ? $clog2(JOBS) : 1;

  // The source and job of a request ride in address bits 47:40, so that every burst on AW
  // names its owner. Bits 39:32 are held at zero to keep a page carry out of them, and the
  // data is tied off because no property looks at it.
  mel_wr_req_t  req [Clients];
  mel_wr_data_t data[Clients];

  always_comb begin
    for (int client = 0; client < Clients; client++) begin
      req[client] = req_in[client];
      req[client].addr[47:45] = 3'(client);
      req[client].addr[44:40] = req_in[client].job;
      req[client].addr[39:32] = '0;
      req[client].addr[5:0] = '0;
      data[client] = '0;
    end
  end

  mel_ctrl_t ctrl;

  always_comb begin
    ctrl = '0;
    ctrl.quiesce = quiesce;
  end

  logic [Clients-1:0] req_ready;
  logic [Clients-1:0] data_ready;
  logic bevt_valid;
  mel_wr_bevt_t bevt;
  logic [31:0] job_busy;
  logic idle;
  logic progress;
  logic aw_valid;
  mel_axi_a_t aw;
  logic w_valid;
  mel_axi_w_t w;
  logic b_ready;

  mel_wr #(
      .CFG(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .fatal(fatal),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .data_valid(data_valid),
      .data_ready(data_ready),
      .data(data),
      .bevt_valid(bevt_valid),
      .bevt(bevt),
      .job_busy(job_busy),
      .job_clear_valid(job_clear_valid),
      .job_clear_job(job_clear_job),
      .idle(idle),
      .progress(progress),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw(aw),
      .w_valid(w_valid),
      .w_ready(w_ready),
      .w(w),
      .b_valid(b_valid),
      .b_ready(b_ready),
      .b(b),
      .perf_beat()
  );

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
      .aw_src(mel_wr_src_e'(aw.addr[47:45])),
      .aw_job(aw.addr[44:40]),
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

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // requests held until taken
  logic [Clients-1:0] held_valid;
  mel_wr_req_t held_req[Clients];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else begin
      held_valid <= req_valid & ~req_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_req <= req_in;
  end

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      for (int client = 0; client < Clients; client++) begin
        if (req_valid[client]) begin
          assume (CLIENTS_ON[client]);
          assume (int'(req_in[client].job) < JOBS);
          assume (req_in[client].beats != '0 && int'(req_in[client].beats) <= MAX_BEATS);
        end
        if (held_valid[client]) begin
          assume (req_valid[client] && req_in[client] == held_req[client]);
        end
        if (data_valid[client]) begin
          assume (data_owed[client]);
        end
      end
      if (job_clear_valid) begin
        assume (int'(job_clear_job) < JOBS && !job_open[job_clear_job[JobIndexW-1:0]]);
      end
      if (b_valid) begin
        assume (id_data_done[b.id]);
      end
    end
  end

  // properties
  logic busy_dropped;

  always_comb begin
    busy_dropped = 1'b0;
    for (int job = 0; job < JOBS; job++) begin
      if (job_open[job] && !job_busy[job]) begin
        busy_dropped = 1'b1;
      end
    end
  end

  a_busy_while_open :
  assert property (@(posedge clk) !rst_n || !busy_dropped);

  a_aw_within_request :
  assert property (@(posedge clk) !rst_n || !aw_overrun);

  a_bevt_once :
  assert property (@(posedge clk) !rst_n || bevt_valid == expect_bevt);

  a_bevt_owner :
  assert property (@(posedge clk) !rst_n || !bevt_valid ||
                   (bevt.src == expect_src && bevt.job == expect_job));

  // ready from registers
  logic stopped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= 1'b0;
    end else begin
      stopped <= quiesce || fatal;
    end
  end

  a_ready_reset :
  assert property (@(posedge clk) rst_n || req_ready == '0);

  a_ready_one :
  assert property (@(posedge clk) !rst_n || (req_ready & (req_ready - 1'b1)) == '0);

  a_ready_free :
  assert property (@(posedge clk) !rst_n || (req_ready & dut.active) == '0);

  a_ready_taken :
  assert property (@(posedge clk) !rst_n || (req_ready & ~req_valid) == '0);

  a_ready_stopped :
  assert property (@(posedge clk) !rst_n || !stopped || req_ready == '0);

  c_split_burst :
  cover property (@(posedge clk) rst_n && bevt_valid && !bevt.last);

  c_two_jobs_busy :
  cover property (@(posedge clk) rst_n && job_busy[1:0] == 2'b11 && bevt_valid);

endmodule
