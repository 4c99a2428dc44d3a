module tb_sched_dp
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT
) (
    input logic                               clk,
    input logic                               rst_n,
    input mel_ctx_fields_t                    fields               [CFG.num_jobs],
    input logic            [CFG.num_jobs-1:0] job_stop,
    input logic            [CFG.num_jobs-1:0] ahead_wait,
    // pages and passes
    input logic                               page_setup_valid,
    input mel_page_setup_t                    page_setup,
    input mel_task_t                          disp_task,
    input logic            [            15:0] page_abort,
    input logic                               pass_start,
    input mel_pass_t                          pass,
    input logic                               pass_done_valid,
    input logic            [  MEL_PAGE_W-1:0] pass_done_page,
    input logic                               norm_done_valid,
    input logic            [  MEL_PAGE_W-1:0] norm_done_page,
    input logic                               spill_valid,
    input mel_spill_t                         spill,
    input logic                               sbuf_spill_done_valid,
    input logic            [  MEL_PAGE_W-1:0] sbuf_spill_done_page,
    input logic                               norm_spill_done_valid,
    input logic            [  MEL_PAGE_W-1:0] norm_spill_done_page,
    // copies of a migration
    input mel_ctx_fields_t                    claim_fields,
    input logic            [  MEL_ADDR_W-1:0] claim_dest,
    input logic            [  MEL_AREA_W-1:0] claim_ring,
    input logic            [            31:0] claim_stride,
    input logic                               copy_rd_req_valid,
    input logic                               copy_rd_req_ready,
    input mel_rd_req_t                        copy_rd_req,
    input logic                               copy_wr_req_valid,
    input logic                               copy_wr_req_ready,
    input mel_wr_req_t                        copy_wr_req,
    input logic                               release_valid,
    input logic            [   MEL_JOB_W-1:0] release_job
);

  localparam int unsigned NumPages = CFG.num_pages;
  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned MaxPrinted = 10;

  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxPrinted) $error("tb_sched_dp: %s", message);
  endfunction

  // areas as the interface places them
  function automatic int areas_of(logic [MEL_AREA_W-1:0] ring);
    return ring == 0 ? 2 : int'(ring);
  endfunction

  function automatic int wrap(int area, int count);
    return ((area % count) + count) % count;
  endfunction

  function automatic logic [63:0] area_address(logic [63:0] area_a, logic [63:0] area_b,
                                               logic [MEL_AREA_W-1:0] ring, int area);
    if (ring == 0) return area == 0 ? area_a : area_b;
    return area_a + 64'(area) * 64'(area_b[31:0]);
  endfunction

  // head task of each page
  bit              page_live                  [NumPages];
  bit              page_aborted               [NumPages];
  int              page_job                   [NumPages];
  int              page_head                  [NumPages];
  int              page_tokens                [NumPages];
  int              page_writes                [NumPages];
  int              page_cur                   [NumPages];
  int              page_spills                [NumPages];
  int              page_started               [NumPages];
  int              page_arr_done              [NumPages];
  int              page_norm_done             [NumPages];
  bit              page_reading               [NumPages];
  bit              page_sbuf_done             [NumPages];
  bit              page_norm_spill            [NumPages];
  mel_ctx_fields_t page_fields                [NumPages];

  int unsigned     snapshots = 0;
  int unsigned     passes_beside_snapshot = 0;
  int unsigned     copies_checked = 0;
  int unsigned     spills_into_run = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPages; p++) begin
        page_live[p]    = 0;
        page_reading[p] = 0;
      end
    end else begin
      // setup, with the areas taken from the start fields of the entry
      if (page_setup_valid) begin
        int p;
        int r;
        p                 = int'(page_setup.page);
        page_live[p]      = 1;
        page_aborted[p]   = 0;
        page_job[p]       = int'(disp_task.job);
        page_head[p]      = int'(disp_task.head);
        page_tokens[p]    = int'(disp_task.tokens);
        page_fields[p]    = fields[disp_task.job];
        page_cur[p]       = int'(page_fields[p].cur[disp_task.head]);
        r                 = areas_of(page_fields[p].ring);
        page_writes[p]    = page_tokens[p] < r - 1 ? page_tokens[p] : r - 1;
        page_spills[p]    = 0;
        page_started[p]   = 0;
        page_arr_done[p]  = 0;
        page_norm_done[p] = 0;
        page_reading[p]   = 0;
      end

      for (int p = 0; p < NumPages; p++) begin
        if (page_abort[p]) page_aborted[p] = 1;
      end

      // passes, never past a snapshot point and never into a page being read out
      if (pass_start) begin
        int p;
        int due;
        p = int'(pass.page);
        for (int other = 0; other < NumPages; other++) begin
          if (other != p && page_reading[other]) passes_beside_snapshot++;
        end
        if (page_live[p] && !page_aborted[p]) begin
          due = page_tokens[p] - page_writes[p] + 1 + page_spills[p];
          if (page_reading[p]) fail($sformatf("pass on page %0d during its snapshot", p));
          if (page_spills[p] < page_writes[p] - 1 && page_started[p] >= due) begin
            fail($sformatf(
                 "pass %0d on page %0d skips the snapshot after pass %0d",
                 page_started[p] + 1,
                 p,
                 due
                 ));
          end
        end
        page_started[p]++;
      end
      if (pass_done_valid) page_arr_done[int'(pass_done_page)]++;
      if (norm_done_valid) page_norm_done[int'(norm_done_page)]++;

      // spill i of a head writes area cur+i, after the pass of token T-W+i
      if (spill_valid) begin
        int p;
        int i;
        int area;
        logic [63:0] base;
        p = int'(spill.page);
        if (ahead_wait[spill.job])
          fail($sformatf("spill of entry %0d before its write-ahead", spill.job));
        if (!page_live[p]) begin
          fail($sformatf("spill of page %0d with no head task", p));
        end else if (!page_aborted[p]) begin
          page_spills[p]++;
          i = page_spills[p];
          area = wrap(page_cur[p] + i, areas_of(page_fields[p].ring));
          base =
              area_address(page_fields[p].area_a, page_fields[p].area_b, page_fields[p].ring, area);
          if (i > page_writes[p]) fail($sformatf("spill %0d of page %0d past W", i, p));
          if (spill.snapshot != (i < page_writes[p])) begin
            fail($sformatf(
                 "spill %0d of %0d of page %0d with snapshot %0b",
                 i,
                 page_writes[p],
                 p,
                 spill.snapshot
                 ));
          end
          if (page_started[p] != page_tokens[p] - page_writes[p] + i ||
              page_arr_done[p] != page_started[p] || page_norm_done[p] != page_started[p]) begin
            fail($sformatf(
                 "spill %0d of page %0d after %0d passes, %0d and %0d done",
                 i,
                 p,
                 page_started[p],
                 page_arr_done[p],
                 page_norm_done[p]
                 ));
          end
          if (spill.job != MEL_JOB_W'(page_job[p])) fail("spill job");
          if (spill.state_addr != base + 64'(page_head[p]) * 64'h1_0000) begin
            fail($sformatf(
                 "spill %0d of head %0d to %h, area %0d is at %h",
                 i,
                 page_head[p],
                 spill.state_addr,
                 area,
                 base
                 ));
          end
          if (spill.z_addr != base + MEL_NORM_OFFSET + 64'(page_head[p]) * 64'd512) begin
            fail($sformatf(
                 "z spill %0d of head %0d to %h, area %0d is at %h",
                 i,
                 page_head[p],
                 spill.z_addr,
                 area,
                 base
                 ));
          end
          if (spill.snapshot) snapshots++;
          if (!page_fields[p].fresh[page_head[p]] &&
              i + int'(page_fields[p].run[page_head[p]]) >= areas_of(
                  page_fields[p].ring
              )) begin
            spills_into_run++;
          end
        end
        page_reading[p]    = spill.snapshot;
        page_sbuf_done[p]  = 0;
        page_norm_spill[p] = 0;
      end
      if (sbuf_spill_done_valid) page_sbuf_done[int'(sbuf_spill_done_page)] = 1;
      if (norm_spill_done_valid) page_norm_spill[int'(norm_spill_done_page)] = 1;
      for (int p = 0; p < NumPages; p++) begin
        if (page_sbuf_done[p] && page_norm_spill[p]) page_reading[p] = 0;
      end
    end
  end

  // A migration copies area cur-i of the old ring to area -i of the new one for i up to
  // min(run, R'-2). Every burst it should issue is listed when its first read leaves, and each
  // read and write must take one from the list.
  bit copy_live  [NumJobs];
  bit copy_reads [NumJobs] [logic [63:0]];
  bit copy_writes[NumJobs] [logic [63:0]];
  int copy_beats [NumJobs] [logic [63:0]];

  function automatic void list_copies(int job);
    int old_count = areas_of(claim_fields.ring);
    int new_count = areas_of(claim_ring);
    int bursts = claim_fields.dim128 ? 16 : 4;
    copy_reads[job].delete();
    copy_writes[job].delete();
    copy_beats[job].delete();
    for (int h = 0; h < int'(claim_fields.head_count); h++) begin
      int keep;
      if (claim_fields.fresh[h]) continue;
      keep = int'(claim_fields.run[h]) < new_count - 2 ? int'(claim_fields.run[h]) : new_count - 2;
      for (int i = 0; i <= keep; i++) begin
        logic [63:0] source;
        logic [63:0] dest;
        source = area_address(
            claim_fields.area_a,
            claim_fields.area_b,
            claim_fields.ring,
            wrap(
                int'(claim_fields.cur[h]) - i, old_count)
        );
        dest = area_address(claim_dest, {32'd0, claim_stride}, claim_ring, wrap(-i, new_count));
        for (int b = 0; b <= bursts; b++) begin
          logic [63:0] offset;
          offset = b == bursts ? MEL_NORM_OFFSET + 64'(h) * 64'd512 :
              64'(h) * 64'h1_0000 + 64'(b) * 64'h1000;
          copy_reads[job][source+offset] = 1;
          copy_writes[job][dest+offset] = 1;
          copy_beats[job][source+offset] = b == bursts ? (claim_fields.dim128 ? 8 : 4) : 64;
          copy_beats[job][dest+offset] = copy_beats[job][source+offset];
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < NumJobs; j++) copy_live[j] = 0;
    end else begin
      if (copy_rd_req_valid && copy_rd_req_ready) begin
        int j;
        j = int'(copy_rd_req.job);
        if (!copy_live[j]) begin
          list_copies(j);
          copy_live[j] = 1;
        end
        if (!copy_reads[j].exists(copy_rd_req.addr)) begin
          fail($sformatf(
               "copy read of entry %0d at %h, not a burst of its areas", j, copy_rd_req.addr));
        end else begin
          if (copy_rd_req.beats != MEL_BEATS_W'(copy_beats[j][copy_rd_req.addr])) begin
            fail($sformatf("copy read at %h of %0d beats", copy_rd_req.addr, copy_rd_req.beats));
          end
          copy_reads[j].delete(copy_rd_req.addr);
        end
      end
      if (copy_wr_req_valid && copy_wr_req_ready) begin
        int j;
        j = int'(copy_wr_req.job);
        if (!copy_live[j] || !copy_writes[j].exists(copy_wr_req.addr)) begin
          fail($sformatf(
               "copy write of entry %0d at %h, not a burst of its new areas", j, copy_wr_req.addr));
        end else begin
          if (copy_wr_req.beats != MEL_BEATS_W'(copy_beats[j][copy_wr_req.addr])) begin
            fail($sformatf("copy write at %h of %0d beats", copy_wr_req.addr, copy_wr_req.beats));
          end
          copy_writes[j].delete(copy_wr_req.addr);
        end
      end
      if (release_valid) begin
        int j;
        j = int'(release_job);
        if (copy_live[j] && !job_stop[j]) begin
          if (copy_reads[j].size() != 0 || copy_writes[j].size() != 0) begin
            fail($sformatf(
                 "migration of entry %0d released with %0d reads and %0d writes left",
                 j,
                 copy_reads[j].size(),
                 copy_writes[j].size()
                 ));
          end
          copies_checked++;
        end
        copy_live[j] = 0;
      end
    end
  end

  final begin
    $display("tb_sched_dp: %0d snapshots, %0d passes beside, %0d spills into runs, %0d copies",
             snapshots, passes_beside_snapshot, spills_into_run, copies_checked);
    if (errors != 0) $display("TEST FAILED: %0d datapath check errors", errors);
  end

endmodule

bind mel_sched tb_sched_dp #(
    .CFG(CFG)
) u_tb_sched_dp (
    .clk                  (clk),
    .rst_n                (rst_n),
    .fields               (u_jobs.fields_q),
    .job_stop             (job_stop),
    .ahead_wait           (ahead_wait),
    .page_setup_valid     (page_setup_valid),
    .page_setup           (page_setup),
    .disp_task            (disp_task),
    .page_abort           (page_abort),
    .pass_start           (pass_start),
    .pass                 (pass),
    .pass_done_valid      (pass_done_valid),
    .pass_done_page       (pass_done_page),
    .norm_done_valid      (norm_done_valid),
    .norm_done_page       (norm_done_page),
    .spill_valid          (spill_valid),
    .spill                (spill),
    .sbuf_spill_done_valid(sbuf_spill_done_valid),
    .sbuf_spill_done_page (sbuf_spill_done_page),
    .norm_spill_done_valid(norm_spill_done_valid),
    .norm_spill_done_page (norm_spill_done_page),
    .claim_fields         (claim_fields),
    .claim_dest           (claim_dest),
    .claim_ring           (claim_ring),
    .claim_stride         (claim_stride),
    .copy_rd_req_valid    (copy_rd_req_valid),
    .copy_rd_req_ready    (copy_rd_req_ready),
    .copy_rd_req          (copy_rd_req),
    .copy_wr_req_valid    (copy_wr_req_valid),
    .copy_wr_req_ready    (copy_wr_req_ready),
    .copy_wr_req          (copy_wr_req),
    .release_valid        (release_valid),
    .release_job          (release_job)
);
