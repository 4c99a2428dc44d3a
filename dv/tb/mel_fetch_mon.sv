module mel_fetch_mon (
    input logic clk,
    input logic rst_n,

    input logic        lite_awvalid,
    input logic        lite_awready,
    input logic [15:0] lite_awaddr,
    input logic        lite_wvalid,
    input logic        lite_wready,
    input logic [31:0] lite_wdata,
    input logic        lite_bvalid,
    input logic        lite_bready,
    input logic [ 1:0] lite_bresp,
    input logic        lite_arvalid,
    input logic        lite_arready,
    input logic [15:0] lite_araddr,
    input logic        lite_rvalid,
    input logic        lite_rready,
    input logic [31:0] lite_rdata,

    input logic        arvalid,
    input logic        arready,
    input logic [ 3:0] arid,
    input logic [63:0] araddr,
    input logic [ 7:0] arlen,
    input logic        rvalid,
    input logic        rready,
    input logic [ 3:0] rid,
    input logic [ 1:0] rresp,
    input logic        rlast,
    input logic        bvalid,
    input logic        bready,
    input logic [ 3:0] bid,
    input logic [ 1:0] bresp
);

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them

  localparam int unsigned NumRings = 4;
  localparam int unsigned DescBytes = 64;
  localparam bit [15:0] RegCtrl = 16'h008;
  localparam bit [15:0] RegSqBase = 16'h100;
  localparam bit [15:0] RegCqBase = 16'h200;
  localparam bit [15:0] RegCmdPost = 16'h31C;
  localparam bit [15:0] RingStride = 16'h20;
  localparam bit [4:0] OffBaseLo = 5'h00;
  localparam bit [4:0] OffBaseHi = 5'h04;
  localparam bit [4:0] OffSize = 5'h08;
  localparam bit [4:0] OffSqTail = 5'h0C;
  localparam bit [4:0] OffHead = 5'h10;
  localparam bit [4:0] OffSqWeight = 5'h14;
  localparam bit [4:0] OffSqCtrl = 5'h18;
  localparam bit [4:0] OffStatus = 5'h1C;
  localparam bit [1:0] RespSlvErr = 2'b10;

  // register copies, from the writes seen on the AXI4-Lite port
  bit engine_enable;
  bit quiesce;
  longint unsigned sq_base[NumRings];
  int unsigned sq_log2[NumRings];
  int unsigned sq_tail[NumRings];
  int unsigned sq_weight[NumRings];
  bit sq_enable[NumRings];
  longint unsigned cq_base[NumRings];
  int unsigned cq_log2[NumRings];

  // ring state seen at the ports
  int unsigned sq_head[NumRings];
  bit halted[NumRings];
  bit cq_faulted[NumRings];
  bit dropped_known[NumRings];
  int unsigned dropped_read[NumRings];
  int unsigned fetched[NumRings];
  int unsigned commands_posted[NumRings];
  int unsigned released[NumRings];
  int unsigned dropped[NumRings];
  int unsigned record_errors[NumRings];

  // the fetch order, for tests that check the arbitration
  int fetch_ring[$];

  // each waiting ring's count of other fetches, against the largest weights seen meanwhile
  bit waiting[NumRings];
  int unsigned others_fetched[NumRings];
  int unsigned weight_seen[NumRings][NumRings];
  longint unsigned wait_start[NumRings];
  bit flagged[NumRings];

  // longest wait of each ring for its next fetch, with work and credit throughout
  longint unsigned longest_wait[NumRings];
  longint unsigned longest_wait_start[NumRings];
  int unsigned longest_wait_others[NumRings];
  int unsigned most_others[NumRings];

  // results
  int unsigned fetched_total[NumRings];
  int unsigned violations = 0;

  // AXI4-Lite transfers in flight, one write and one read at a time
  bit lite_aw_seen;
  bit lite_w_seen;
  bit [15:0] lite_write_addr;
  bit [31:0] lite_write_data;
  bit [15:0] lite_read_addr;

  // descriptor bursts in flight, by ID: the ring, or -1, and whether a beat failed
  int burst_ring[16][$];
  bit burst_failed[16];

  function automatic void violation(input string what);
    violations++;
    $error("fetch monitor: %s", what);
  endfunction

  function automatic void clear();
    engine_enable = 1'b0;
    quiesce = 1'b0;
    for (int n = 0; n < NumRings; n++) begin
      sq_base[n] = 0;
      sq_log2[n] = 0;
      sq_tail[n] = 0;
      sq_weight[n] = 1;
      sq_enable[n] = 1'b0;
      cq_base[n] = 0;
      cq_log2[n] = 0;
      sq_head[n] = 0;
      halted[n] = 1'b0;
      cq_faulted[n] = 1'b0;
      dropped_known[n] = 1'b1;
      dropped_read[n] = 0;
      fetched[n] = 0;
      commands_posted[n] = 0;
      released[n] = 0;
      dropped[n] = 0;
      record_errors[n] = 0;
      waiting[n] = 1'b0;
      others_fetched[n] = 0;
      flagged[n] = 1'b0;
    end
    lite_aw_seen = 1'b0;
    lite_w_seen  = 1'b0;
    for (int id = 0; id < 16; id++) begin
      burst_ring[id].delete();
      burst_failed[id] = 1'b0;
    end
  endfunction

  initial begin
    clear();
    for (int n = 0; n < NumRings; n++) begin
      longest_wait[n] = 0;
      fetched_total[n] = 0;
      longest_wait_start[n] = 0;
      longest_wait_others[n] = 0;
      most_others[n] = 0;
    end
  end

  function automatic int unsigned ring_size(input int unsigned log2);
    return log2 >= 1 && log2 <= 12 ? 1 << log2 : 0;
  endfunction

  function automatic int unsigned effective_weight(input int unsigned weight);
    return weight == 0 ? 1 : weight;
  endfunction

  // descriptors between the fetch position and the doorbell
  function automatic int unsigned pending(input int n);
    int unsigned size = ring_size(sq_log2[n]);
    return size == 0 ? 0 : (sq_tail[n] - sq_head[n]) % size;
  endfunction

  // Slots claimed at most: every fetched descriptor and every posted command whose record the
  // host has not released. Dropped records are not taken off, so the count only errs high.
  function automatic int unsigned claims_at_most(input int n);
    return fetched[n] + commands_posted[n] - released[n];
  endfunction

  // Slots claimed at least, from the descriptors alone. A record whose write failed may have
  // given its slot back.
  function automatic int claims_at_least(input int n);
    return int'(fetched[n]) - int'(released[n]) - int'(dropped[n]) - int'(record_errors[n]);
  endfunction

  function automatic bit has_credit(input int n);
    int unsigned size = ring_size(cq_log2[n]);
    return size != 0 && claims_at_most(n) < size - 1;
  endfunction

  // a ring that the admission and arbitration rules say must be served
  function automatic bit eligible(input int n);
    return engine_enable && !quiesce && sq_enable[n] && !halted[n] && !cq_faulted[n] &&
        dropped_known[n] && pending(n) != 0 && has_credit(n);
  endfunction

  // Neither the order of the rings nor that of the fetches within a round is specified, so a
  // ring with work can see the rest of one round and all of the next go by before its turn.
  function automatic int unsigned others_bound(input int n);
    int unsigned bound = 0;
    for (int m = 0; m < NumRings; m++) if (m != n) bound += weight_seen[n][m];
    return 2 * bound;
  endfunction

  function automatic void start_wait(input int n);
    waiting[n] = 1'b1;
    others_fetched[n] = 0;
    flagged[n] = 1'b0;
    wait_start[n] = tb_top.cycle;
    for (int m = 0; m < NumRings; m++) weight_seen[n][m] = effective_weight(sq_weight[m]);
  endfunction

  function automatic void end_wait(input int n);
    longint unsigned length = tb_top.cycle - wait_start[n];
    if (!waiting[n]) return;
    if (length > longest_wait[n]) begin
      longest_wait[n] = length;
      longest_wait_start[n] = wait_start[n];
      longest_wait_others[n] = others_fetched[n];
    end
    if (others_fetched[n] > most_others[n]) most_others[n] = others_fetched[n];
    waiting[n] = 1'b0;
  endfunction

  // register writes take effect once address and data are both in
  function automatic void register_write(input bit [15:0] addr, input bit [31:0] data);
    if (addr == RegCtrl) begin
      engine_enable = data[0];
      quiesce = data[1];
    end else if (addr >= RegSqBase && addr < RegSqBase + NumRings * RingStride) begin
      int n = (addr - RegSqBase) / RingStride;
      case (5'(addr - RegSqBase))
        OffBaseLo: sq_base[n][31:0] = {data[31:6], 6'd0};
        OffBaseHi: sq_base[n][63:32] = data;
        OffSize:   sq_log2[n] = data[3:0];
        OffSqTail: sq_tail[n] = data[11:0];
        OffHead:   if (!sq_enable[n] || halted[n]) sq_head[n] = data[11:0];
        OffSqWeight: begin
          sq_weight[n] = data[7:0];
          for (int r = 0; r < NumRings; r++)
          if (weight_seen[r][n] < effective_weight(data[7:0]))
            weight_seen[r][n] = effective_weight(data[7:0]);
        end
        OffSqCtrl: sq_enable[n] = data[0];
        default:   ;
      endcase
    end else if (addr >= RegCqBase && addr < RegCqBase + NumRings * RingStride) begin
      int n = (addr - RegCqBase) / RingStride;
      int unsigned size = ring_size(cq_log2[n]);
      case (5'(addr - RegCqBase))
        OffBaseLo: cq_base[n][31:0] = {data[31:6], 6'd0};
        OffBaseHi: cq_base[n][63:32] = data;
        OffSize:   cq_log2[n] = data[3:0];
        OffHead:   if (size != 0) released[n] += (data[11:0] - released[n]) % size;
        OffStatus:
        if (data[0] && cq_faulted[n]) begin
          cq_faulted[n] = 1'b0;
          if (dropped_known[n]) dropped[n] += dropped_read[n];
        end
        default:   ;
      endcase
    end else if (addr == RegCmdPost) commands_posted[data[5:4]]++;
  endfunction

  // the dropped-record count the host reads before it clears FAULTED
  function automatic void register_read(input bit [15:0] addr, input bit [31:0] data);
    if (addr >= RegCqBase && addr < RegCqBase + NumRings * RingStride &&
        5'(addr - RegCqBase) == OffStatus) begin
      int n = (addr - RegCqBase) / RingStride;
      if (data[0]) begin
        dropped_read[n]  = data[31:16];
        dropped_known[n] = 1'b1;
      end
    end
  endfunction

  function automatic int descriptor_ring(input longint unsigned addr);
    for (int n = 0; n < NumRings; n++) begin
      int unsigned size = ring_size(sq_log2[n]);
      if (size != 0 && addr >= sq_base[n] && addr < sq_base[n] + longint'(size) * DescBytes)
        return n;
    end
    return -1;
  endfunction

  // one fetched descriptor: in ring order, never past the doorbell, and with a credit
  function automatic void fetched_one(input int n, input longint unsigned addr);
    int unsigned size = ring_size(sq_log2[n]);
    int unsigned index = (addr - sq_base[n]) / DescBytes;
    int unsigned cq_size = ring_size(cq_log2[n]);
    if (index != sq_head[n] % size)
      violation($sformatf("ring %0d fetched index %0d, next is %0d", n, index, sq_head[n] % size));
    else if (pending(n) == 0)
      violation($sformatf("ring %0d fetched index %0d at the doorbell %0d", n, index, sq_tail[n]));
    sq_head[n] = index + 1;
    fetched[n]++;
    fetched_total[n]++;
    halted[n] = 1'b0;
    if (dropped_known[n] && claims_at_least(n) > int'(cq_size) - 1)
      violation($sformatf(
                "ring %0d fetched index %0d with %0d records unreleased in a ring of %0d",
                n,
                index,
                claims_at_least(
                    n
                ),
                cq_size
                ));
    fetch_ring.push_back(n);

    // the other waiting rings count it against their round
    for (int r = 0; r < NumRings; r++) begin
      if (r == n || !waiting[r]) continue;
      others_fetched[r]++;
      if (others_fetched[r] > others_bound(r) && !flagged[r]) begin
        flagged[r] = 1'b1;
        violation($sformatf(
                  "ring %0d with work and credit since cycle %0d passed over %0d times",
                  r,
                  wait_start[r],
                  others_fetched[r]
                  ));
      end
    end
    if (waiting[n]) begin
      end_wait(n);
      if (eligible(n)) start_wait(n);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NumRings; n++) end_wait(n);
      clear();
    end else begin

      // waits, from the state before this edge's transfers
      for (int n = 0; n < NumRings; n++)
      if (!eligible(n)) end_wait(n);
      else if (!waiting[n]) start_wait(n);

      // register writes and reads
      if (lite_awvalid && lite_awready) begin
        lite_write_addr = lite_awaddr;
        lite_aw_seen = 1'b1;
      end
      if (lite_wvalid && lite_wready) begin
        lite_write_data = lite_wdata;
        lite_w_seen = 1'b1;
      end
      if (lite_aw_seen && lite_w_seen) begin
        register_write(lite_write_addr, lite_write_data);
        lite_aw_seen = 1'b0;
        lite_w_seen  = 1'b0;
      end
      if (lite_bvalid && lite_bready && lite_bresp == RespSlvErr &&
          lite_write_addr == RegCmdPost && commands_posted[lite_write_data[5:4]] != 0)
        commands_posted[lite_write_data[5:4]]--;
      if (lite_arvalid && lite_arready) lite_read_addr = lite_araddr;
      if (lite_rvalid && lite_rready) register_read(lite_read_addr, lite_rdata);

      // descriptor reads and their responses
      if (arvalid && arready) begin
        for (int beat = 0; beat <= arlen; beat++)
        if (descriptor_ring(araddr + DescBytes * beat) >= 0)
          fetched_one(descriptor_ring(araddr + DescBytes * beat), araddr + DescBytes * beat);
        burst_ring[arid].push_back(descriptor_ring(araddr));
      end
      if (rvalid && rready && burst_ring[rid].size() != 0) begin
        if (rresp != 2'b00) burst_failed[rid] = 1'b1;
        if (rlast) begin
          if (burst_ring[rid][0] >= 0 && burst_failed[rid]) halted[burst_ring[rid][0]] = 1'b1;
          void'(burst_ring[rid].pop_front());
          burst_failed[rid] = 1'b0;
        end
      end

      // record writes: an error faults the ring, and its dropped count is known once read
      if (bvalid && bready && bid < NumRings) begin
        if (bresp != 2'b00) begin
          record_errors[bid]++;
          cq_faulted[bid] = 1'b1;
          dropped_known[bid] = 1'b0;
        end
      end
    end
  end

  function automatic void report(input string name);
    for (int n = 0; n < NumRings; n++)
    $display(
        "%s: ring %0d: %0d fetches, longest wait %0d cycles at %0d (%0d passes), at most %0d passes",
        name,
        n,
        fetched_total[n],
        longest_wait[n],
        longest_wait_start[n],
        longest_wait_others[n],
        most_others[n]
    );
  endfunction

endmodule
