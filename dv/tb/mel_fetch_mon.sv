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
  localparam int unsigned MaxMessages = 20;

  // The interface gives no delay from a register write or a bus response to the fetch path, so
  // the fetch path may act on any view of the last Settle cycles.
  localparam int unsigned Settle = 8;

  // ring states of a view
  localparam bit [1:0] No = 2'd0;
  localparam bit [1:0] Yes = 2'd1;
  localparam bit [1:0] Maybe = 2'd2;

  typedef bit [NumRings-1:0][7:0] weights_t;

  // what the fetch path may know at a cycle, from the register writes and responses seen so far
  typedef struct packed {
    bit on;
    bit [NumRings-1:0] enable;
    bit [NumRings-1:0][1:0] halt;
    bit [NumRings-1:0] faulted;
    bit [NumRings-1:0] drops_unknown;
    bit [NumRings-1:0][3:0] sq_log2;
    bit [NumRings-1:0][11:0] tail;
    bit [NumRings-1:0][3:0] cq_log2;
    weights_t weight;
    bit [NumRings-1:0][31:0] released;
    bit [NumRings-1:0][31:0] posted;
    bit [NumRings-1:0][31:0] records;
    bit [NumRings-1:0][31:0] dropped;
    bit [NumRings-1:0][31:0] failed;
  } view_t;

  // a state of the round: fetches left per ring and the ring served last
  typedef struct packed {
    bit [NumRings-1:0][7:0] left;
    bit [1:0] last;
  } round_t;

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
  bit [1:0] halt[NumRings];
  bit cq_faulted[NumRings];
  bit dropped_known[NumRings];
  int unsigned dropped_read[NumRings];
  int unsigned fetched[NumRings];
  int unsigned commands_posted[NumRings];
  int unsigned released[NumRings];
  int unsigned dropped[NumRings];
  int unsigned records[NumRings];
  int unsigned record_errors[NumRings];

  // views since the earliest cycle a pending choice can have been made in, each from its start
  view_t views[$];
  longint unsigned view_start[$];

  // A choice is seen only as the descriptor read that follows it, so every state of the round
  // that the fetches so far allow is kept, each with the earliest cycle of its last choice.
  round_t rounds[$];
  longint unsigned chosen_after[$];
  round_t next_rounds[$];
  longint unsigned next_after[$];

  // the fetch order, for tests that check the arbitration
  int fetch_ring[$];

  // results
  longint unsigned now;
  int unsigned fetched_total[NumRings];
  int unsigned checked = 0;
  int unsigned single_choice = 0;
  int unsigned most_rounds = 0;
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
  int unsigned burst_index[16][$];
  int unsigned burst_beat[16];

  // Pairs. A slot after a fetched job slot with EXT may be read as its extension, with no turn
  // and no credit, once that slot's data has arrived. Until then it can only be a fetch, whose
  // credit the pair gives back at admission, so its credit counts as unknown.
  bit follows_ext[int unsigned];
  bit extension_due[int unsigned];
  int unsigned unknown_claims[NumRings];
  int unsigned extension_reads = 0;
  int unsigned extension_outside = 0;

  function automatic void violation(input string what);
    violations++;
    if (violations <= MaxMessages) $error("fetch monitor: %s", what);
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
      halt[n] = No;
      cq_faulted[n] = 1'b0;
      dropped_known[n] = 1'b1;
      dropped_read[n] = 0;
      fetched[n] = 0;
      commands_posted[n] = 0;
      released[n] = 0;
      dropped[n] = 0;
      records[n] = 0;
      record_errors[n] = 0;
    end
    lite_aw_seen = 1'b0;
    lite_w_seen  = 1'b0;
    for (int id = 0; id < 16; id++) begin
      burst_ring[id].delete();
      burst_failed[id] = 1'b0;
      burst_index[id].delete();
      burst_beat[id] = 0;
    end
    follows_ext.delete();
    extension_due.delete();
    for (int n = 0; n < NumRings; n++) unknown_claims[n] = 0;
    views.delete();
    view_start.delete();
    rounds.delete();
    chosen_after.delete();

    // the first round after reset starts at ring 0, as if ring 3 had ended a round
    rounds.push_back('{left: '0, last: 2'(NumRings - 1)});
    chosen_after.push_back(now);
  endfunction

  initial begin
    now = 0;
    clear();
    for (int n = 0; n < NumRings; n++) fetched_total[n] = 0;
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

  // Slots claimed at least, from the descriptors alone. A record whose write failed may have
  // given its slot back.
  function automatic int claims_at_least(input int n);
    return int'(fetched[n]) - int'(released[n]) - int'(dropped[n]) - int'(record_errors[n]);
  endfunction

  function automatic view_t current_view();
    view_t view;
    view.on = engine_enable && !quiesce;
    for (int n = 0; n < NumRings; n++) begin
      view.enable[n] = sq_enable[n];
      view.halt[n] = halt[n];
      view.faulted[n] = cq_faulted[n];
      view.drops_unknown[n] = !dropped_known[n];
      view.sq_log2[n] = sq_log2[n];
      view.tail[n] = sq_tail[n];
      view.cq_log2[n] = cq_log2[n];
      view.weight[n] = sq_weight[n];
      view.released[n] = released[n];
      view.posted[n] = commands_posted[n];
      view.records[n] = records[n];
      view.dropped[n] = dropped[n];
      view.failed[n] = record_errors[n];
    end
    return view;
  endfunction

  // Eligibility of a ring in a view, at the fetch position of the next fetch. A command takes
  // its completion slot unseen, so the slots held lie between the records written and the
  // commands posted, and a failed record write may or may not have given its slot back. CTRL is
  // left to the window, because one bit of it stops or starts every ring in the same cycle.
  function automatic bit [1:0] ring_state(input view_t view, input int n);
    int unsigned size = ring_size(view.sq_log2[n]);
    int unsigned cq_size = ring_size(view.cq_log2[n]);
    int unsigned tail = view.tail[n];
    longint slots = cq_size - 1;
    longint taken = fetched[n];
    longint posted = view.posted[n];
    longint recorded = view.records[n];
    longint given_back = longint'(view.released[n]) + longint'(view.dropped[n]);
    longint failed = view.failed[n];
    if (!view.enable[n] || view.halt[n] == Yes || view.faulted[n] || size == 0 || cq_size == 0)
      return No;
    if ((tail - sq_head[n]) % size == 0) return No;
    if ((recorded > taken ? recorded : taken) - given_back - failed >= slots &&
        !view.drops_unknown[n])
      return No;
    // a next slot known to be an extension is no descriptor once the engine has seen its EXT,
    // and when that happens is not seen here
    if (extension_due.exists(slot_key(n, sq_head[n] % size))) return Maybe;
    if (taken + unknown_claims[n] + posted - given_back < slots && view.halt[n] == No) return Yes;
    return Maybe;
  endfunction

  function automatic bit known_weights(input weights_t list[$], input weights_t weights);
    foreach (list[i]) if (list[i] == weights) return 1'b1;
    return 1'b0;
  endfunction

  // Ring states and weights over the views the fetch path may hold at cycle t, and whether any
  // of those views has the engine on.
  function automatic void window(input longint unsigned t, output bit [NumRings-1:0][1:0] state,
                                 output weights_t weights[$], output bit on);
    bit [NumRings-1:0] seen_yes = '0;
    bit [NumRings-1:0] seen_no = '0;
    int low = 0;
    int high = views.size() - 1;
    weights.delete();
    on = 1'b0;

    // the first view that lasts into the window
    while (low < high) begin
      int middle = (low + high) / 2;
      if (view_start[middle+1] + Settle > t) high = middle;
      else low = middle + 1;
    end

    for (int i = low; i < views.size(); i++) begin
      longint unsigned last_cycle = i + 1 < views.size() ? view_start[i+1] - 1 : now;
      if (view_start[i] > t) break;
      if (last_cycle + Settle < t) continue;
      if (views[i].on) on = 1'b1;
      for (int n = 0; n < NumRings; n++)
      case (ring_state(views[i], n))
        Yes: seen_yes[n] = 1'b1;
        No: seen_no[n] = 1'b1;
        default: begin
          seen_yes[n] = 1'b1;
          seen_no[n]  = 1'b1;
        end
      endcase
      if (!known_weights(weights, views[i].weight)) weights.push_back(views[i].weight);
    end
    for (int n = 0; n < NumRings; n++)
    state[n] = seen_yes[n] && seen_no[n] ? Maybe : seen_yes[n] ? Yes : No;
  endfunction

  // ring served next, or -1, and whether it starts a round
  function automatic int serve(input round_t round, input bit [NumRings-1:0] eligible,
                               output bit fresh);
    fresh = 1'b0;
    for (int step = 0; step < NumRings; step++) begin
      int ring = (round.last + step) % NumRings;
      if (eligible[ring] && round.left[ring] != 0) return ring;
    end
    fresh = 1'b1;
    for (int step = 1; step <= NumRings; step++) begin
      int ring = (round.last + step) % NumRings;
      if (eligible[ring]) return ring;
    end
    return -1;
  endfunction

  function automatic void keep(input round_t round, input longint unsigned after);
    foreach (next_rounds[i])
    if (next_rounds[i] == round) begin
      if (after < next_after[i]) next_after[i] = after;
      return;
    end
    next_rounds.push_back(round);
    next_after.push_back(after);
  endfunction

  function automatic string round_text(input round_t round);
    return $sformatf("fetches left %0d %0d %0d %0d, ring %0d served last", round.left[0],
                     round.left[1], round.left[2], round.left[3], round.last);
  endfunction

  // The round moves only when a descriptor is chosen, since a full job table holds the round
  // where it is, so a time with no eligible ring ends no round. Commands only delay a choice.
  function automatic void check_turn(input int n, input bit same_read,
                                     input bit may_be_extension = 1'b0);
    bit [NumRings-1:0] allowed = '0;
    longint unsigned earliest;
    next_rounds.delete();
    next_after.delete();
    foreach (rounds[c]) begin
      longint unsigned points[$];

      // cycles at which the views in reach change, the descriptors of one read sharing one
      points.push_back(chosen_after[c] + (same_read ? 0 : 1));
      foreach (view_start[i]) begin
        if (view_start[i] > chosen_after[c] && view_start[i] <= now)
          points.push_back(view_start[i]);
        if (view_start[i] + Settle > chosen_after[c] && view_start[i] + Settle <= now)
          points.push_back(view_start[i] + Settle);
      end

      // every choice the rule makes at each of them
      foreach (points[p]) begin
        bit [NumRings-1:0][1:0] state;
        weights_t weights[$];
        bit on;
        window(points[p], state, weights, on);
        if (!on) continue;
        for (int mask = 0; mask < 1 << NumRings; mask++) begin
          bit fits = 1'b1;
          bit fresh;
          int ring;
          round_t round;
          for (int r = 0; r < NumRings; r++)
          if ((state[r] == Yes && !mask[r]) || (state[r] == No && mask[r])) fits = 1'b0;
          if (!fits) continue;
          ring = serve(rounds[c], NumRings'(mask), fresh);
          if (ring < 0) continue;
          allowed[ring] = 1'b1;
          if (ring != n) continue;
          if (!fresh) begin
            round = rounds[c];
            round.left[n]--;
            round.last = 2'(n);
            keep(round, points[p]);
          end else begin
            foreach (weights[w]) begin
              for (int r = 0; r < NumRings; r++) round.left[r] = effective_weight(weights[w][r]);
              round.left[n]--;
              round.last = 2'(n);
              keep(round, points[p]);
            end
          end
        end
      end
    end

    // a read that may be an extension leaves the round as it was, as well
    if (may_be_extension) begin
      if (next_rounds.size() == 0) extension_outside++;
      foreach (rounds[c]) keep(rounds[c], chosen_after[c]);
    end else begin
      checked++;
      if ($countones(allowed) == 1) single_choice++;
    end
    // after a wrong fetch, the round goes on from it, either within the round or as a new one
    if (next_rounds.size() == 0) begin
      string rings = "";
      for (int r = 0; r < NumRings; r++) if (allowed[r]) rings = {rings, $sformatf(" %0d", r)};
      violation($sformatf("ring %0d fetched at cycle %0d where the round allows %s (%s)", n, now,
                          rings == "" ? "no ring" : {$countones(allowed) == 1 ? "ring" : "rings",
                                                      rings}, round_text(rounds[0])));
      foreach (rounds[c]) begin
        round_t round = rounds[c];
        round.last = 2'(n);
        if (round.left[n] != 0) begin
          round.left[n]--;
          keep(round, now);
        end
        for (int r = 0; r < NumRings; r++) round.left[r] = effective_weight(sq_weight[r]);
        round.left[n]--;
        keep(round, now);
      end
    end
    rounds = next_rounds;
    chosen_after = next_after;
    if (rounds.size() > most_rounds) most_rounds = rounds.size();

    // views that no pending choice can reach
    earliest = chosen_after[0];
    foreach (chosen_after[c]) if (chosen_after[c] < earliest) earliest = chosen_after[c];
    while (views.size() > 1 && view_start[1] + Settle <= earliest) begin
      void'(views.pop_front());
      void'(view_start.pop_front());
    end
  endfunction

  // register writes take effect once address and data are both in
  function automatic void register_write(input bit [15:0] addr, input bit [31:0] data);
    if (addr == RegCtrl) begin
      engine_enable = data[0];
      quiesce = data[1];
    end else if (addr >= RegSqBase && addr < RegSqBase + NumRings * RingStride) begin
      int n = (addr - RegSqBase) / RingStride;
      case (5'(addr - RegSqBase))
        OffBaseLo:   sq_base[n][31:0] = {data[31:6], 6'd0};
        OffBaseHi:   sq_base[n][63:32] = data;
        OffSize:     sq_log2[n] = data[3:0];
        OffSqTail:   sq_tail[n] = data[11:0];
        OffHead:     if (!sq_enable[n] || halt[n] != No) sq_head[n] = data[11:0];
        OffSqWeight: sq_weight[n] = data[7:0];
        OffSqCtrl: begin
          sq_enable[n] = data[0];
          // a restart is taken once the ring's entries have left the job table, unseen here
          if (data[1] && halt[n] != No) halt[n] = Maybe;
        end
        default:     ;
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

  // the dropped-record count the host reads before it clears FAULTED, and a halt seen gone
  function automatic void register_read(input bit [15:0] addr, input bit [31:0] data);
    if (addr >= RegCqBase && addr < RegCqBase + NumRings * RingStride &&
        5'(addr - RegCqBase) == OffStatus) begin
      int n = (addr - RegCqBase) / RingStride;
      if (data[0]) begin
        dropped_read[n]  = data[31:16];
        dropped_known[n] = 1'b1;
      end
    end
    if (addr >= RegSqBase && addr < RegSqBase + NumRings * RingStride &&
        5'(addr - RegSqBase) == OffStatus) begin
      int n = (addr - RegSqBase) / RingStride;
      if (!data[0] && halt[n] == Maybe) halt[n] = No;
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

  // one fetched descriptor: the ring the round allows, in ring order, never past the doorbell,
  // and with a credit
  function automatic bit job_with_ext(input int n, input int unsigned index);
    bit [31:0] word = tb_top.mem.read32(sq_base[n] + DescBytes * index + 12);
    return word[4] && word[3:0] == 4'd0;
  endfunction

  function automatic int unsigned slot_key(input int n, input int unsigned index);
    return n * 65536 + index;
  endfunction

  // a read of the slot after a job with EXT whose data has arrived: a fetch or the extension
  function automatic void extension_read(input int n, input int unsigned index,
                                         input bit same_read);
    int unsigned size = ring_size(sq_log2[n]);
    extension_reads++;
    check_turn(n, same_read, 1'b1);
    if (pending(n) == 0)
      violation($sformatf("ring %0d read extension slot %0d at the doorbell %0d", n, index,
                          sq_tail[n]));
    sq_head[n] = index + 1;
    unknown_claims[n]++;
    follows_ext.delete(slot_key(n, index % size));
  endfunction

  function automatic void fetched_one(input int n, input longint unsigned addr,
                                      input bit same_read);
    int unsigned size = ring_size(sq_log2[n]);
    int unsigned index = (addr - sq_base[n]) / DescBytes;
    int unsigned cq_size = ring_size(cq_log2[n]);
    bit take_over = follows_ext.exists(slot_key(n, index));
    check_turn(n, same_read);
    if (index != sq_head[n] % size)
      violation($sformatf("ring %0d fetched index %0d, next is %0d", n, index, sq_head[n] % size));
    else if (pending(n) == 0)
      violation($sformatf("ring %0d fetched index %0d at the doorbell %0d", n, index, sq_tail[n]));
    sq_head[n] = index + 1;
    follows_ext.delete(slot_key(n, index));
    extension_due.delete(slot_key(n, index));
    if (job_with_ext(n, index)) follows_ext[slot_key(n, (index + 1) % size)] = 1'b1;
    if (take_over) unknown_claims[n]++;
    else fetched[n]++;
    fetched_total[n]++;
    if (halt[n] == Maybe) halt[n] = No;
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
  endfunction

  // a descriptor beat read: the extension of the slot before it, or a fetch
  function automatic void descriptor_read(input int n, input longint unsigned addr,
                                          input bit same_read);
    int unsigned index = (addr - sq_base[n]) / DescBytes;
    if (extension_due.exists(slot_key(n, index)) && index == sq_head[n] % ring_size(sq_log2[n])) begin
      extension_due.delete(slot_key(n, index));
      extension_read(n, index, same_read);
    end else fetched_one(n, addr, same_read);
  endfunction

  // a job with EXT whose data arrived OKAY makes the next slot, if not yet fetched, due
  function automatic void descriptor_arrived(input int n, input int unsigned position);
    int unsigned size = ring_size(sq_log2[n]);
    int unsigned next = (position + 1) % size;
    if (follows_ext.exists(slot_key(n, next)) && next == sq_head[n] % size)
      extension_due[slot_key(n, next)] = 1'b1;
  endfunction

  view_t view;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear();
    end else begin
      now++;

      // the view before this edge's transfers
      view = current_view();
      if (views.size() == 0 || views[$] != view) begin
        views.push_back(view);
        view_start.push_back(now);
      end

      // descriptor reads, in the order they were chosen
      if (arvalid && arready) begin
        for (int beat = 0; beat <= arlen; beat++)
        if (descriptor_ring(araddr + DescBytes * beat) >= 0)
          descriptor_read(descriptor_ring(araddr + DescBytes * beat), araddr + DescBytes * beat,
                          beat != 0);
        burst_ring[arid].push_back(descriptor_ring(araddr));
        burst_index[arid].push_back(descriptor_ring(araddr) >= 0 ?
                                    (araddr - sq_base[descriptor_ring(araddr)]) / DescBytes : 0);
      end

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

      // descriptor read responses: a failed one halts its ring
      if (rvalid && rready && burst_ring[rid].size() != 0) begin
        if (rresp != 2'b00) burst_failed[rid] = 1'b1;
        if (burst_ring[rid][0] >= 0 && rresp == 2'b00)
          descriptor_arrived(burst_ring[rid][0], burst_index[rid][0] + burst_beat[rid]);
        burst_beat[rid]++;
        if (rlast) begin
          if (burst_ring[rid][0] >= 0 && burst_failed[rid]) halt[burst_ring[rid][0]] = Yes;
          void'(burst_ring[rid].pop_front());
          void'(burst_index[rid].pop_front());
          burst_failed[rid] = 1'b0;
          burst_beat[rid] = 0;
        end
      end

      // record writes: an error faults the ring, and its dropped count is known once read
      if (bvalid && bready && bid < NumRings) begin
        records[bid]++;
        if (unknown_claims[bid] != 0) unknown_claims[bid]--;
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
    $display("%s: ring %0d: %0d fetches", name, n, fetched_total[n]);
    $display("%s: %0d fetches checked against the round, %0d with one ring allowed, %0d states at most",
             name, checked, single_choice, most_rounds);
    if (extension_reads != 0)
      $display("%s: %0d reads of an extension slot after its job's data, %0d outside the round",
               name, extension_reads, extension_outside);
  endfunction

endmodule
