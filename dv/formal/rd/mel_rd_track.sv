/* verilator lint_off UNUSEDSIGNAL */  // a monitor takes whole port structs and uses a few fields
module mel_rd_track
  import mel_pkg::*;
#(
    parameter int unsigned ID_DEPTH  = 4,
    parameter int unsigned ENTRIES   = MEL_MAX_RD_BURSTS,
    parameter int unsigned FILL_CAP  = 8,
    parameter int unsigned COPY_TURN = 7
) (
    input logic clk,
    input logic rst_n,
    input logic [MEL_RD_CLIENTS-1:0] req_valid,
    input logic [MEL_RD_CLIENTS-1:0] req_ready,
    input mel_rd_req_t req[MEL_RD_CLIENTS],
    input logic ar_valid,
    input logic ar_ready,
    input mel_axi_a_t ar,
    input logic [2:0] ar_client,
    input logic r_valid,
    input logic r_ready,
    input mel_axi_r_t r,
    input logic beat_valid,
    input mel_rd_beat_t beat,
    input logic done_valid,
    input mel_rd_done_t done,

    // burst issue and entry allocation inside the engine
    input logic [MEL_RD_CLIENTS-1:0] issue_grant,
    input logic request_alloc,
    input logic [$clog2(ENTRIES)-1:0] request_alloc_idx,
    input logic burst_alloc,
    input logic [$clog2(ENTRIES)-1:0] burst_alloc_idx,

    output logic [MEL_AXI_IDS-1:0] id_open,
    output logic [MEL_AXI_IDS-1:0] id_full,
    output logic [7:0] r_head_len,
    output logic [7:0] r_head_count,
    output logic ar_in_order,
    output logic expect_beat,
    output logic beat_in_place,
    output logic expect_done,
    output logic done_matches,
    output logic request_reused,
    output logic burst_reused,
    output logic [4:0] capped_open,
    output logic copy_due,
    output logic copy_turn_kept
);

  localparam int unsigned Clients = MEL_RD_CLIENTS;
  localparam int unsigned Entries = ENTRIES;
  localparam int unsigned CapW = $clog2(FILL_CAP + 1) + 1;
  localparam int unsigned TurnW = $clog2(COPY_TURN + 1);
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned Ids = MEL_AXI_IDS;
  localparam int unsigned ClientDepth = 4;
  localparam int unsigned IssueDepth = 4;
  localparam int unsigned LineW = 6;

  typedef logic [EntryW-1:0] entry_t;
  typedef logic [MEL_BEATS_W-1:0] beats_t;

  typedef struct packed {
    entry_t tag;
    beats_t start;
    logic [7:0] len;
    logic capped;
  } burst_t;

  logic accept_fire;
  logic [2:0] accept_client;
  logic ar_fire;
  logic r_take;

  always_comb begin
    accept_fire   = 1'b0;
    accept_client = '0;
    for (int client = 0; client < Clients; client++) begin
      if (req_valid[client] && req_ready[client]) begin
        accept_fire   = 1'b1;
        accept_client = 3'(client);
      end
    end
  end

  assign ar_fire = ar_valid && ar_ready;
  assign r_take  = r_valid && r_ready;

  // accepted requests, named by the entry the engine gave them
  mel_rd_req_t request[Entries];
  logic [Entries-1:0] request_open;
  beats_t issued[Entries];
  beats_t delivered[Entries];
  logic [Entries-1:0] request_err;

  // requests of each client with beats not yet on AR, oldest first
  entry_t client_queue[Clients][ClientDepth];
  logic [2:0] client_count[Clients];

  // entries allocated to bursts still in the engine's AR queue
  entry_t issue_queue[IssueDepth];
  logic [2:0] issue_count;
  logic [Entries-1:0] burst_open;

  // bursts on AR per id, oldest first, and the burst entry of each
  burst_t id_queue[Ids][ID_DEPTH];
  entry_t id_entry[Ids][ID_DEPTH];
  logic [7:0] id_count[Ids];
  logic [7:0] head_count[Ids];

  // one beat in each stage between R and the beat bus
  logic [1:0] pipe_valid;
  entry_t pipe_tag[2];
  beats_t pipe_offset[2];
  logic [1:0] pipe_err;
  logic done_due;
  entry_t done_tag;

  // burst on AR against its request
  entry_t ar_tag;
  mel_rd_req_t ar_request;
  logic final_beat;

  assign ar_tag = client_queue[ar_client][0];
  assign ar_request = request[ar_tag];
  assign final_beat = pipe_valid[1] && delivered[pipe_tag[1]] + 1'b1 == request[pipe_tag[1]].beats;

  always_comb begin
    ar_in_order = int'(ar_client) < Clients && client_count[ar_client] != '0 &&
        request_open[ar_tag] && issued[ar_tag] + beats_t'(ar.len) + 1'b1 <= ar_request.beats &&
        ar.addr == ar_request.addr + (MEL_ADDR_W'(issued[ar_tag]) << LineW);
  end

  // queue moves of this cycle
  logic [Clients-1:0] client_push;
  logic [Clients-1:0] client_pop;
  logic [Ids-1:0] id_push;
  logic [Ids-1:0] id_pop;
  logic [Ids-1:0] id_beat;

  always_comb begin
    for (int client = 0; client < Clients; client++) begin
      client_push[client] = accept_fire && int'(accept_client) == client;
      client_pop[client] = ar_fire && int'(ar_client) == client &&
          issued[ar_tag] + beats_t'(ar.len) + 1'b1 >= ar_request.beats;
    end
    for (int id = 0; id < Ids; id++) begin
      id_push[id] = ar_fire && int'(ar.id) == id;
      id_beat[id] = r_take && int'(r.id) == id;
      id_pop[id]  = id_beat[id] && r.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_open <= '0;
      burst_open <= '0;
      issue_count <= '0;
      pipe_valid <= '0;
      done_due <= 1'b0;
      for (int client = 0; client < Clients; client++) begin
        client_count[client] <= '0;
      end
      for (int id = 0; id < Ids; id++) begin
        id_count[id]   <= '0;
        head_count[id] <= '0;
      end
    end else begin
      if (accept_fire) begin
        request_open[request_alloc_idx] <= 1'b1;
      end
      for (int client = 0; client < Clients; client++) begin
        client_count[client] <= client_count[client] + 3'(client_push[client]) -
            3'(client_pop[client]);
      end

      if (burst_alloc) begin
        burst_open[burst_alloc_idx] <= 1'b1;
      end
      issue_count <= issue_count + 3'(burst_alloc) - 3'(ar_fire);

      for (int id = 0; id < Ids; id++) begin
        if (id_beat[id]) begin
          head_count[id] <= r.last ? '0 : head_count[id] + 1'b1;
        end
        if (id_pop[id]) begin
          burst_open[id_entry[id][0]] <= 1'b0;
        end
        id_count[id] <= id_count[id] + 8'(id_push[id]) - 8'(id_pop[id]);
      end

      pipe_valid <= {pipe_valid[0], r_take};
      if (final_beat) begin
        request_open[pipe_tag[1]] <= 1'b0;
      end
      done_due <= final_beat;
    end
  end

  always_ff @(posedge clk) begin
    // acceptance
    if (accept_fire) begin
      request[request_alloc_idx] <= req[accept_client];
      issued[request_alloc_idx] <= '0;
      delivered[request_alloc_idx] <= '0;
      request_err[request_alloc_idx] <= 1'b0;
    end

    // bursts leave the client queues on AR
    for (int client = 0; client < Clients; client++) begin
      if (client_pop[client]) begin
        for (int slot = 0; slot < ClientDepth - 1; slot++) begin
          client_queue[client][slot] <= client_queue[client][slot+1];
        end
      end
      if (client_push[client]) begin
        client_queue[client][int'(client_count[client])-int'(client_pop[client])] <=
            request_alloc_idx;
      end
    end
    if (ar_fire) begin
      issued[ar_tag] <= issued[ar_tag] + beats_t'(ar.len) + 1'b1;
    end

    // burst entries follow the AR queue
    if (ar_fire) begin
      for (int slot = 0; slot < IssueDepth - 1; slot++) begin
        issue_queue[slot] <= issue_queue[slot+1];
      end
    end
    if (burst_alloc) begin
      issue_queue[int'(issue_count)-int'(ar_fire)] <= burst_alloc_idx;
    end

    // per-id order
    for (int id = 0; id < Ids; id++) begin
      if (id_pop[id]) begin
        for (int slot = 0; slot < ID_DEPTH - 1; slot++) begin
          id_queue[id][slot] <= id_queue[id][slot+1];
          id_entry[id][slot] <= id_entry[id][slot+1];
        end
      end
      if (id_push[id]) begin
        id_queue[id][int'(id_count[id])-int'(id_pop[id])] <= '{
            tag: ar_tag,
            start: issued[ar_tag],
            len: ar.len,
            capped: ar_client == 3'(MEL_RDC_FILL) || ar_client == 3'(MEL_RDC_COPY)
        };
        id_entry[id][int'(id_count[id])-int'(id_pop[id])] <= issue_queue[0];
      end
    end

    // beats through the engine
    pipe_tag[0] <= id_queue[r.id][0].tag;
    pipe_offset[0] <= id_queue[r.id][0].start + beats_t'(head_count[r.id]);
    pipe_err[0] <= r.resp[1];
    pipe_tag[1] <= pipe_tag[0];
    pipe_offset[1] <= pipe_offset[0];
    pipe_err[1] <= pipe_err[0];
    if (pipe_valid[1]) begin
      delivered[pipe_tag[1]] <= delivered[pipe_tag[1]] + 1'b1;
      if (pipe_err[1]) begin
        request_err[pipe_tag[1]] <= 1'b1;
      end
    end
    done_tag <= pipe_tag[1];
  end

  // facts for this cycle
  mel_rd_req_t beat_request;
  mel_rd_req_t done_request;

  assign beat_request = request[pipe_tag[1]];
  assign done_request = request[done_tag];
  assign expect_beat = pipe_valid[1];
  assign beat_in_place = request_open[pipe_tag[1]] &&
      delivered[pipe_tag[1]] < beat_request.beats &&
      beat.dst == beat_request.dst && beat.dst_idx == beat_request.dst_idx &&
      beat.dst_off == beat_request.dst_off + MEL_DSTOFF_W'(pipe_offset[1]) &&
      beat.err == pipe_err[1];
  assign expect_done = done_due;
  assign done_matches = done.dst == done_request.dst && done.dst_idx == done_request.dst_idx &&
      done.dst_off == done_request.dst_off && done.job == done_request.job &&
      done.err == request_err[done_tag];
  assign request_reused = request_alloc && request_open[request_alloc_idx];
  assign burst_reused = burst_alloc && burst_open[burst_alloc_idx];
  // copy turn: once COPY_TURN bursts have passed a waiting copy, the copy goes next, and only
  // uncapped bursts may pass it while the cap is full
  logic copy_waiting;
  logic [TurnW-1:0] copy_passed;
  logic [CapW-1:0] capped_issued;
  logic capped_back;
  logic issue_any;

  assign issue_any = issue_grant != '0;
  assign copy_due  = copy_waiting && copy_passed == TurnW'(COPY_TURN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_waiting <= 1'b0;
      copy_passed <= '0;
      capped_issued <= '0;
      capped_back <= 1'b0;
    end else begin
      copy_waiting <= (copy_waiting && !issue_grant[MEL_RDC_COPY]) ||
          (req_valid[MEL_RDC_COPY] && req_ready[MEL_RDC_COPY]);
      if (issue_grant[MEL_RDC_COPY]) begin
        copy_passed <= '0;
      end else if (issue_any && copy_waiting && !copy_due) begin
        copy_passed <= copy_passed + 1'b1;
      end
      capped_back <= r_take && r.last && id_queue[r.id][0].capped;
      capped_issued <= capped_issued +
          CapW'(issue_grant[MEL_RDC_FILL] || issue_grant[MEL_RDC_COPY]) - CapW'(capped_back);
    end
  end

  assign copy_turn_kept = !(copy_due && issue_any) || issue_grant[MEL_RDC_COPY] ||
      (capped_issued >= CapW'(FILL_CAP) && !issue_grant[MEL_RDC_FILL]);

  assign r_head_len = id_queue[r.id][0].len;
  assign r_head_count = head_count[r.id];

  always_comb begin
    capped_open = '0;
    for (int id = 0; id < Ids; id++) begin
      id_open[id] = id_count[id] != '0;
      id_full[id] = int'(id_count[id]) >= ID_DEPTH;
      for (int slot = 0; slot < ID_DEPTH; slot++) begin
        if (slot < int'(id_count[id]) && id_queue[id][slot].capped) begin
          capped_open = capped_open + 1'b1;
        end
      end
    end
  end

endmodule
