module mel_scoreboard;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  import mel_model_dpi::*;
  import mel_tb_pkg::*;

  localparam int unsigned NumRings = 4;
  localparam int unsigned NumSlots = 8;
  localparam longint unsigned HeadBytes = 65536;
  localparam longint unsigned NormOffset = 32 * 65536;
  localparam longint unsigned HashPrime = 64'h0000_0100_0000_01B3;
  localparam longint unsigned HashSeed = 64'hCBF2_9CE4_8422_2325;
  localparam bit [1:0] CtxInvalid = 2'd0;
  localparam bit [1:0] CtxFaulted = 2'd3;
  localparam bit [31:0] PositionMask = ~32'h0FFF_0E00;
  localparam bit [15:0] RegSqBase = 16'h100;
  localparam bit [15:0] SqTail = 16'h0C;
  localparam bit [15:0] RegCqBase = 16'h200;
  localparam bit [15:0] CqTail = 16'h0C;
  localparam bit [15:0] CqHead = 16'h10;
  localparam bit [15:0] RingStride = 16'h20;
  localparam bit [15:0] RegCmdCtx = 16'h300;
  localparam bit [15:0] RegCmdTag = 16'h318;
  localparam bit [15:0] RegCmdPost = 16'h31C;
  localparam bit [15:0] RegProfStatus = 16'h440;
  localparam int unsigned RingPositions = 9;
  localparam int unsigned RingSlots = 32 * RingPositions;
  localparam int unsigned RingImagesKept = 64;

  import "DPI-C" function void mel_model_ring_images(input int on);
  import "DPI-C" function int mel_model_ring_image_take(
    output int ctx,
    output int unsigned tag,
    output int code,
    output int unsigned words[16],
    output longint unsigned state_hash[RingSlots],
    output longint unsigned z_hash[RingSlots]
  );

  typedef struct {
    int              ctx;
    int unsigned     tag;
    bit [31:0]       fresh;
    int unsigned     heads;
    bit              dim128;
    longint unsigned hash[32];
  } image_t;

  typedef int unsigned floor_t[NumSlots];

  typedef struct {
    bit [511:0]      entry;
    longint unsigned state_hash[RingSlots];
    longint unsigned z_hash[RingSlots];
  } ring_image_t;

  bit active = 1'b0;

  // images of the selected areas, by context and committed host tag
  image_t latest[int];
  image_t expected[longint unsigned];
  image_t pending[$];

  // entries of ring contexts as the engine wrote them, and the tags that had a record
  bit rings_watched = 1'b0;
  ring_image_t ring_written[int][$];
  bit recorded[int unsigned];

  // outcomes the test arranged
  bit ctx_read_armed[int];
  bit [7:0] ctx_read_first[int];
  bit entry_stale[int];
  int unsigned desc_armed[int];
  bit ring_halted[NumRings];

  // profile versions known current when each descriptor was fetched
  floor_t fetch_floor[int unsigned];

  // results
  int unsigned records = 0;
  int unsigned model_runs = 0;
  int unsigned table_writes = 0;
  int unsigned images_checked = 0;
  int unsigned heads_checked = 0;
  int unsigned versions_checked = 0;
  int unsigned aborted = 0;
  int unsigned halted = 0;
  int unsigned lost = 0;
  int unsigned pass_starts = 0;
  int unsigned pass_dones = 0;
  int unsigned passes_unmatched = 0;
  int unsigned ctx_overlaps = 0;
  int unsigned code_count[int unsigned];
  int unsigned ring_steps = 0;
  int unsigned ring_images_checked = 0;
  longint unsigned ring_areas_checked = 0;

  bit polling = 1'b0;
  bit hold_refresh = 1'b0;
  int unsigned commit_sequence = 0;
  bit trace = 1'b0;

  // The random ring test runs the model from the host, and the board checks its rings. No
  // process is added for it, since one more would move the random draws of the stress test.
  initial begin
    string ring_case;
    ring_case = "";
    trace = $test$plusargs("trace");
    void'($value$plusargs("case=%s", ring_case));
    if (tests.selected("ring") && ring_case == "random") watch_rings();
  end
  bit poll_stop = 1'b0;

  function automatic longint unsigned key(input int ctx, input int unsigned tag);
    return {32'(ctx), 32'(tag)};
  endfunction

  function automatic longint unsigned mix(input longint unsigned hash, input bit [31:0] word);
    return (hash ^ 64'(word)) * HashPrime;
  endfunction

  // head state and z, from device memory or from the model's shadow
  function automatic longint unsigned area_hash(input bit shadow, input longint unsigned area,
                                                input int head, input bit dim128);
    int unsigned dim = dim128 ? 128 : 64;
    longint unsigned regions[2] = '{area + head * HeadBytes, area + NormOffset + head * 512};
    longint unsigned sizes[2] = '{dim * dim * 4, dim * 4};
    longint unsigned hash = HashSeed;
    for (int r = 0; r < 2; r++)
    for (longint unsigned offset = 0; offset < sizes[r]; offset += 64) begin
      bit [511:0] line;
      if (shadow)
        for (int w = 0; w < 16; w++)
        line[32*w+:32] = mel_model_mem_read32(regions[r] + offset + 4 * w);
      else line = tb_top.mem.read_line(regions[r] + offset);
      for (int w = 0; w < 16; w++) hash = mix(hash, line[32*w+:32]);
    end
    return hash;
  endfunction

  function automatic bit [511:0] shadow_entry(input int ctx);
    bit [511:0] line;
    for (int w = 0; w < 16; w++)
    line[32*w+:32] = mel_model_mem_read32(host.table_base + 64 * ctx + 4 * w);
    return line;
  endfunction

  function automatic bit in_use(input image_t image, input int head);
    return head < image.heads && !image.fresh[head];
  endfunction

  // heads outside refresh keep the hash of the previous image, since their areas did not change
  function automatic image_t image_of(input int ctx, input bit [511:0] entry, input bit shadow,
                                      input bit [31:0] refresh, input image_t previous);
    image_t image;
    image.ctx = ctx;
    image.tag = entry[255:224];
    image.fresh = entry[191:160];
    image.heads = entry[205:200];
    image.dim128 = entry[208];
    for (int h = 0; h < 32; h++) begin
      if (!in_use(image, h)) image.hash[h] = 0;
      else if (!refresh[h] && previous.dim128 == image.dim128) image.hash[h] = previous.hash[h];
      else begin
        // Only the current area counts, because a write-ahead writes the entry with the tag
        // of the last commit and a shorter run. The run is compared once the context is idle.
        image.hash[h] = area_hash(shadow, tb_top.mon.named_area(entry, h, 0), h, image.dim128);
      end
    end
    return image;
  endfunction

  function automatic void compare_image(input image_t seen, input image_t want);
    bit [31:0] mask = (seen.heads >= 32) ? '1 : (32'd1 << seen.heads) - 1;
    string where = $sformatf("ctx %0d host tag %0d", seen.ctx, seen.tag);
    images_checked++;
    if (seen.heads != want.heads || seen.dim128 != want.dim128 ||
        (seen.fresh & mask) != (want.fresh & mask)) begin
      host.fail($sformatf(
                "%s: table entry has %0d heads dim128 %0d fresh %h, model %0d %0d %h",
                where,
                seen.heads,
                seen.dim128,
                seen.fresh & mask,
                want.heads,
                want.dim128,
                want.fresh & mask
                ));
      return;
    end
    for (int h = 0; h < 32; h++)
    if (in_use(seen, h)) begin
      heads_checked++;
      if (seen.hash[h] != want.hash[h])
        host.fail($sformatf(
                  "%s: head %0d selected area differs from the model's committed state", where, h));
    end
  endfunction

  // the model has just taken a step for ctx
  function automatic void step(input int ctx, input bit [31:0] refresh);
    image_t image;
    image_t previous;
    longint unsigned k;
    if (ctx < 0 || ctx >= int'(host.num_ctx)) return;
    if (latest.exists(ctx)) previous = latest[ctx];
    else refresh = '1;
    image = image_of(ctx, shadow_entry(ctx), 1'b1, refresh, previous);
    latest[ctx] = image;
    k = key(ctx, image.tag);
    expected[k] = image;
    for (int i = pending.size() - 1; i >= 0; i--)
    if (key(pending[i].ctx, pending[i].tag) == k) begin
      compare_image(pending[i], image);
      pending.delete(i);
    end
  endfunction

  function automatic void table_written(input longint unsigned addr);
    int ctx = int'((addr - host.table_base) / 64);
    bit [511:0] entry = tb_top.mem.read_line(addr);
    image_t image;
    image_t none;
    table_writes++;
    if (entry[193:192] == CtxInvalid) return;
    image = image_of(ctx, entry, 1'b0, '1, none);
    if (expected.exists(key(ctx, image.tag))) compare_image(image, expected[key(ctx, image.tag)]);
    else pending.push_back(image);
  endfunction

  // table writes, by their acknowledgement
  longint unsigned aw_addr[16][$];
  int unsigned aw_len[16][$];

  always @(posedge tb_top.clk) begin
    if (!tb_top.rst_n) begin
      for (int id = 0; id < 16; id++) begin
        aw_addr[id].delete();
        aw_len[id].delete();
      end
    end else if (active || rings_watched) begin
      if (tb_top.m_axi_awvalid && tb_top.m_axi_awready) begin
        aw_addr[tb_top.m_axi_awid].push_back(tb_top.m_axi_awaddr);
        aw_len[tb_top.m_axi_awid].push_back(tb_top.m_axi_awlen);
      end
      if (tb_top.m_axi_bvalid && tb_top.m_axi_bready && aw_addr[tb_top.m_axi_bid].size() != 0) begin
        automatic longint unsigned addr = aw_addr[tb_top.m_axi_bid].pop_front();
        automatic int unsigned len = aw_len[tb_top.m_axi_bid].pop_front();
        if (tb_top.m_axi_bresp == 2'b00)
          for (int unsigned beat = 0; beat <= len; beat++)
          if (addr + 64 * beat >= host.table_base &&
                addr + 64 * beat < host.table_base + 64 * longint'(host.num_ctx)) begin
            if (active) table_written(addr + 64 * beat);
            if (rings_watched) ring_entry_written(addr + 64 * beat);
          end
      end
    end
  end

  // ring contexts
  function automatic void watch_rings();
    rings_watched = 1'b1;
    mel_model_ring_images(1);
  endfunction

  function automatic longint unsigned memory_hash(input longint unsigned addr,
                                                  input int unsigned words);
    longint unsigned hash = HashSeed;
    for (int unsigned offset = 0; offset < 4 * words; offset += 64) begin
      bit [511:0] line = tb_top.mem.read_line(addr + offset);
      for (int w = 0; w < 16; w++) hash = mix(hash, line[32*w+:32]);
    end
    return hash;
  endfunction

  function automatic bit ring_entry(input bit [511:0] entry);
    return entry[215:212] >= 3 && entry[215:212] <= 10;
  endfunction

  function automatic bit holds_state(input bit [511:0] entry, input int head, input int back);
    return entry[193:192] != CtxInvalid && head < int'(entry[205:200]) && !entry[160+head] &&
        back <= int'(tb_top.mon.entry_run(entry, head)) && back < RingPositions;
  endfunction

  // The areas are hashed when the write is answered, because the engine touches no area of a
  // run until its next entry write, while the host may read the record much later.
  function automatic void ring_entry_written(input longint unsigned addr);
    int ctx = int'((addr - host.table_base) / 64);
    ring_image_t image;
    int unsigned dim;
    image.entry = tb_top.mem.read_line(addr);
    if (!ring_entry(image.entry)) return;
    dim = image.entry[208] ? 128 : 64;
    for (int h = 0; h < 32; h++)
    for (int back = 0; back < RingPositions; back++) begin
      longint unsigned area;
      image.state_hash[h*RingPositions+back] = 0;
      image.z_hash[h*RingPositions+back] = 0;
      if (!holds_state(image.entry, h, back)) continue;
      area = tb_top.mon.named_area(image.entry, h, back);
      image.state_hash[h*RingPositions+back] = memory_hash(area + h * HeadBytes, dim * dim);
      image.z_hash[h*RingPositions+back] = memory_hash(area + NormOffset + h * 512, dim);
    end
    ring_written[ctx].push_back(image);
    if (ring_written[ctx].size() > RingImagesKept) void'(ring_written[ctx].pop_front());
  endfunction

  function automatic string ring_fields(input bit [511:0] entry, input int heads);
    string text = "";
    for (int h = 0; h < heads && h < 32; h++)
    text = {
      text,
      $sformatf(" %0d:%0d/%0d", h, tb_top.mon.entry_cur(entry, h), tb_top.mon.entry_run(entry, h))
    };
    return text;
  endfunction

  // A step that completed OK owes an entry write equal to the model's, and every other step is
  // compared only when the engine wrote the same entry.
  function automatic void check_ring_step(
      input int ctx, input int unsigned tag, input int code, input bit [511:0] entry,
      input longint unsigned state_hash[RingSlots], input longint unsigned z_hash[RingSlots]);
    bit owed = code == 0 && (recorded.exists(tag) || host.record_code.exists(tag));
    int found = -1;
    string where = $sformatf("ctx %0d tag %0d", ctx, tag);
    ring_steps++;
    if (ring_written.exists(ctx))
      for (int i = ring_written[ctx].size() - 1; i >= 0 && found < 0; i--)
      if (ring_written[ctx][i].entry == entry) found = i;
    if (found < 0) begin
      if (owed)
        host.fail($sformatf(
                  "%s: no entry write matches the model's, head:cur/run model%s, engine's last%s",
                  where,
                  ring_fields(
                      entry, entry[205:200]
                  ),
                  ring_written.exists(
                      ctx
                  ) && ring_written[ctx].size() != 0 ? ring_fields(
                      ring_written[ctx][$].entry, entry[205:200]
                  ) : " none"
                  ));
      return;
    end
    ring_images_checked++;
    for (int h = 0; h < 32; h++)
    for (int back = 0; back < RingPositions; back++) begin
      int slot = h * RingPositions + back;
      if (!holds_state(entry, h, back)) continue;
      ring_areas_checked++;
      if (ring_written[ctx][found].state_hash[slot] != state_hash[slot])
        host.fail($sformatf(
                  "%s: head %0d state at position -%0d differs from the model", where, h, back));
      if (ring_written[ctx][found].z_hash[slot] != z_hash[slot])
        host.fail($sformatf("%s: head %0d z at position -%0d differs from the model", where, h, back
                  ));
    end
  endfunction

  function automatic void take_ring_images();
    int ctx;
    int unsigned tag;
    int code;
    int unsigned words[16];
    longint unsigned state_hash[RingSlots];
    longint unsigned z_hash[RingSlots];
    while (mel_model_ring_image_take(
        ctx, tag, code, words, state_hash, z_hash
    ) != 0) begin
      bit [511:0] entry;
      for (int w = 0; w < 16; w++) entry[32*w+:32] = words[w];
      check_ring_step(ctx, tag, code, entry, state_hash, z_hash);
    end
  endfunction

  // drained when a record is taken, since only a step with a record owes a match
  int unsigned records_taken = 0;

  always @(posedge tb_top.clk)
    if (rings_watched && host.records_seen + records != records_taken) begin
      records_taken = host.records_seen + records;
      take_ring_images();
    end

  final
    if (rings_watched) begin
      $display("ring check: %0d model steps on rings, %0d entries and %0d areas compared",
               ring_steps, ring_images_checked, ring_areas_checked);
      if (ring_steps != 0 && ring_images_checked == 0) begin
        $display("TEST FAILED");
        $error("ring check: no step of a ring context was compared");
      end
    end

  // descriptor fetches take the versions the host has seen current so far
  always @(posedge tb_top.clk) begin
    if (!tb_top.rst_n) fetch_floor.delete();
    else if (active && tb_top.m_axi_arvalid && tb_top.m_axi_arready)
      for (int n = 0; n < NumRings; n++) begin
        automatic longint unsigned size = 64 << host.ring_log2[n];
        for (int unsigned beat = 0; beat <= tb_top.m_axi_arlen; beat++) begin
          automatic longint unsigned addr = tb_top.m_axi_araddr + 64 * beat;
          if (host.ring_on[n] && addr >= host.sq_base[n] && addr < host.sq_base[n] + size) begin
            floor_t floor;
            for (int s = 0; s < NumSlots; s++) floor[s] = host.prof_current[s];
            fetch_floor[n*65536+int'((addr-host.sq_base[n])/64)] = floor;
          end
        end
      end
  end

  // jobs of one context in the array, told apart by the output row each pass writes
  int unsigned page_tags[int][$];
  int unsigned in_flight[int unsigned];
  bit closed[int unsigned];
  int unsigned ctx_entered[int][$];

  function automatic int unsigned owner_of(input longint unsigned addr, output int ctx);
    foreach (host.outstanding[tag]) begin
      job_t job = host.outstanding[tag];
      longint unsigned base;
      longint unsigned bytes;
      if (job.is_cmd) continue;
      base  = host.job_addr(job, 12);
      bytes = longint'(job.words[1][13:8]) * job.words[14];
      if (addr >= base && addr < base + bytes) begin
        ctx = job.ctx;
        return tag;
      end
    end
    ctx = -1;
    return 0;
  endfunction

  function automatic void pass_entered(input int page, input longint unsigned addr);
    int ctx;
    int unsigned tag = owner_of(addr, ctx);
    pass_starts++;
    if (ctx < 0) begin
      passes_unmatched++;
      if (passes_unmatched <= 5) host.fail($sformatf("pass to %h matches no job in flight", addr));
      return;
    end
    if (closed.exists(tag)) begin
      ctx_overlaps++;
      host.fail($sformatf(
                "ctx %0d tag %0d entered the array after a younger job of its context", ctx, tag));
    end
    if (!ctx_entered.exists(ctx)) ctx_entered[ctx] = {};
    for (int i = 0; i < ctx_entered[ctx].size(); i++) begin
      int unsigned other = ctx_entered[ctx][i];
      if (other == tag) continue;
      if (in_flight.exists(other) && in_flight[other] != 0) begin
        ctx_overlaps++;
        host.fail($sformatf("ctx %0d tags %0d and %0d are in the array at once", ctx, other, tag));
      end
      closed[other] = 1'b1;
    end
    ctx_entered[ctx].delete();
    ctx_entered[ctx].push_back(tag);
    page_tags[page].push_back(tag);
    in_flight[tag] = in_flight.exists(tag) ? in_flight[tag] + 1 : 1;
  endfunction

  function automatic void pass_left(input int page);
    int unsigned tag;
    pass_dones++;
    if (page_tags[page].size() == 0) return;
    tag = page_tags[page].pop_front();
    if (in_flight.exists(tag) && in_flight[tag] != 0) in_flight[tag]--;
  endfunction

  // called by the monitor bound into mel_top, which the stub build does not have
  function automatic void pass_cycle(input bit in_reset, input bit started, input int page,
                                     input longint unsigned addr, input bit done,
                                     input int done_page);
    tb_top.tests_target.pass_cycle(in_reset, started, page, addr, done, done_page);
    if (in_reset) begin
      page_tags.delete();
      in_flight.delete();
      ctx_entered.delete();
      return;
    end
    if (!active) return;
    if (done) pass_left(done_page);
    if (started) pass_entered(page, addr);
  endfunction

  // Record order of each context. A descriptor enters at the SQ_TAIL write that covers it and a
  // command at its CMD_POST write. A record counts from its beat on the W channel, since the host
  // reads the completion rings in turn and its reads cannot order records of two rings.
  typedef struct {
    bit              is_cmd;
    bit              all;
    int              ctx;
    int              ring;
    longint unsigned posted;
    longint unsigned queued;
    bit              queue_first;
  } entry_t;

  entry_t entries[int unsigned];
  int unsigned ctx_entries[int][$];
  int unsigned fences[$];
  int unsigned ring_slot[int unsigned];
  bit commands_waiting[int unsigned];
  longint unsigned fetched_at[int unsigned];
  bit written[int unsigned];
  bit [7:0] written_code[int unsigned];
  int unsigned overtaken_by[int unsigned][$];
  longint unsigned order_time = 0;
  int unsigned sq_tail[NumRings];
  int unsigned cq_head[NumRings];
  bit [31:0] cmd_ctx = 0;
  bit [31:0] cmd_tag = 0;
  bit [15:0] lite_addr[$];
  bit [31:0] lite_data[$];
  bit [15:0] lite_open[$];
  bit post_open = 1'b0;
  int unsigned post_tag = 0;
  entry_t post_entry;
  int unsigned records_ordered = 0;
  int unsigned older_checked = 0;

  function automatic longint unsigned tick();
    order_time++;
    return order_time;
  endfunction

  function automatic void clear_order();
    entries.delete();
    ctx_entries.delete();
    fences.delete();
    ring_slot.delete();
    commands_waiting.delete();
    fetched_at.delete();
    written.delete();
    written_code.delete();
    overtaken_by.delete();
    lite_addr.delete();
    lite_data.delete();
    lite_open.delete();
    post_open = 1'b0;
    cmd_ctx = 0;
    cmd_tag = 0;
    for (int n = 0; n < NumRings; n++) begin
      sq_tail[n] = 0;
      cq_head[n] = 0;
    end
  endfunction

  // A command that waits for a completion slot may let the rings go ahead of it, so the queue
  // counts as going first only while every posted command can still claim one. Slots held are
  // bounded by the entries in flight to the ring and the records read but not yet released.
  function automatic bit commands_go_first();
    foreach (commands_waiting[tag]) begin
      int ring = entries[tag].ring;
      int unsigned size = 1 << host.ring_log2[ring];
      int unsigned held = (host.cq_count[ring] + size - cq_head[ring]) % size;
      if (!host.outstanding.exists(tag)) continue;
      foreach (host.outstanding[other]) if (host.outstanding[other].ring == ring) held++;
      if (held >= size) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void publish(input int ring, input int unsigned tail);
    int unsigned size = 1 << host.ring_log2[ring];
    bit go_first = commands_go_first();
    for (int unsigned index = sq_tail[ring]; index != tail % size; index = (index + 1) % size) begin
      longint unsigned addr = host.sq_base[ring] + 64 * index;
      bit [31:0] word = tb_top.mem.read32(addr);
      int unsigned tag = tb_top.mem.read32(addr + 8);
      entry_t entry;
      entry.is_cmd = 1'b0;
      entry.all = 1'b0;
      entry.ctx = int'(word[15:0]);
      entry.ring = ring;
      entry.posted = tick();
      entry.queued = entry.posted;
      entry.queue_first = go_first;
      ring_slot[ring*65536+index] = tag;
      if (!entries.exists(tag)) begin
        entries[tag] = entry;
        ctx_entries[entry.ctx].push_back(tag);
      end
    end
    sq_tail[ring] = tail % size;
  endfunction

  function automatic void lite_write(input bit [15:0] addr, input bit [31:0] data);
    if (addr >= RegSqBase && addr < RegSqBase + RingStride * NumRings &&
        addr % RingStride == SqTail)
      publish(int'((addr - RegSqBase) / RingStride), data[11:0]);
    else if (addr >= RegCqBase && addr < RegCqBase + RingStride * NumRings &&
             addr % RingStride == CqHead)
      cq_head[(addr-RegCqBase)/RingStride] = data[11:0];
    else if (addr == RegCmdCtx) cmd_ctx = data;
    else if (addr == RegCmdTag) cmd_tag = data;
    else if (addr == RegCmdPost) begin
      post_open = 1'b1;
      post_tag = cmd_tag;
      post_entry.is_cmd = 1'b1;
      post_entry.all = data[3:0] == CmdInvalidate && data[8];
      post_entry.ctx = int'(cmd_ctx[15:0]);
      post_entry.ring = int'(data[5:4]);
      post_entry.posted = tick();
      post_entry.queue_first = 1'b0;
    end
  endfunction

  // a command answered SLVERR was dropped, and one answered OKAY is in the queue
  function automatic void lite_answer(input bit [15:0] addr, input bit [1:0] resp);
    if (addr != RegCmdPost || !post_open) return;
    post_open = 1'b0;
    if (resp != 2'b00 || entries.exists(post_tag)) return;
    post_entry.queued = tick();
    entries[post_tag] = post_entry;
    commands_waiting[post_tag] = 1'b1;
    if (post_entry.all) fences.push_back(post_tag);
    else ctx_entries[post_entry.ctx].push_back(post_tag);
  endfunction

  // Older means ahead in fetch order. Jobs of one ring keep ring order, a descriptor read before
  // a command was posted is older than the command, a command queued before a descriptor was
  // rung in is older than it, and between rings the descriptor reads give the order. Any other
  // pair has no order that the ports show.
  function automatic bit older(input int unsigned first, input int unsigned second);
    entry_t a = entries[first];
    entry_t b = entries[second];
    if (a.is_cmd && b.is_cmd) return a.queued < b.posted;
    if (a.is_cmd) return b.queue_first && a.queued < b.posted;
    if (!b.is_cmd && a.ring == b.ring) return a.posted < b.posted;
    if (!fetched_at.exists(first)) return 1'b0;
    if (b.is_cmd) return fetched_at[first] < b.posted;
    return fetched_at.exists(second) && fetched_at[first] < fetched_at[second];
  endfunction

  // An older entry without a record yet is noted and fails once its record is written. A failed
  // descriptor read carries no context and a dropped record is never written, so neither fails.
  function automatic void order_record(input bit [31:0] record[4]);
    bit [7:0] code = record[1][7:0];
    bit is_cmd = record[1][13:12] != 0;
    int unsigned tag = record[0];
    int unsigned others[$];
    if (!is_cmd && code == CodeDescRead) begin
      int unsigned slot = record[1][11:10] * 65536 + record[1][27:16];
      if (ring_slot.exists(slot)) begin
        written[ring_slot[slot]] = 1'b1;
        overtaken_by.delete(ring_slot[slot]);
      end
      return;
    end
    if (!entries.exists(tag) || entries[tag].is_cmd != is_cmd || written.exists(tag)) return;
    written[tag] = 1'b1;
    written_code[tag] = code;
    commands_waiting.delete(tag);
    if (overtaken_by.exists(tag)) begin
      int unsigned younger[$] = overtaken_by[tag];
      foreach (younger[i])
      host.fail($sformatf(
                "ctx %0d: record of tag %0d (code %h) written ahead of older tag %0d (code %h)",
                entries[tag].ctx,
                younger[i],
                written_code[younger[i]],
                tag,
                code
                ));
      overtaken_by.delete(tag);
    end

    // a job refused at admission or aborted before its start completes at once
    if (code inside {[8'h01 : 8'h06], CodeAborted}) return;
    records_ordered++;
    if (entries[tag].all) foreach (entries[other]) others.push_back(other);
    else begin
      if (ctx_entries.exists(entries[tag].ctx)) others = ctx_entries[entries[tag].ctx];
      foreach (fences[i]) others.push_back(fences[i]);
    end
    foreach (others[i])
    if (others[i] != tag && older(others[i], tag)) begin
      older_checked++;
      if (!written.exists(others[i])) overtaken_by[others[i]].push_back(tag);
    end
  endfunction

  // descriptor reads come first in an edge, since a register write of that edge acts later
  always @(posedge tb_top.clk) begin
    if (!tb_top.rst_n) clear_order();
    else begin
      if (tb_top.m_axi_arvalid && tb_top.m_axi_arready)
        for (int n = 0; n < NumRings; n++) begin
          automatic longint unsigned size = 64 << host.ring_log2[n];
          if (!host.ring_on[n]) continue;
          for (int unsigned beat = 0; beat <= tb_top.m_axi_arlen; beat++) begin
            automatic longint unsigned addr = tb_top.m_axi_araddr + 64 * beat;
            automatic int unsigned slot = n * 65536 + int'((addr - host.sq_base[n]) / 64);
            if (addr >= host.sq_base[n] && addr < host.sq_base[n] + size &&
                ring_slot.exists(slot) && !fetched_at.exists(ring_slot[slot]))
              fetched_at[ring_slot[slot]] = tick();
          end
        end

      if (tb_top.s_axil_awvalid && tb_top.s_axil_awready) lite_addr.push_back(tb_top.s_axil_awaddr);
      if (tb_top.s_axil_wvalid && tb_top.s_axil_wready) lite_data.push_back(tb_top.s_axil_wdata);
      while (lite_addr.size() != 0 && lite_data.size() != 0) begin
        automatic bit [15:0] addr = lite_addr.pop_front();
        lite_write(addr, lite_data.pop_front());
        lite_open.push_back(addr);
      end
      if (tb_top.s_axil_bvalid && tb_top.s_axil_bready && lite_open.size() != 0)
        lite_answer(lite_open.pop_front(), tb_top.s_axil_bresp);

      // only a record enables part of a beat
      if (tb_top.m_axi_wvalid && tb_top.m_axi_wready)
        for (int lane = 0; lane < 4; lane++)
        if (tb_top.m_axi_wstrb == 64'hFFFF << (16 * lane)) begin
          automatic bit [31:0] record[4];
          for (int i = 0; i < 4; i++) record[i] = tb_top.m_axi_wdata[128*lane+32*i+:32];
          order_record(record);
        end
    end
  end

  // records
  function automatic bit others_in_flight(input int ctx);
    foreach (host.outstanding[tag]) if (host.outstanding[tag].ctx == ctx) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void check_fields(input job_t job, input bit [31:0] record[4],
                                       input int unsigned expected_words[4]);
    for (int i = 0; i < 4; i++) begin
      bit [31:0] mask = (i == 1) ? PositionMask : '1;
      if ((record[i] & mask) != (expected_words[i] & mask))
        host.mismatch($sformatf("%s %0d record word %0d", job.is_cmd ? "cmd" : "job", job.tag, i),
                      host.cq_base[job.ring], expected_words[i], record[i]);
    end
  endfunction

  function automatic bit [31:0] head_mask(input job_t job);
    bit [31:0] mask = '0;
    for (int h = job.words[1][4:0]; h < job.words[1][4:0] + job.words[1][13:8] && h < 32; h++)
    mask[h] = 1'b1;
    return mask;
  endfunction

  // the model runs the job on the version in its record, so a job that mixed versions mismatches
  function automatic void run_job(input job_t job, input bit [31:0] record[4],
                                  input bit lost_record);
    int unsigned want[4];
    int unsigned version = lost_record ? host.prof_current[job.slot] : record[3][15:0];
    int unsigned key_index = job.ring * 65536 + job.index;
    int unsigned floor = job.version_lo;
    int status;
    if (!lost_record && version != 0) begin
      versions_checked++;
      if (fetch_floor.exists(key_index) && fetch_floor[key_index][job.slot] > floor)
        floor = fetch_floor[key_index][job.slot];
      if (version < floor || version > host.prof_version[job.slot])
        host.fail($sformatf(
                  "job %0d ran on slot %0d version %0d, current at admission was %0d to %0d",
                  job.tag,
                  job.slot,
                  version,
                  floor,
                  host.prof_version[job.slot]
                  ));
    end
    status = host.run_model(job, int'(version), want);
    model_runs++;
    if (!lost_record) check_fields(job, record, want);
    if (!entry_stale.exists(job.ctx)) entry_stale[job.ctx] = 1'b0;
    if (status == 0) entry_stale[job.ctx] = 1'b0;
    host.compare_state = !others_in_flight(job.ctx) && !entry_stale[job.ctx];
    job.skip_entry = entry_stale[job.ctx];
    if (job.ctx < int'(host.num_ctx)) host.compare_heads(job, status == 0);
    step(job.ctx, status == 0 ? head_mask(job) : '0);
  endfunction

  function automatic void run_cmd(input job_t job, input bit [31:0] record[4]);
    int unsigned cmd[8];
    int unsigned desc[16];
    int unsigned want[4];
    bit [3:0] op = job.from_ring ? job.words[3][3:0] : job.words[7][3:0];
    bit all = job.from_ring ? job.words[3][8] : job.words[7][8];
    int status;
    if (record[1][7:0] == CodeAborted && op inside {CmdMigrate, CmdRollback} && job.may_abort) begin
      aborted++;
      return;
    end
    for (int i = 0; i < 8; i++) cmd[i] = job.words[i];
    for (int i = 0; i < 16; i++) desc[i] = job.words[i];
    if (job.from_ring) status = mel_model_run_cmd_desc(desc, job.ring, int'(job.index), want);
    else status = mel_model_run_cmd(cmd, want);
    model_runs++;
    check_fields(job, record, want);
    if (all || job.ctx >= int'(host.num_ctx)) return;
    if (!entry_stale.exists(job.ctx)) entry_stale[job.ctx] = 1'b0;
    if (status == 0 && op != CmdInvalidate) entry_stale[job.ctx] = 1'b0;
    if (!others_in_flight(job.ctx) && !entry_stale[job.ctx])
      host.compare($sformatf("cmd %0d table entry", job.tag), host.table_base + 64 * job.ctx, 64);
    step(job.ctx, op inside {CmdReset, CmdMigrate, CmdRollback} ? '1 : '0);
  endfunction

  function automatic void check_job(input job_t job, input bit [31:0] record[4]);
    bit [7:0] code = record[1][7:0];
    if (code == CodeDescRead) begin
      if (!desc_armed.exists(job.ring) || desc_armed[job.ring] != job.index)
        host.fail(
            $sformatf(
            "tag %0d DESC_READ without an error on ring %0d index %0d", job.tag, job.ring, job.index
            ));
      if (record[0] != 0 || record[2] != 0 || record[3] != 0)
        host.fail($sformatf("tag %0d DESC_READ record carries fields", job.tag));
      ring_halted[job.ring] = 1'b1;
      return;
    end
    if (record[0] != job.tag)
      host.fail($sformatf("tag %0d record names tag %0d", job.tag, record[0]));
    if (code == CodeSqHalted) begin
      halted++;
      if (!desc_armed.exists(
              job.ring
          ) || ((job.index - desc_armed[job.ring]) % (1 << host.ring_log2[job.ring])) == 0 ||
              ((job.index - desc_armed[job.ring]) % (1 << host.ring_log2[job.ring])) >=
              (1 << (host.ring_log2[job.ring] - 1)))
        host.fail($sformatf(
                  "tag %0d at ring %0d index %0d SQ_HALTED, but the failed descriptor is at %0d",
                  job.tag,
                  job.ring,
                  job.index,
                  desc_armed.exists(
                      job.ring
                  ) ? int'(desc_armed[job.ring]) : -1
                  ));
      return;
    end
    if (code == CodeAborted) begin
      aborted++;
      if (!job.may_abort)
        host.fail($sformatf("tag %0d ABORTED with no reset or delete of ctx %0d", job.tag, job.ctx
                  ));
      return;
    end
    if (ctx_read_armed.exists(job.ctx) && !ctx_read_first.exists(job.ctx))
      ctx_read_first[job.ctx] = code;
    if (ctx_read_armed.exists(job.ctx) && (code == CodeCtxRead || code == CodeCtxFaulted)) begin
      bit [31:0] word = mel_model_mem_read32(host.table_base + 64 * job.ctx + 24);
      if (record[2][15:0] != 16'(job.ctx))
        host.fail($sformatf("tag %0d record names ctx %0d", job.tag, record[2][15:0]));
      mel_model_mem_write32(host.table_base + 64 * job.ctx + 24, {code, word[23:2], CtxFaulted});
      entry_stale[job.ctx] = 1'b1;
      return;
    end
    run_job(job, record, 1'b0);
  endfunction

  function automatic void drop_ctx_job(input int ctx, input int unsigned tag);
    for (int i = 0; i < host.ctx_jobs[ctx].size(); i++)
    if (host.ctx_jobs[ctx][i] == tag) begin
      host.ctx_jobs[ctx].delete(i);
      return;
    end
  endfunction

  function automatic void take_record(input int ring, input bit [31:0] record[4]);
    int unsigned size = 1 << host.ring_log2[ring];
    bit phase = ((host.cq_count[ring] / size) % 2) == 0;
    bit [1:0] kind = record[1][13:12];
    int unsigned tag = record[0];
    int sq = record[1][11:10];
    int unsigned sq_index = record[1][27:16];
    job_t job;
    records++;
    if (trace)
      $display(
          "%0d record ring %0d: %h %h %h %h",
          host.cycle,
          ring,
          record[0],
          record[1],
          record[2],
          record[3]
      );
    code_count[record[1][7:0]] = code_count.exists(record[1][7:0]) ?
        code_count[record[1][7:0]] + 1 : 1;
    if (record[1][9] != phase)
      host.fail($sformatf(
                "ring %0d record %0d has phase %0d", ring, host.cq_count[ring], record[1][9]));
    if (kind == 0 && record[1][7:0] == CodeDescRead)
      foreach (host.outstanding[t])
      if (!host.outstanding[t].is_cmd && host.outstanding[t].ring == sq &&
            host.outstanding[t].index == sq_index)
        tag = t;
    if (!host.outstanding.exists(tag)) begin
      host.fail($sformatf(
                "ring %0d record %0d matches no outstanding entry: %h %h %h %h",
                ring,
                host.cq_count[ring],
                record[0],
                record[1],
                record[2],
                record[3]
                ));
      return;
    end
    job = host.outstanding[tag];
    host.outstanding.delete(tag);
    recorded[tag] = 1'b1;
    if (job.is_cmd != (kind != 0)) host.fail($sformatf("tag %0d record kind %0d", tag, kind));
    if (job.ring != ring)
      host.fail($sformatf("tag %0d record in ring %0d, not %0d", tag, ring, job.ring));
    if (job.is_cmd && !job.from_ring) begin
      if (sq != 0 || sq_index != 0)
        host.fail($sformatf("command tag %0d record names ring %0d index %0d", tag, sq, sq_index));
      run_cmd(job, record);
      return;
    end
    if (sq != job.ring || sq_index != job.index)
      host.fail($sformatf(
                "tag %0d record names ring %0d index %0d, submitted at %0d index %0d",
                tag,
                sq,
                sq_index,
                job.ring,
                job.index
                ));
    if (!tb_top.mon.claim_descriptor(job.ring, job.index))
      host.fail($sformatf("tag %0d record without a descriptor fetch", tag));
    drop_ctx_job(job.ctx, tag);
    if (job.is_cmd) run_cmd(job, record);
    else check_job(job, record);
  endfunction

  task automatic poll_once();
    bit [31:0] tail;
    bit [31:0] record[4];
    for (int n = 0; n < NumRings; n++) begin
      int unsigned size;
      if (!host.ring_on[n]) continue;
      size = 1 << host.ring_log2[n];
      host.reg_read(RegCqBase + 16'(32 * n) + CqTail, tail);
      if (tail[11:0] == host.cq_count[n] % size) continue;
      while (host.cq_count[n] % size != tail[11:0]) begin
        longint unsigned slot = host.cq_base[n] + 16 * (host.cq_count[n] % size);
        for (int i = 0; i < 4; i++) record[i] = tb_top.mem.read32(slot + 4 * i);
        take_record(n, record);
        host.cq_count[n]++;
      end
      host.reg_write(RegCqBase + 16'(32 * n) + CqHead, host.cq_count[n] % size);
    end
  endtask

  // a commit may become current before profile_commit has counted it, so a read that overlaps
  // a commit is discarded
  task automatic refresh(input int slot);
    bit [31:0] status;
    int unsigned started = commit_sequence;
    if (hold_refresh) return;
    host.reg_read(RegProfStatus + 16'(4 * slot), status);
    if (hold_refresh || commit_sequence != started) return;
    if (status[15:0] > host.prof_version[slot])
      host.fail($sformatf(
                "slot %0d reports version %0d, only %0d committed",
                slot,
                status[15:0],
                host.prof_version[slot]
                ));
    else if (status[15:0] > host.prof_current[slot]) host.prof_current[slot] = status[15:0];
  endtask

  task automatic start_polling();
    poll_stop = 1'b0;
    polling   = 1'b1;
    fork
      begin
        int unsigned round = 0;
        while (!poll_stop) begin
          poll_once();
          if (++round % 8 == 0)
            for (int s = 0; s < NumSlots; s++) if (host.slot_used[s]) refresh(s);
          repeat (4) @(posedge tb_top.clk);
        end
        polling = 1'b0;
      end
    join_none
  endtask

  task automatic stop_polling();
    poll_stop = 1'b1;
    while (polling) @(posedge tb_top.clk);
  endtask

  // a job whose record was dropped, or that committed before a joint reset, still ran
  function automatic void settle(input int unsigned tag);
    job_t job = host.outstanding[tag];
    bit [31:0] none[4] = '{0, 0, 0, 0};
    if (trace) $display("%0d settled tag %0d ctx %0d ring %0d", host.cycle, tag, job.ctx, job.ring);
    if (ctx_read_armed.exists(job.ctx))
      host.fail($sformatf(
                "tag %0d of ctx %0d lost its record after an entry read error", tag, job.ctx));
    else run_job(job, none, 1'b1);
    lost++;
    void'(tb_top.mon.claim_descriptor(job.ring, job.index));
    host.outstanding.delete(tag);
    drop_ctx_job(job.ctx, tag);
  endfunction

  // after a joint reset the entry's host tag says how far each context got
  function automatic void recover(output job_t resubmit[$]);
    int unsigned committed[int];
    foreach (host.ctx_jobs[ctx])
    if (ctx < int'(host.num_ctx))
      committed[ctx] = tb_top.mem.read32(host.table_base + 64 * ctx + 28);
    foreach (host.ctx_jobs[ctx]) begin
      int unsigned tags[$] = host.ctx_jobs[ctx];
      bit done = !committed.exists(
          ctx
      ) || committed[ctx] == 0 || !host.outstanding.exists(
          committed[ctx]
      );
      foreach (tags[i]) begin
        if (!done) begin
          bit last = tags[i] == committed[ctx];
          settle(tags[i]);
          done = last;
        end else resubmit.push_back(host.outstanding[tags[i]]);
      end
    end
    host.outstanding.delete();
    host.ctx_jobs.delete();
  endfunction

  // every context's table entry and selected areas against the model
  function automatic void final_compare();
    foreach (latest[ctx]) begin
      bit [511:0] entry = tb_top.mem.read_line(host.table_base + 64 * ctx);
      image_t none;
      image_t seen;
      if (entry_stale.exists(ctx) && entry_stale[ctx]) continue;
      host.compare($sformatf("ctx %0d final table entry", ctx), host.table_base + 64 * ctx, 64);
      if (entry[193:192] == CtxInvalid) continue;
      seen = image_of(ctx, entry, 1'b0, '1, none);
      compare_image(seen, latest[ctx]);
    end
    foreach (pending[i])
    host.fail($sformatf(
              "table write of ctx %0d with host tag %0d was never matched by the model",
              pending[i].ctx,
              pending[i].tag
              ));
  endfunction

  function automatic void report(input string name);
    $display("%s: %0d records, %0d model runs, %0d lost records settled, %0d aborted, %0d halted",
             name, records, model_runs, lost, aborted, halted);
    $display("%s: %0d table writes, %0d images and %0d heads checked, %0d versions checked", name,
             table_writes, images_checked, heads_checked, versions_checked);
    $display("%s: %0d passes started, %0d done, %0d context overlaps", name, pass_starts,
             pass_dones, ctx_overlaps);
    foreach (code_count[code])
    $display("%s: code %02h in %0d records", name, code, code_count[code]);
  endfunction

endmodule
