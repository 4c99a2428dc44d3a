/* verilator lint_off UNUSEDSIGNAL */  // a monitor takes whole port structs and uses a few fields
module mel_wr_track
  import mel_pkg::*;
#(
    parameter int unsigned JOBS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [MEL_WR_CLIENTS-1:0] req_valid,
    input logic [MEL_WR_CLIENTS-1:0] req_ready,
    input mel_wr_req_t req[MEL_WR_CLIENTS],
    input logic [MEL_WR_CLIENTS-1:0] data_valid,
    input logic [MEL_WR_CLIENTS-1:0] data_ready,
    input logic aw_valid,
    input logic aw_ready,
    input mel_axi_a_t aw,
    input mel_wr_src_e aw_src,
    input logic [MEL_JOB_W-1:0] aw_job,
    input logic w_valid,
    input logic w_ready,
    input logic w_last,
    input logic b_valid,
    input logic b_ready,
    input mel_axi_b_t b,

    output logic [JOBS-1:0] job_open,
    output logic [MEL_WR_CLIENTS-1:0] data_owed,
    output logic aw_overrun,
    output logic [MEL_AXI_IDS-1:0] id_open,
    output logic [MEL_AXI_IDS-1:0] id_data_done,
    output logic expect_bevt,
    output mel_wr_src_e expect_src,
    output logic [MEL_JOB_W-1:0] expect_job
);

  localparam int unsigned Clients = MEL_WR_CLIENTS;
  localparam int unsigned Ids = MEL_AXI_IDS;
  localparam int unsigned IdDepth = 4;
  localparam int unsigned SeqW = 7;
  localparam int unsigned JobIndexW = (JOBS > 1) ? $clog2(JOBS) : 1;

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [MEL_BEATS_W+1:0] beats_t;

  typedef struct packed {
    mel_wr_src_e src;
    logic [MEL_JOB_W-1:0] job;
    seq_t seq;
  } burst_t;

  logic   aw_fire;
  logic   b_fire;
  logic   w_last_fire;
  beats_t aw_beats;

  assign aw_fire = aw_valid && aw_ready;
  assign b_fire = b_valid && b_ready;
  assign w_last_fire = w_valid && w_ready && w_last;
  assign aw_beats = beats_t'(aw.len) + 1'b1;

  // beats accepted but not yet on AW, per client and job
  beats_t owed[Clients][JOBS];
  beats_t data_left[Clients];

  // bursts on AW whose response has not yet been reported, per job
  logic [7:0] inflight[JOBS];

  // bursts in flight per id, oldest first
  burst_t id_queue[Ids][IdDepth];
  logic [$clog2(IdDepth+1)-1:0] id_count[Ids];
  seq_t aw_count;
  seq_t w_done_count;

  burst_t b_head;
  logic b_fire_last;
  burst_t b_head_last;

  assign b_head = id_queue[b.id][0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int client = 0; client < Clients; client++) begin
        data_left[client] <= '0;
        for (int job = 0; job < JOBS; job++) begin
          owed[client][job] <= '0;
        end
      end
      for (int job = 0; job < JOBS; job++) begin
        inflight[job] <= '0;
      end
      for (int id = 0; id < Ids; id++) begin
        id_count[id] <= '0;
      end
      aw_count <= '0;
      w_done_count <= '0;
      b_fire_last <= 1'b0;
      b_head_last <= '0;
    end else begin
      for (int client = 0; client < Clients; client++) begin
        automatic beats_t left = data_left[client];
        if (req_valid[client] && req_ready[client]) begin
          left = left + beats_t'(req[client].beats);
        end
        if (data_valid[client] && data_ready[client]) begin
          left = left - 1'b1;
        end
        data_left[client] <= left;

        for (int job = 0; job < JOBS; job++) begin
          automatic beats_t count = owed[client][job];
          if (req_valid[client] && req_ready[client] && int'(req[client].job) == job) begin
            count = count + beats_t'(req[client].beats);
          end
          if (aw_fire && int'(aw_src) == client && int'(aw_job) == job) begin
            count = count - aw_beats;
          end
          owed[client][job] <= count;
        end
      end

      // a response leaves the count in the cycle after its report
      for (int job = 0; job < JOBS; job++) begin
        inflight[job] <= inflight[job] + 8'(aw_fire && int'(aw_job) == job) -
            8'(b_fire_last && int'(b_head_last.job) == job);
      end

      for (int id = 0; id < Ids; id++) begin
        automatic logic push = aw_fire && int'(aw.id) == id;
        automatic logic pop = b_fire && int'(b.id) == id;
        if (pop) begin
          for (int slot = 0; slot < IdDepth - 1; slot++) begin
            id_queue[id][slot] <= id_queue[id][slot+1];
          end
        end
        if (push) begin
          id_queue[id][int'(id_count[id])-int'(pop)] <= '{
              src: aw_src,
              job: aw_job,
              seq: aw_count
          };
        end
        id_count[id] <= id_count[id] + push - pop;
      end
      aw_count <= aw_count + seq_t'(aw_fire);
      w_done_count <= w_done_count + seq_t'(w_last_fire);

      b_fire_last <= b_fire;
      b_head_last <= b_head;
    end
  end

  always_comb begin
    for (int job = 0; job < JOBS; job++) begin
      job_open[job] = inflight[job] != '0;
      for (int client = 0; client < Clients; client++) begin
        if (owed[client][job] != '0) begin
          job_open[job] = 1'b1;
        end
      end
    end
    for (int client = 0; client < Clients; client++) begin
      data_owed[client] = data_left[client] != '0;
    end
    aw_overrun = aw_fire && (int'(aw_src) >= Clients || int'(aw_job) >= JOBS ||
                             owed[aw_src][aw_job[JobIndexW-1:0]] < aw_beats);
    for (int id = 0; id < Ids; id++) begin
      automatic seq_t behind = w_done_count - id_queue[id][0].seq;
      id_open[id] = id_count[id] != '0;
      id_data_done[id] = id_open[id] && behind != '0 && behind <= seq_t'(Ids * IdDepth);
    end
  end

  assign expect_bevt = b_fire_last;
  assign expect_src  = b_head_last.src;
  assign expect_job  = b_head_last.job;

endmodule
