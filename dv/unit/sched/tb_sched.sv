module tb_sched;
  import mel_pkg::*;

  localparam mel_cfg_t CFG = MEL_CFG_DEFAULT;
  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned NumPages = CFG.num_pages;
  localparam int unsigned MaxSubs = 256;
  localparam int unsigned NumCtx = 16;
  localparam int unsigned ArrayHold = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  longint unsigned watchdog = 200000;
  string test_name = "decode";

  always #5 clk = ~clk;

  // dut ports
  mel_ctrl_t ctrl;
  logic fatal;
  logic idle;
  logic alloc_ready;
  logic [MEL_JOB_W-1:0] alloc_idx;
  logic alloc_valid;
  mel_alloc_t alloc;
  logic [MEL_NUM_SQ-1:0] sq_halted;
  logic rd_beat_valid;
  mel_rd_beat_t rd_beat;
  logic rd_done_valid;
  mel_rd_done_t rd_done;
  logic [15:0] page_rd_busy;
  logic prof_acq_valid;
  logic [MEL_SLOT_W-1:0] prof_acq_slot;
  mel_prof_acq_t prof_acq;
  logic prof_rel_valid;
  logic [MEL_BUF_W-1:0] prof_rel_buf;
  mel_prof_params_t prof_params[MEL_NUM_BUFS];
  logic ctx_lookup_valid;
  logic ctx_lookup_ready;
  mel_ctx_lookup_t ctx_lookup;
  logic ctx_lookup_rsp_valid;
  mel_ctx_lookup_rsp_t ctx_lookup_rsp;
  logic [MEL_CSLOT_W-1:0] ctx_read_cslot;
  mel_ctx_fields_t ctx_read_fields;
  logic ctx_read_valid;
  logic ctxu_valid;
  logic ctxu_ready;
  mel_ctxu_t ctxu;
  logic ctxu_rsp_valid;
  mel_ctxu_rsp_t ctxu_rsp;
  logic ctx_unpin_valid;
  logic [MEL_CSLOT_W-1:0] ctx_unpin_cslot;
  logic fill_req_valid;
  logic fill_req_ready;
  mel_rd_req_t fill_req;
  logic copy_rd_req_valid;
  logic copy_rd_req_ready;
  mel_rd_req_t copy_rd_req;
  logic copy_wr_req_valid;
  logic copy_wr_req_ready;
  mel_wr_req_t copy_wr_req;
  logic copy_wr_data_valid;
  logic copy_wr_data_ready;
  mel_wr_data_t copy_wr_data;
  logic page_setup_valid;
  mel_page_setup_t page_setup;
  logic task_valid;
  logic task_ready;
  mel_task_t task_cmd;
  logic [15:0] page_abort;
  logic [15:0] opnd_ready;
  logic array_pass_ready;
  logic norm_pass_ready;
  logic [15:0] page_hold;
  logic pass_start;
  mel_pass_t pass;
  logic pass_done_valid;
  logic [MEL_PAGE_W-1:0] pass_done_page;
  logic norm_done_valid;
  logic [MEL_PAGE_W-1:0] norm_done_page;
  logic spill_valid;
  logic sbuf_spill_ready;
  logic norm_spill_ready;
  mel_spill_t spill;
  logic sbuf_spill_done_valid;
  logic [MEL_PAGE_W-1:0] sbuf_spill_done_page;
  logic norm_spill_done_valid;
  logic [MEL_PAGE_W-1:0] norm_spill_done_page;
  logic [31:0] job_wr_busy;
  logic job_clear_valid;
  logic [MEL_JOB_W-1:0] job_clear_job;
  logic job_err_valid;
  mel_job_err_t job_err;
  logic [31:0] job_failed;
  mel_err_e job_code[32];

  // first error of each entry, as the error unit keeps it
  mel_err_e tb_code[32];

  always_comb begin
    for (int j = 0; j < 32; j++) job_code[j] = tb_code[j];
  end

  function automatic void set_failed(int j, mel_err_e code);
    if (tb_code[j] == MEL_ERR_OK) tb_code[j] = code;
    job_failed[j] <= 1'b1;
  endfunction
  // the fetch side of a pair, answered by the admission tests
  logic ext_req_valid;
  mel_ext_req_t ext_req;
  logic ext_rsp_valid;
  mel_ext_rsp_t ext_rsp;
  logic drop_valid;
  logic [MEL_JOB_W-1:0] drop_job;
  logic rec_valid;
  logic rec_ready;
  mel_rec_req_t rec;

  // every extension is read at SQ_HEAD, with good contents
  assign ext_rsp_valid = ext_req_valid;
  assign ext_rsp       = '{way: MEL_EXT_READ, job: '0};
  logic rec_done_valid;
  mel_rec_done_t rec_done;

  mel_sched #(
      .CFG(CFG)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl                 (ctrl),
      .fatal                (fatal),
      .idle                 (idle),
      .alloc_ready          (alloc_ready),
      .alloc_idx            (alloc_idx),
      .alloc_valid          (alloc_valid),
      .alloc                (alloc),
      .sq_halted            (sq_halted),
      .ext_req_valid        (ext_req_valid),
      .ext_req              (ext_req),
      .ext_rsp_valid        (ext_rsp_valid),
      .ext_rsp              (ext_rsp),
      .drop_valid           (drop_valid),
      .drop_job             (drop_job),
      .rd_beat_valid        (rd_beat_valid),
      .rd_beat              (rd_beat),
      .rd_done_valid        (rd_done_valid),
      .rd_done              (rd_done),
      .page_rd_busy         (page_rd_busy),
      .prof_acq_valid       (prof_acq_valid),
      .prof_acq_slot        (prof_acq_slot),
      .prof_acq             (prof_acq),
      .prof_rel_valid       (prof_rel_valid),
      .prof_rel_buf         (prof_rel_buf),
      .prof_params          (prof_params),
      .ctx_lookup_valid     (ctx_lookup_valid),
      .ctx_lookup_ready     (ctx_lookup_ready),
      .ctx_lookup           (ctx_lookup),
      .ctx_lookup_rsp_valid (ctx_lookup_rsp_valid),
      .ctx_lookup_rsp       (ctx_lookup_rsp),
      .ctx_read_cslot       (ctx_read_cslot),
      .ctx_read_fields      (ctx_read_fields),
      .ctx_read_valid       (ctx_read_valid),
      .ctxu_valid           (ctxu_valid),
      .ctxu_ready           (ctxu_ready),
      .ctxu                 (ctxu),
      .ctxu_rsp_valid       (ctxu_rsp_valid),
      .ctxu_rsp             (ctxu_rsp),
      .ctx_unpin_valid      (ctx_unpin_valid),
      .ctx_unpin_cslot      (ctx_unpin_cslot),
      .fill_req_valid       (fill_req_valid),
      .fill_req_ready       (fill_req_ready),
      .fill_req             (fill_req),
      .copy_rd_req_valid    (copy_rd_req_valid),
      .copy_rd_req_ready    (copy_rd_req_ready),
      .copy_rd_req          (copy_rd_req),
      .copy_wr_req_valid    (copy_wr_req_valid),
      .copy_wr_req_ready    (copy_wr_req_ready),
      .copy_wr_req          (copy_wr_req),
      .copy_wr_data_valid   (copy_wr_data_valid),
      .copy_wr_data_ready   (copy_wr_data_ready),
      .copy_wr_data         (copy_wr_data),
      .page_setup_valid     (page_setup_valid),
      .page_setup           (page_setup),
      .task_valid           (task_valid),
      .task_ready           (task_ready),
      .task_cmd             (task_cmd),
      .page_abort           (page_abort),
      .opnd_ready           (opnd_ready),
      .array_pass_ready     (array_pass_ready),
      .norm_pass_ready      (norm_pass_ready),
      .page_hold            (page_hold),
      .pass_start           (pass_start),
      .pass                 (pass),
      .pass_done_valid      (pass_done_valid),
      .pass_done_page       (pass_done_page),
      .norm_done_valid      (norm_done_valid),
      .norm_done_page       (norm_done_page),
      .spill_valid          (spill_valid),
      .sbuf_spill_ready     (sbuf_spill_ready),
      .norm_spill_ready     (norm_spill_ready),
      .spill                (spill),
      .sbuf_spill_done_valid(sbuf_spill_done_valid),
      .sbuf_spill_done_page (sbuf_spill_done_page),
      .norm_spill_done_valid(norm_spill_done_valid),
      .norm_spill_done_page (norm_spill_done_page),
      .job_wr_busy          (job_wr_busy),
      .job_clear_valid      (job_clear_valid),
      .job_clear_job        (job_clear_job),
      .job_err_valid        (job_err_valid),
      .job_err              (job_err),
      .job_failed           (job_failed),
      .job_code             (job_code),
      .rec_valid            (rec_valid),
      .rec_ready            (rec_ready),
      .rec                  (rec),
      .rec_done_valid       (rec_done_valid),
      .rec_done             (rec_done)
  );

  // submissions and their expected outcome
  typedef struct {
    bit              is_cmd;
    int              sq;
    int              cq;
    int              sq_index;
    mel_desc_t       desc;
    mel_cmd_t        cmd;
    bit              desc_err;
    int              fill_err_head;
    bit              wr_err;
    bit              snapshot_err;
    mel_err_e        exp_code;
    bit              may_abort;
    mel_ctx_fields_t start;
    bit              dim128;
    logic [31:0]     copy_mask;
    int              gate_after;
    bit              ring_cmd;
    logic [511:0]    rsvd_bits;
    bit              need_ahead;
    bit              ahead_err;
    bit              has_ext;
    mel_ext_desc_t   ext;
  } sub_t;

  sub_t subs[MaxSubs];
  int num_subs = 0;
  int load_jobs = 0;
  int abort_sub = -1;
  int commit_sub = -1;
  int aborted_subs[$];
  longint unsigned rec_cycle[MaxSubs];
  // with addr_carry the tensor addresses and the state areas sit just below a 4 GiB boundary, so
  // head offsets carry into the upper 32 bits
  bit addr_carry = 0;

  // runtime bookkeeping per submission
  bit sub_alloc[MaxSubs];
  bit sub_recorded[MaxSubs];
  bit sub_done[MaxSubs];
  bit sub_retired[MaxSubs];
  bit sub_committed[MaxSubs];
  bit sub_started[MaxSubs];
  bit sub_admitted[MaxSubs];
  bit sub_ext_sent[MaxSubs];
  mel_err_e sub_code[MaxSubs];
  int sub_entry[MaxSubs];
  logic [31:0] sub_fills_state[MaxSubs];
  logic [31:0] sub_fills_z[MaxSubs];
  logic [31:0] sub_spilled[MaxSubs];
  int entry_sub[32];
  int next_alloc = 0;
  int last_admitted = -1;

  // ring arithmetic, as the interface gives it
  function automatic int areas_of(logic [3:0] ring);
    return ring == 0 ? 2 : int'(ring);
  endfunction

  function automatic int writes_of(logic [3:0] ring, int tokens);
    return tokens < areas_of(ring) - 1 ? tokens : areas_of(ring) - 1;
  endfunction

  function automatic int wrap(int area, int count);
    return ((area % count) + count) % count;
  endfunction

  function automatic bit ring_ok(logic [3:0] ring);
    return !(ring inside {4'd1, 4'd2}) && ring <= 4'd10;
  endfunction

  function automatic logic [63:0] area_base(mel_ctx_fields_t f, int area);
    if (f.ring == 0) return area == 0 ? f.area_a : f.area_b;
    return f.area_a + 64'(area) * 64'(f.area_b[31:0]);
  endfunction

  function automatic logic [31:0] heads_of(int first, int count);
    logic [31:0] mask;
    mask = 0;
    for (int h = first; h < first + count && h < 32; h++) mask[h] = 1'b1;
    return mask;
  endfunction

  function automatic bit ahead_needed(mel_ctx_fields_t f, logic [31:0] mask, int tokens);
    int keep;
    keep = areas_of(f.ring) - 1 - writes_of(f.ring, tokens);
    for (int h = 0; h < 32; h++) if (mask[h] && !f.fresh[h] && int'(f.run[h]) > keep) return 1;
    return 0;
  endfunction

  function automatic mel_ctx_fields_t ahead_applied(mel_ctx_fields_t f, logic [31:0] mask,
                                                    int tokens);
    int keep;
    keep = areas_of(f.ring) - 1 - writes_of(f.ring, tokens);
    for (int h = 0; h < 32; h++)
    if (mask[h] && !f.fresh[h] && int'(f.run[h]) > keep) f.run[h] = 4'(keep);
    return f;
  endfunction

  function automatic mel_ctx_fields_t commit_applied(mel_ctx_fields_t f, logic [31:0] mask,
                                                     int tokens);
    int r;
    int w;
    int run;
    r = areas_of(f.ring);
    w = writes_of(f.ring, tokens);
    for (int h = 0; h < 32; h++) begin
      if (!mask[h]) continue;
      if (f.fresh[h]) run = tokens - 1 < r - 2 ? tokens - 1 : r - 2;
      else if (tokens <= r - 2) run = int'(f.run[h]) + tokens < r - 2 ? int'(f.run[h]) + tokens : r - 2;
      else run = r - 2;
      f.cur[h] = 4'(wrap(int'(f.cur[h]) + w, r));
      f.run[h] = 4'(run);
      f.fresh[h] = 1'b0;
    end
    return f;
  endfunction

  function automatic bit rollback_ok(mel_ctx_fields_t f, mel_cmd_t c);
    logic [31:0] mask;
    if (c.positions == 0 || c.positions > 8 || c.head_count == 0 ||
        int'(c.head0) + int'(c.head_count) > int'(f.head_count))
      return 0;
    mask = heads_of(int'(c.head0), int'(c.head_count));
    for (int h = 0; h < 32; h++) if (mask[h] && (f.fresh[h] || f.run[h] < c.positions)) return 0;
    return 1;
  endfunction

  function automatic mel_ctx_fields_t rollback_applied(mel_ctx_fields_t f, logic [31:0] mask,
                                                       int positions);
    for (int h = 0; h < 32; h++) begin
      if (!mask[h]) continue;
      f.cur[h] = 4'(wrap(int'(f.cur[h]) - positions, areas_of(f.ring)));
      f.run[h] = 4'(wrap(int'(f.run[h]) - positions, areas_of(f.ring)));
    end
    return f;
  endfunction

  function automatic bit new_ring_bad(mel_cmd_t c);
    if (c.ring inside {4'd1, 4'd2} || c.ring > 4'd10) return 1;
    return c.ring != 0 && (c.area_b[31:0] == 0 || c.area_b[63:32] != 0);
  endfunction

  function automatic mel_ctx_fields_t migrated(mel_ctx_fields_t f, mel_cmd_t c);
    int keep;
    keep = areas_of(c.ring) - 2;
    f.area_a = c.area_a;
    f.area_b = c.area_b;
    f.ring = c.ring;
    for (int h = 0; h < 32; h++) begin
      f.cur[h] = 0;
      f.run[h] = f.fresh[h] ? 4'd0 : int'(f.run[h]) < keep ? f.run[h] : 4'(keep);
    end
    return f;
  endfunction

  // reference state of every context, advanced in submission order
  mel_ctx_fields_t ref_ctx[NumCtx];
  bit ref_unknown[NumCtx];

  // profile slots
  bit slot_committed[MEL_NUM_SLOTS];
  bit slot_dim128[MEL_NUM_SLOTS];
  mel_gate_e slot_gating[MEL_NUM_SLOTS];
  bit slot_fp8_in[MEL_NUM_SLOTS];
  bit slot_fp8_out[MEL_NUM_SLOTS];
  int buf_count[MEL_NUM_BUFS];

  function automatic logic [MEL_BUF_W-1:0] slot_buf(int slot);
    return MEL_BUF_W'(slot * 4 + 1);
  endfunction

  always_comb begin
    prof_acq.committed = slot_committed[prof_acq_slot];
    prof_acq.buf_idx = slot_buf(int'(prof_acq_slot));
    prof_acq.version = slot_committed[prof_acq_slot] ? MEL_VER_W'(prof_acq_slot + 3) : '0;
    prof_acq.params = '0;
    prof_acq.params.dim128 = slot_dim128[prof_acq_slot];
    prof_acq.params.gating = slot_gating[prof_acq_slot];
    prof_acq.params.fp8_in = slot_fp8_in[prof_acq_slot];
    prof_acq.params.fp8_out = slot_fp8_out[prof_acq_slot];
    for (int b = 0; b < MEL_NUM_BUFS; b++) begin
      prof_params[b] = '0;
      prof_params[b].dim128 = slot_dim128[b/4];
      prof_params[b].gating = slot_gating[b/4];
      prof_params[b].fp8_in = slot_fp8_in[b/4];
      prof_params[b].fp8_out = slot_fp8_out[b/4];
    end
  end

  // context cache model
  mel_ctx_fields_t table_ctx[NumCtx];
  int cslot_ctx[MEL_CACHE_ENTRIES];
  int cslot_pins[MEL_CACHE_ENTRIES];

  // fields answer the line named in the cycle before, as of the end of that cycle
  function automatic void ctx_read_answer();
    ctx_read_valid  <= cslot_ctx[ctx_read_cslot] >= 0;
    ctx_read_fields <= cslot_ctx[ctx_read_cslot] >= 0 ? table_ctx[cslot_ctx[ctx_read_cslot]] : '0;
  endfunction

  // expected context checks, mirroring the job flow in order
  function automatic mel_err_e desc_check(mel_desc_t d);
    if (d.rsvd0 != 0 || d.rsvd1a != 0 || d.rsvd1b != 0 || d.rsvd1c != 0 || d.rsvd3 != 0)
      return MEL_ERR_BAD_DESC;
    if (int'(d.ctx) >= int'(CFG.num_ctx)) return MEL_ERR_BAD_CTX;
    if (d.head_count == 0 || int'(d.head0) + int'(d.head_count) > 32) return MEL_ERR_BAD_HEADS;
    if (d.tokens == 0 || int'(d.tokens) > 4096) return MEL_ERR_BAD_TOKENS;
    if ((d.q_addr % 64) != 0 || (d.k_addr % 64) != 0 || (d.v_addr % 64) != 0 ||
        (d.g_addr % 64) != 0 || (d.o_addr % 64) != 0 || (d.head_stride % 64) != 0 ||
        (d.token_stride % 64) != 0)
      return MEL_ERR_BAD_ALIGN;
    if (!slot_committed[d.slot]) return MEL_ERR_BAD_PROFILE;
    return MEL_ERR_OK;
  endfunction

  bit sq_halt_ref[MEL_NUM_SQ];

  function automatic void reference(int s);
    sub_t u;
    int   c;
    u = subs[s];
    u.may_abort = 0;
    u.need_ahead = 0;
    if (u.is_cmd) begin
      c = int'(u.cmd.ctx);
      u.exp_code = MEL_ERR_OK;
      u.start = c < NumCtx ? ref_ctx[c] : '0;
      u.dim128 = u.start.dim128;
      u.copy_mask = 0;
      // a command from a ring fails like a job of its ring first
      if (u.ring_cmd && u.desc_err) begin
        u.exp_code = MEL_ERR_DESC_READ;
        sq_halt_ref[u.sq] = 1;
      end else if (u.ring_cmd && sq_halt_ref[u.sq]) begin
        u.exp_code = MEL_ERR_SQ_HALTED;
      end else if (u.ring_cmd && u.rsvd_bits != 0) begin
        u.exp_code = MEL_ERR_BAD_DESC;
      end else if (u.ring_cmd && u.cmd.op == mel_cmd_op_e'(MEL_OPCODE_EXT)) begin
        // an extension slot fetched as a descriptor of its own
        u.exp_code = MEL_ERR_BAD_DESC;
      end else if (!(u.cmd.op inside {MEL_CMD_RESET, MEL_CMD_DELETE, MEL_CMD_SUSPEND,
                                      MEL_CMD_RESUME, MEL_CMD_MIGRATE, MEL_CMD_INVALIDATE,
                                      MEL_CMD_ROLLBACK})) begin
        u.exp_code = MEL_ERR_BAD_CMD;
      end else if (u.cmd.op == MEL_CMD_RESET &&
                   (u.cmd.head_count == 0 || int'(u.cmd.head_count) > 32)) begin
        u.exp_code = MEL_ERR_BAD_CMD;
      end else if ((u.cmd.op == MEL_CMD_MIGRATE || (u.cmd.op == MEL_CMD_RESET && u.cmd.new_areas))
                   && new_ring_bad(u.cmd)) begin
        u.exp_code = MEL_ERR_BAD_CMD;
      end else if (u.cmd.op == MEL_CMD_INVALIDATE && u.cmd.all) begin
        u.exp_code = MEL_ERR_OK;
      end else if (c >= int'(CFG.num_ctx)) begin
        u.exp_code = MEL_ERR_BAD_CTX;
      end else if (u.cmd.op == MEL_CMD_INVALIDATE) begin
        u.exp_code = MEL_ERR_OK;
      end else begin
        if (u.cmd.op inside {MEL_CMD_RESET, MEL_CMD_DELETE}) begin
          for (int k = 0; k < s; k++) begin
            // an entry past admission can be aborted before its start checks are made
            if ((!subs[k].is_cmd || subs[k].cmd.op inside {MEL_CMD_MIGRATE, MEL_CMD_ROLLBACK}) &&
                ctx_of(k) == c &&
                !(subs[k].exp_code inside {[MEL_ERR_BAD_DESC : MEL_ERR_BAD_CMD], MEL_ERR_DESC_READ,
                                           MEL_ERR_SQ_HALTED})) begin
              subs[k].may_abort = 1;
            end
          end
        end
        if (u.cmd.op inside {MEL_CMD_RESUME, MEL_CMD_SUSPEND, MEL_CMD_MIGRATE, MEL_CMD_ROLLBACK} &&
            ref_ctx[c].state == MEL_CTX_INVALID) begin
          u.exp_code = MEL_ERR_CTX_INVALID;
        end else if (u.cmd.op inside {MEL_CMD_MIGRATE, MEL_CMD_ROLLBACK} &&
                     !ring_ok(ref_ctx[c].ring)) begin
          u.exp_code = MEL_ERR_CTX_INVALID;
        end else begin
          unique case (u.cmd.op)
            MEL_CMD_RESUME: begin
              if (ref_ctx[c].state == MEL_CTX_ACTIVE) u.exp_code = MEL_ERR_CTX_INVALID;
              else ref_ctx[c].state = MEL_CTX_ACTIVE;
            end
            MEL_CMD_SUSPEND: begin
              if (ref_ctx[c].state == MEL_CTX_SUSPENDED) u.exp_code = MEL_ERR_CTX_SUSPENDED;
              else if (ref_ctx[c].state == MEL_CTX_FAULTED) u.exp_code = MEL_ERR_CTX_FAULTED;
              else ref_ctx[c].state = MEL_CTX_SUSPENDED;
            end
            MEL_CMD_DELETE: ref_ctx[c].state = MEL_CTX_INVALID;
            MEL_CMD_MIGRATE: begin
              for (int h = 0; h < int'(ref_ctx[c].head_count); h++) begin
                u.copy_mask[h] = !ref_ctx[c].fresh[h];
              end
              if (u.fill_err_head >= 0 && u.copy_mask[u.fill_err_head]) begin
                u.exp_code = MEL_ERR_STATE_READ;
              end else if (u.wr_err && u.copy_mask != 0) begin
                u.exp_code = MEL_ERR_STATE_WRITE;
              end
              if (s == abort_sub) u.exp_code = MEL_ERR_ABORTED;
              // a failed migration leaves the context as it was
              if (u.exp_code == MEL_ERR_OK) ref_ctx[c] = migrated(ref_ctx[c], u.cmd);
            end
            MEL_CMD_ROLLBACK: begin
              if (ref_ctx[c].state == MEL_CTX_SUSPENDED) u.exp_code = MEL_ERR_CTX_SUSPENDED;
              else if (ref_ctx[c].state == MEL_CTX_FAULTED) u.exp_code = MEL_ERR_CTX_FAULTED;
              else if (!rollback_ok(ref_ctx[c], u.cmd)) begin
                u.exp_code = MEL_ERR_ROLLBACK_RANGE;
                ref_ctx[c].state = MEL_CTX_FAULTED;
                ref_ctx[c].fault_code = MEL_ERR_ROLLBACK_RANGE;
              end else begin
                ref_ctx[c] = rollback_applied(
                    ref_ctx[c], heads_of(int'(u.cmd.head0), int'(u.cmd.head_count)),
                    int'(u.cmd.positions)
                );
                ref_ctx[c].host_tag = u.cmd.tag;
              end
            end
            default: begin
              if (u.cmd.new_areas) begin
                ref_ctx[c].area_a = u.cmd.area_a;
                ref_ctx[c].area_b = u.cmd.area_b;
                ref_ctx[c].ring = u.cmd.ring;
              end
              ref_ctx[c].cur = '0;
              ref_ctx[c].run = '0;
              ref_ctx[c].fresh = '1;
              ref_ctx[c].state = MEL_CTX_ACTIVE;
              ref_ctx[c].head_count = u.cmd.head_count;
              ref_ctx[c].dim128 = u.cmd.dim128;
              ref_ctx[c].fault_code = 0;
              ref_ctx[c].host_tag = u.cmd.tag;
              ref_ctx[c].commit_count = 0;
              ref_unknown[c] = 0;
            end
          endcase
        end
      end
      subs[s] = u;
      return;
    end
    if (u.desc_err) begin
      u.exp_code = MEL_ERR_DESC_READ;
      sq_halt_ref[u.sq] = 1;
      subs[s] = u;
      return;
    end
    if (sq_halt_ref[u.sq]) begin
      u.exp_code = MEL_ERR_SQ_HALTED;
      subs[s] = u;
      return;
    end
    u.exp_code = desc_check(u.desc);
    // every profile of this bench is BF16, so a pair fails the profile check
    if (u.exp_code == MEL_ERR_OK && u.desc.ext) u.exp_code = MEL_ERR_BAD_DESC;
    u.dim128 = slot_dim128[u.desc.slot];
    if (u.exp_code == MEL_ERR_OK) begin
      c = int'(u.desc.ctx);
      u.start = ref_ctx[c];
      if (ref_ctx[c].state == MEL_CTX_INVALID || !ring_ok(ref_ctx[c].ring))
        u.exp_code = MEL_ERR_CTX_INVALID;
      else if (ref_ctx[c].state == MEL_CTX_SUSPENDED) u.exp_code = MEL_ERR_CTX_SUSPENDED;
      else if (ref_ctx[c].state == MEL_CTX_FAULTED) u.exp_code = MEL_ERR_CTX_FAULTED;
      else if (int'(u.desc.head0) + int'(u.desc.head_count) > int'(ref_ctx[c].head_count))
        u.exp_code = MEL_ERR_HEAD_RANGE;
      else if (u.dim128 != ref_ctx[c].dim128) u.exp_code = MEL_ERR_DIM_MISMATCH;
      if (u.exp_code == MEL_ERR_OK) begin
        logic [31:0] mask;
        mask = heads_of(int'(u.desc.head0), int'(u.desc.head_count));
        u.need_ahead = ahead_needed(ref_ctx[c], mask, int'(u.desc.tokens));
        if (u.need_ahead && u.ahead_err) begin
          // a failed entry write shows the context faulted and changes nothing else
          u.exp_code = MEL_ERR_TABLE_WRITE;
          ref_ctx[c].state = MEL_CTX_FAULTED;
        end else begin
          ref_ctx[c] = ahead_applied(ref_ctx[c], mask, int'(u.desc.tokens));
          if (u.fill_err_head >= 0 || u.wr_err || u.snapshot_err) begin
            u.exp_code = u.fill_err_head >= 0 ? MEL_ERR_STATE_READ : MEL_ERR_STATE_WRITE;
            ref_ctx[c].state = MEL_CTX_FAULTED;
            ref_ctx[c].fault_code = u.exp_code;
          end else begin
            ref_ctx[c] = commit_applied(ref_ctx[c], mask, int'(u.desc.tokens));
            ref_ctx[c].host_tag = u.desc.host_tag;
            ref_ctx[c].commit_count = ref_ctx[c].commit_count + 1;
          end
        end
      end
    end
    subs[s] = u;
  endfunction

  // submission builders
  function automatic int add_job(int sq, int ctx, int slot, int head0, int heads, int tokens);
    sub_t u;
    longint unsigned addr_low;
    u = '{default: 0, cmd: '0, start: '0, exp_code: MEL_ERR_OK};
    u.is_cmd = 0;
    u.gate_after = -1;
    u.sq = sq;
    u.cq = sq;
    u.sq_index = num_subs;
    u.fill_err_head = -1;
    u.desc = '0;
    u.desc.ctx = 16'(ctx);
    u.desc.slot = 3'(slot);
    u.desc.head0 = 5'(head0);
    u.desc.head_count = 6'(heads);
    u.desc.tokens = 13'(tokens);
    u.desc.host_tag = 32'h1000 + 32'(num_subs);
    addr_low = addr_carry ? 64'hFFFF_FFC0 - 64'(num_subs) * 64'h40 : 64'(num_subs) * 64'h10_0000;
    u.desc.q_addr = 64'h1_0000_0000 + addr_low;
    u.desc.k_addr = 64'h2_0000_0000 + addr_low;
    u.desc.v_addr = 64'h3_0000_0000 + addr_low;
    u.desc.g_addr = 64'h4_0000_0000 + addr_low;
    u.desc.o_addr = 64'h5_0000_0000 + addr_low;
    u.desc.head_stride = 32'h4000;
    u.desc.token_stride = 32'h40 * 32'(heads);
    subs[num_subs] = u;
    num_subs++;
    return num_subs - 1;
  endfunction

  // E4M3 tensors packed densely as [T][H][d] bytes beside BF16 ones of [T][H][2d] bytes, so each
  // kind has its own strides. Scales are [H][T] words.
  function automatic int add_fp8_job(int sq, int ctx, int slot, int head0, int heads, int tokens);
    int s;
    longint unsigned d;
    longint unsigned addr_low;
    s = add_job(sq, ctx, slot, head0, heads, tokens);
    d = slot_dim128[slot] ? 128 : 64;
    addr_low = addr_carry ? 64'hFFFF_FFC0 - 64'(s) * 64'h40 : 64'(s) * 64'h10_0000;
    subs[s].has_ext = 1;
    subs[s].desc.ext = 1'b1;
    subs[s].desc.head_stride = 32'(2 * d);
    subs[s].desc.token_stride = 32'(2 * d * longint'(heads));
    subs[s].ext = '0;
    subs[s].ext.opcode = MEL_OPCODE_EXT;
    subs[s].ext.fp8_head_stride = 32'(d);
    subs[s].ext.fp8_token_stride = 32'(d * longint'(heads));
    // with addr_carry the scale words of a job run over a 4 GiB boundary after 16 or 32 words
    if (addr_carry) addr_low = 64'hFFFF_FFC0 - 64'(s % 2) * 64'h40;
    subs[s].ext.q_scale = 64'h6_0000_0000 + addr_low;
    subs[s].ext.k_scale = 64'h7_0000_0000 + addr_low;
    subs[s].ext.v_scale = 64'h8_0000_0000 + addr_low;
    subs[s].ext.o_scale = 64'h9_0000_0000 + addr_low;
    return s;
  endfunction

  function automatic int add_cmd(mel_cmd_op_e op, int ctx, int cq);
    sub_t u;
    u = '{default: 0, cmd: '0, start: '0, exp_code: MEL_ERR_OK};
    u.is_cmd = 1;
    u.gate_after = -1;
    u.cq = cq;
    u.fill_err_head = -1;
    u.cmd = '0;
    u.cmd.op = op;
    u.cmd.ctx = 16'(ctx);
    u.cmd.cq = 2'(cq);
    u.cmd.tag = 32'h9000 + 32'(num_subs);
    u.cmd.head_count = 6'd32;
    u.cmd.dim128 = 1'b1;
    subs[num_subs] = u;
    num_subs++;
    return num_subs - 1;
  endfunction

  function automatic int add_migrate(int ctx, int cq);
    int s;
    s = add_cmd(MEL_CMD_MIGRATE, ctx, cq);
    subs[s].cmd.area_a = 64'h30_0000_0000 + 64'(s) * 64'h100_0000;
    subs[s].cmd.area_b = 64'h40_0000_0000 + 64'(s) * 64'h100_0000;
    if (addr_carry) begin
      subs[s].cmd.area_a = 64'h30_0000_0000 + 64'(s) * 64'h1_0000_0000 - 64'h2_0000;
      subs[s].cmd.area_b = 64'h1000_0000_0000 + 64'(s) * 64'h1_0000_0000 - 64'h8_0000;
    end
    return s;
  endfunction

  // a MIGRATE to a ring of the given size, or to an A/B pair for size 0
  function automatic int add_ring_migrate(int ctx, int cq, int ring);
    int s;
    s = add_migrate(ctx, cq);
    subs[s].cmd.ring = 4'(ring);
    subs[s].cmd.area_a = 64'hA0_0000_0000 + 64'(s) * 64'h1_0000_0000;
    subs[s].cmd.area_b = ring == 0 ? subs[s].cmd.area_a + 64'h80_0000 : 64'h40_0000;
    return s;
  endfunction

  // a command placed in a submission ring, which fetches it as a descriptor
  function automatic int add_ring_cmd(mel_cmd_op_e op, int ctx, int sq);
    int s;
    s = add_cmd(op, ctx, sq);
    subs[s].ring_cmd = 1;
    subs[s].sq = sq;
    subs[s].sq_index = s;
    return s;
  endfunction

  function automatic int add_rollback(int ctx, int cq, int head0, int heads, int positions);
    int s;
    s = add_cmd(MEL_CMD_ROLLBACK, ctx, cq);
    subs[s].cmd.head0 = 5'(head0);
    subs[s].cmd.head_count = 6'(heads);
    subs[s].cmd.positions = 4'(positions);
    return s;
  endfunction

  // the descriptor of a ring command, laid out by byte offset
  function automatic mel_desc_t command_desc(int s);
    logic [511:0] d;
    mel_cmd_t c;
    c = subs[s].cmd;
    d = 0;
    d[15:0] = c.ctx;
    d[32+:6] = c.head_count;
    d[32+8] = c.dim128;
    d[32+9] = c.new_areas;
    d[32+12+:4] = c.ring;
    d[32+16+:5] = c.head0;
    d[32+24+:4] = c.positions;
    d[64+:32] = c.tag;
    d[96+:4] = c.op;
    d[96+8] = c.all;
    d[128+:64] = c.area_a;
    d[192+:64] = c.area_b;
    return mel_desc_t'(d | subs[s].rsvd_bits);
  endfunction

  function automatic bit is_posted(int s);
    return subs[s].is_cmd && !subs[s].ring_cmd;
  endfunction

  // timed events of the behavioural neighbours
  typedef struct {
    longint unsigned due;
    int kind;
    int a;
    int b;
    int c;
  } event_t;

  localparam int EvDescBeat = 0;
  localparam int EvDescDone = 1;
  localparam int EvFillDone = 2;
  localparam int EvLookupRsp = 3;
  localparam int EvCtxuRsp = 4;
  localparam int EvRecDone = 5;
  localparam int EvSbufDone = 6;
  localparam int EvNormSpillDone = 7;
  localparam int EvWriteB = 8;
  localparam int EvCopyDone = 9;
  localparam int EvExtBeat = 10;
  localparam int EvExtDone = 11;

  int ext_asks[int];

  function automatic mel_ext_desc_t ext_slot(int s);
    mel_ext_desc_t e;
    e = '0;
    e.opcode = MEL_OPCODE_EXT;
    e.q_scale = 64'h7_0000_0000 + 64'(s) * 64'h1000;
    e.k_scale = 64'h7_1000_0000 + 64'(s) * 64'h1000;
    e.v_scale = 64'h7_2000_0000 + 64'(s) * 64'h1000;
    e.o_scale = 64'h7_3000_0000 + 64'(s) * 64'h1000;
    e.fp8_head_stride = 32'h800;
    e.fp8_token_stride = 32'h40;
    return e;
  endfunction

  event_t events[$];
  event_t posted[$];
  event_t pass_q[$];
  event_t norm_q[$];

  function automatic void post(int kind, int delay, int a, int b, int c);
    event_t e;
    e.due = cycle + longint'(delay);
    e.kind = kind;
    e.a = a;
    e.b = b;
    e.c = c;
    posted.push_back(e);
  endfunction

  // page and head-task model
  bit page_used[16];
  int page_sub[16];
  int page_head[16];
  bit page_task[16];
  bit page_fill_err[16];
  bit page_clear[16];
  bit page_dim[16];
  int page_tokens[16];
  int page_passes[16];
  int page_fill_req[16];
  int page_fill_done[16];
  int page_done_passes[16];
  int page_done_norm[16];
  int page_sdone[16];
  int page_ndone[16];
  int page_spills[16];
  bit page_aborted[16];
  bit page_spilled[16];
  int page_token_busy[16];
  longint unsigned page_last_start[16];
  int job_writes[32];
  longint unsigned array_free_at = 0;
  longint unsigned array_busy = 0;
  int snapshot_stops = 0;

  // a snapshot of the entry's page that has not been read out yet
  function automatic bit snapshot_open(int j);
    for (int p = 0; p < 16; p++) begin
      if (page_used[p] && page_sub[p] >= 0 && sub_entry[page_sub[p]] == j && !page_spilled[p] &&
          page_sdone[p] < page_spills[p])
        return 1;
    end
    return 0;
  endfunction

  // knobs
  int rate_ready = 100;
  int fill_lat = 40;
  int spill_lat = 30;
  int rec_lat = 10;
  int rec_rate = 100;

  // copy read and write model
  int copy_beats[MaxSubs][32];
  int copy_reads_open[MaxSubs];
  int copy_writes_total[MaxSubs];
  int copy_writes_seen[MaxSubs];
  bit sub_ctxu[MaxSubs];
  bit copy_written[logic [63:0]];
  bit sub_ahead_sent[MaxSubs];
  bit sub_ahead_answered[MaxSubs];
  bit sub_ahead_ok[MaxSubs];
  int ahead_lat = 8;
  int ahead_spills_held = 0;

  typedef struct {
    longint unsigned due;
    int sub;
    int job;
    int half;
    logic [63:0] addr;
    int beats;
    int sent;
    bit err;
  } copy_rd_t;

  typedef struct {
    int sub;
    int job;
    int half;
    int head;
    logic [63:0] dst;
    logic [63:0] src;
    int beats;
    int got;
    bit err;
  } copy_wr_t;

  copy_rd_t copy_rd_q[$];
  copy_wr_t copy_wr_q[$];

  // what each half of the copy buffer holds, as seen from outside
  localparam int HalfFree = 0;
  localparam int HalfReading = 1;
  localparam int HalfFull = 2;
  localparam int HalfFailed = 3;
  localparam int HalfWriting = 4;

  int half_state[2];
  int half_sub[2];
  int half_beats[2];
  logic [63:0] half_src[2];

  // read channel shared with fills, where the copy gets one burst in eight
  bit rd_load_model = 0;
  longint unsigned rd_free_at = 0;
  int fill_beats_since_copy = 0;
  int copy_wr_rate = 100;
  bit copy_reorder = 0;
  int copy_beats_reordered = 0;
  int copy_dones_with_beat = 0;

  function automatic logic [511:0] pattern(logic [63:0] addr);
    logic [511:0] d;
    for (int w = 0; w < 8; w++) d[w*64+:64] = addr ^ (64'h9e37_79b9_7f4a_7c15 * 64'(w + 1));
    return d;
  endfunction

  function automatic longint unsigned state_bytes(int s);
    return subs[s].start.dim128 ? 65536 : 16384;
  endfunction

  function automatic longint unsigned z_bytes(int s);
    return subs[s].start.dim128 ? 512 : 256;
  endfunction

  // head of a record offset within an area, or -1
  function automatic int record_head(int s, logic [63:0] off);
    int h;
    if (off < MEL_NORM_OFFSET) begin
      h = int'(off >> 16);
      if (h < 32 && off - 64'(h) * 65536 < state_bytes(s)) return h;
    end else begin
      h = int'((off - MEL_NORM_OFFSET) >> 9);
      if (h < 32 && off - MEL_NORM_OFFSET - 64'(h) * 512 < z_bytes(s)) return h;
    end
    return -1;
  endfunction

  // a migration copies area cur-i of the old ring to area -i of the new one, i = 0 .. k
  function automatic int copy_depth(int s, int h);
    int keep;
    keep = areas_of(subs[s].cmd.ring) - 2;
    return int'(subs[s].start.run[h]) < keep ? int'(subs[s].start.run[h]) : keep;
  endfunction

  function automatic logic [63:0] source_area(int s, int h, int i);
    return area_base(subs[s].start,
                     wrap(int'(subs[s].start.cur[h]) - i, areas_of(subs[s].start.ring)));
  endfunction

  function automatic logic [63:0] dest_area(int s, int i);
    return area_base(migrated(subs[s].start, subs[s].cmd), wrap(-i, areas_of(subs[s].cmd.ring)));
  endfunction

  function automatic int copy_areas(int s);
    int n;
    n = 0;
    for (int h = 0; h < 32; h++) if (subs[s].copy_mask[h]) n += copy_depth(s, h) + 1;
    return n;
  endfunction

  function automatic bit is_migration(int s);
    return s >= 0 && subs[s].is_cmd && subs[s].cmd.op == MEL_CMD_MIGRATE;
  endfunction

  task automatic copy_read_accept();
    int s;
    int x;
    int h;
    logic [63:0] off;
    bit err;
    s = entry_sub[copy_rd_req.job];
    x = int'(copy_rd_req.dst_idx);
    if (!is_migration(s)) begin
      fail($sformatf("copy read for entry %0d, which is no migration", copy_rd_req.job));
      return;
    end
    h = -1;
    for (int k = 0; k < 32; k++) begin
      for (int i = 0; i <= copy_depth(s, k); i++) begin
        if (subs[s].copy_mask[k] && record_head(s, copy_rd_req.addr - source_area(s, k, i)) == k)
        begin
          h   = k;
          off = copy_rd_req.addr - source_area(s, k, i);
        end
      end
    end
    if (h < 0) fail($sformatf("copy read at %h outside the heads to copy", copy_rd_req.addr));
    if (copy_rd_req.dst != MEL_RD_COPY || x > 1) fail("copy read destination");
    if (copy_rd_req.beats == 0 || copy_rd_req.beats > 64 || copy_rd_req.addr[5:0] != 0 ||
        int'(copy_rd_req.addr[11:6]) + int'(copy_rd_req.beats) > 64)
      fail($sformatf("copy read of %0d beats at %h", copy_rd_req.beats, copy_rd_req.addr));
    if (sub_recorded[s]) fail("copy read after the migration's record");
    if (!older_same_ctx_retired(s))
      fail($sformatf("migration %0d copies before an older entry of its context retired", s));
    for (int q = 0; q < NumPages; q++) begin
      if (page_used[q] && page_task[q] && ctx_of(page_sub[q]) == ctx_of(s))
        fail("copy while a job of the context holds a page");
    end
    if (x > 1) return;
    // a failed or aborted migration leaves its filled halves behind undrained
    if (!(half_state[x] == HalfFree || (half_state[x] inside {HalfFull, HalfFailed} &&
                                        half_sub[x] != s && (subs[half_sub[x]].exp_code != MEL_ERR_OK ||
                                                             subs[half_sub[x]].may_abort))))
      fail($sformatf("copy read into half %0d, which is not free", x));
    half_state[x] = HalfReading;
    half_sub[x]   = s;
    half_src[x]   = copy_rd_req.addr;
    half_beats[x] = int'(copy_rd_req.beats);
    copy_reads_open[s]++;
    err = h >= 0 && h == subs[s].fill_err_head && off == 64'(h) * 65536;
    copy_rd_q.push_back('{cycle + 64'(lat(fill_lat)), s, int'(copy_rd_req.job), x, copy_rd_req.addr,
                        int'(copy_rd_req.beats), 0, err});
    if (rd_load_model) begin
      rd_free_at = (rd_free_at > cycle ? rd_free_at : cycle) + 64'(copy_rd_req.beats);
      fill_beats_since_copy = 0;
    end
  endtask

  task automatic copy_write_accept();
    int s;
    int h;
    int x;
    logic [63:0] off;
    logic [63:0] src;
    bit err;
    s = entry_sub[copy_wr_req.job];
    if (!is_migration(s)) begin
      fail($sformatf("copy write for entry %0d, which is no migration", copy_wr_req.job));
      return;
    end
    h = -1;
    for (int i = 0; i < areas_of(subs[s].cmd.ring) && h < 0; i++) begin
      off = copy_wr_req.addr - dest_area(s, i);
      h   = record_head(s, off);
      if (h >= 0 && (!subs[s].copy_mask[h] || i > copy_depth(s, h))) h = -1;
      if (h >= 0) src = source_area(s, h, i) + off;
    end
    if (h < 0) begin
      fail($sformatf("copy write at %h outside the areas to copy", copy_wr_req.addr));
      return;
    end
    x   = -1;
    for (int k = 0; k < 2; k++) begin
      if (half_sub[k] == s && half_src[k] == src && half_state[k] == HalfFailed)
        fail($sformatf("copy write at %h drains a half whose read failed", copy_wr_req.addr));
      if (half_sub[k] == s && half_src[k] == src && half_state[k] == HalfFull) x = k;
    end
    if (x < 0) begin
      fail($sformatf("copy write at %h with no filled half behind it", copy_wr_req.addr));
      return;
    end
    if (int'(copy_wr_req.beats) != half_beats[x]) fail("copy write length");
    if (sub_recorded[s]) fail("copy write after the migration's record");
    half_state[x] = HalfWriting;
    copy_writes_seen[s]++;
    err = subs[s].wr_err && copy_writes_seen[s] == copy_writes_total[s];
    job_writes[copy_wr_req.job]++;
    copy_wr_q.push_back('{s, int'(copy_wr_req.job), x, h, copy_wr_req.addr, src,
                        int'(copy_wr_req.beats), 0, err});
  endtask

  task automatic copy_data_accept();
    copy_wr_t w;
    logic [63:0] dst;
    if (copy_wr_q.size() == 0) begin
      fail("copy write data ahead of its request");
      return;
    end
    w   = copy_wr_q[0];
    dst = w.dst + 64'(w.got) * 64;
    if (copy_wr_data.data != pattern(w.src + 64'(w.got) * 64))
      fail($sformatf("copy beat at %h carries other data", dst));
    if (copy_wr_data.strb != '1) fail("copy strobes");
    if (copy_written.exists(dst)) fail($sformatf("copy beat at %h written twice", dst));
    copy_written[dst] = 1;
    copy_beats[w.sub][w.head]++;
    copy_wr_q[0].got++;
    if (copy_wr_q[0].got == w.beats) begin
      half_state[w.half] = HalfFree;
      post(EvWriteB, lat(15), w.job, w.err ? 1 : 2, 0);
      void'(copy_wr_q.pop_front());
    end
  endtask

  task automatic copy_done_now(int half, int job, int sub, bit err);
    mel_rd_done_t d;
    d = '0;
    d.dst = MEL_RD_COPY;
    d.dst_idx = 6'(half);
    d.job = 5'(job);
    d.err = err;
    d.resp = err ? 2'b10 : 2'b00;
    rd_done <= d;
    rd_done_valid <= 1'b1;
    half_state[half] = err ? HalfFailed : HalfFull;
    copy_reads_open[sub]--;
    if (err) set_failed(job, MEL_ERR_STATE_READ);
  endtask

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int lat(int base);
    return base + int'($urandom % (base / 2 + 1));
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("TEST FAILED: %s", msg);
    $error("%0d: %s", cycle, msg);
  endtask

  function automatic int head_of_addr(int s, logic [63:0] addr, logic [63:0] offset,
                                      logic [63:0] shift);
    mel_ctx_fields_t f;
    int first;
    int count;
    f = subs[s].start;
    first = subs[s].is_cmd ? 0 : int'(subs[s].desc.head0);
    count = subs[s].is_cmd ? int'(f.head_count) : int'(subs[s].desc.head_count);
    for (int i = 0; i < count; i++) begin
      int h;
      logic [63:0] area;
      h = first + i;
      area = area_base(f, int'(f.cur[h]));
      if (addr == area + offset + 64'(h) * shift) return h;
    end
    return -1;
  endfunction

  function automatic mel_alloc_t make_alloc(int s);
    mel_alloc_t a;
    a = '0;
    a.is_cmd = is_posted(s);
    a.cq = 2'(subs[s].cq);
    if (is_posted(s)) begin
      a.cmd = subs[s].cmd;
    end else begin
      a.sq = 2'(subs[s].sq);
      a.sq_index = MEL_RING_W'(subs[s].sq_index);
    end
    return a;
  endfunction

  function automatic int ctx_of(int s);
    return subs[s].is_cmd ? int'(subs[s].cmd.ctx) : int'(subs[s].desc.ctx);
  endfunction

  function automatic bit updates_ctx(int s);
    if (subs[s].is_cmd && subs[s].cmd.op == MEL_CMD_MIGRATE) return subs[s].exp_code == MEL_ERR_OK;
    if (subs[s].is_cmd)
      return subs[s].exp_code inside {MEL_ERR_OK, MEL_ERR_ROLLBACK_RANGE} && !subs[s].cmd.all;
    return subs[s].exp_code inside {MEL_ERR_OK, MEL_ERR_STATE_READ, MEL_ERR_STATE_WRITE,
                                    MEL_ERR_TABLE_WRITE};
  endfunction

  // entries that leave the context unchanged, or may be aborted, carry no order to check
  function automatic bit older_same_ctx_retired(int s);
    for (int k = 0; k < s; k++) begin
      if (sub_alloc[k] && updates_ctx(
              k
          ) && !subs[k].may_abort && ctx_of(
              k
          ) == ctx_of(
              s
          ) && !sub_retired[k] && !sub_recorded[k])
        return 0;
    end
    return 1;
  endfunction

  function automatic bit invalidates_all(int s);
    return subs[s].is_cmd && subs[s].cmd.op == MEL_CMD_INVALIDATE && subs[s].cmd.all;
  endfunction

  // Records of one context follow fetch order. Only an admission failure, or an abort before
  // the start, may go ahead, and an abort cannot be told from its record alone.
  function automatic int record_passes(int s, mel_err_e code);
    if (code == MEL_ERR_ABORTED || invalidates_all(s)) return -1;
    if (subs[s].exp_code inside {[MEL_ERR_BAD_DESC : MEL_ERR_BAD_CMD], MEL_ERR_DESC_READ})
      return -1;
    if (subs[s].exp_code == MEL_ERR_SQ_HALTED) return -1;
    for (int k = 0; k < s; k++) begin
      if (sub_alloc[k] && !sub_recorded[k] && !invalidates_all(k) && ctx_of(k) == ctx_of(s))
        return k;
    end
    return -1;
  endfunction

  bit trace = 0;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      $display(
          "%0d entry0 %s page0 %s alloc %b/%b lookup %b/%b ctxu %b rec %b fill %b/%b task %b/%b pass %b spill %b",
          cycle, dut.u_jobs.state_q[0].name(), dut.u_pages.state_q[0].name(), alloc_valid,
          alloc_ready, ctx_lookup_valid, ctx_lookup_ready, ctxu_valid, rec_valid, fill_req_valid,
          fill_req_ready, task_valid, task_ready, pass_start, spill_valid);
    end
  end

  // pass arbiter order
  // The candidate vector is taken from inside the page unit, because the page states and job
  // stops that form it are not visible at the ports. The order is checked against a round-robin
  // model that starts at page 0 after reset and moves past each granted page.
  int pass_turn = 0;
  int order_passes = 0;
  int order_contested = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_turn <= 0;
    end else if (pass_start) begin
      int expected;
      int waiting;
      expected = -1;
      waiting  = 0;
      for (int k = 0; k < int'(NumPages); k++) begin
        int q;
        q = (pass_turn + k) % int'(NumPages);
        if (dut.u_pages.pass_cand[q]) begin
          waiting++;
          if (expected < 0) expected = q;
        end
      end
      order_passes++;
      if (waiting > 1) order_contested++;
      if (int'(pass.page) != expected)
        fail($sformatf("pass on page %0d, round-robin order gives page %0d", pass.page, expected));
      pass_turn <= (int'(pass.page) + 1) % int'(NumPages);
    end
  end

  // the neighbours, sampled at the clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
      rd_beat_valid <= 1'b0;
      rd_done_valid <= 1'b0;
      ctx_lookup_rsp_valid <= 1'b0;
      ctxu_rsp_valid <= 1'b0;
      rec_done_valid <= 1'b0;
      pass_done_valid <= 1'b0;
      norm_done_valid <= 1'b0;
      sbuf_spill_done_valid <= 1'b0;
      norm_spill_done_valid <= 1'b0;
    end else begin
      step();
    end
  end

  // expected row and scale addresses
  function automatic logic [63:0] row_address(int s, logic [63:0] base, bit fp8, int h, int t);
    longint unsigned head_stride;
    longint unsigned token_stride;
    head_stride  = fp8 ? subs[s].ext.fp8_head_stride : subs[s].desc.head_stride;
    token_stride = fp8 ? subs[s].ext.fp8_token_stride : subs[s].desc.token_stride;
    return base + 64'(h - int'(subs[s].desc.head0)) * head_stride + 64'(t) * token_stride;
  endfunction

  function automatic logic [63:0] scale_address(int s, logic [63:0] base, int h, int t);
    return base + (64'(h - int'(subs[s].desc.head0)) * 64'(subs[s].desc.tokens) + 64'(t)) * 4;
  endfunction

  int fp8_tasks = 0;
  int fp8_slot_tasks[MEL_NUM_SLOTS];
  int fp8_passes = 0;

  task automatic check_task_inputs(int s, int h);
    bit fp8;
    logic [31:0] exp_stride;
    fp8 = slot_fp8_in[subs[s].desc.slot];
    exp_stride = fp8 ? subs[s].ext.fp8_token_stride : subs[s].desc.token_stride;
    if (task_cmd.q_addr != row_address(s, subs[s].desc.q_addr, fp8, h, 0) ||
        task_cmd.k_addr != row_address(s, subs[s].desc.k_addr, fp8, h, 0) ||
        task_cmd.v_addr != row_address(s, subs[s].desc.v_addr, fp8, h, 0))
      fail($sformatf("task addresses %h %h %h of head %0d", task_cmd.q_addr, task_cmd.k_addr,
                     task_cmd.v_addr, h));
    if (task_cmd.token_stride != exp_stride)
      fail($sformatf("task token stride %h, expected %h", task_cmd.token_stride, exp_stride));
    if ($isunknown({task_cmd.q_scale, task_cmd.k_scale, task_cmd.v_scale}))
      fail("task scale address unknown");
    if (subs[s].has_ext) begin
      if (!sub_ext_sent[s]) fail($sformatf("head task of submission %0d before its extension", s));
      fp8_tasks++;
      fp8_slot_tasks[subs[s].desc.slot]++;
      if (task_cmd.q_scale != scale_address(s, subs[s].ext.q_scale, h, 0) ||
          task_cmd.k_scale != scale_address(s, subs[s].ext.k_scale, h, 0) ||
          task_cmd.v_scale != scale_address(s, subs[s].ext.v_scale, h, 0))
        fail($sformatf("task scale addresses %h %h %h of head %0d", task_cmd.q_scale,
                       task_cmd.k_scale, task_cmd.v_scale, h));
    end
  endtask

  task automatic step();
    int beat_sent;
    int done_sent;
    int lrsp_sent;
    int ursp_sent;
    int rdone_sent;
    int sdone_sent;
    int ndone_sent;
    event_t keep[$];

    // allocation by the ring model
    alloc_valid <= 1'b0;
    if (alloc_valid && alloc_ready) begin
      int s;
      s = next_alloc - 1;
      sub_alloc[s] = 1;
      sub_entry[s] = int'(alloc_idx);
      entry_sub[alloc_idx] = s;
      if (!job_clear_valid || job_clear_job != alloc_idx) fail("job_clear missing at allocation");
      job_failed[alloc_idx] <= 1'b0;
      tb_code[alloc_idx] = MEL_ERR_OK;
      job_writes[alloc_idx] = 0;
      if (!is_posted(s)) begin
        post(EvDescBeat, lat(8), int'(alloc_idx), s, 0);
      end
    end else if (alloc_valid) begin
      alloc_valid <= 1'b1;
    end
    if (!alloc_valid || !alloc_ready) begin
      if (!alloc_valid && next_alloc < num_subs && chance(
              60
          ) && (subs[next_alloc].gate_after < 0 || sub_ctxu[subs[next_alloc].gate_after])) begin
        alloc <= make_alloc(next_alloc);
        alloc_valid <= 1'b1;
        next_alloc++;
      end
    end

    // extension asks of pairs
    if (ext_req_valid) begin
      int s;
      s = entry_sub[ext_req.job];
      if (subs[s].is_cmd || !subs[s].desc.ext)
        fail($sformatf("extension asked for submission %0d without EXT", s));
      else if (ext_req.sq != 2'(subs[s].sq) || ext_req.sq_index != MEL_RING_W'(subs[s].sq_index))
        fail($sformatf("extension of submission %0d asked for ring %0d slot %0d", s, ext_req.sq,
                       ext_req.sq_index));
      ext_asks[s] = ext_asks.exists(s) ? ext_asks[s] + 1 : 1;
      post(EvExtBeat, lat(8), int'(ext_req.job), s, 0);
    end

    // admission order, seen at the lookup and the profile acquire
    if (prof_acq_valid) begin
      buf_count[prof_acq.buf_idx]++;
    end
    if (prof_rel_valid) begin
      if (buf_count[prof_rel_buf] == 0)
        fail($sformatf("release of buffer %0d never acquired", prof_rel_buf));
      else buf_count[prof_rel_buf]--;
    end
    if (ctx_lookup_valid && ctx_lookup_ready) begin
      int s;
      int cs;
      s = entry_sub[ctx_lookup.job];
      if (s <= last_admitted) fail("lookup out of allocation order");
      for (int k = last_admitted + 1; k < s; k++) begin
        sub_admitted[k] = 1;
      end
      last_admitted = s;
      sub_admitted[s] = 1;
      cs = int'(ctx_lookup.ctx) % MEL_CACHE_ENTRIES;
      cslot_ctx[cs] = int'(ctx_lookup.ctx);
      cslot_pins[cs]++;
      post(EvLookupRsp, lat(6), int'(ctx_lookup.job), cs, 0);
    end
    ctx_lookup_ready <= chance(rate_ready);
    if (ctx_unpin_valid) begin
      if (cslot_pins[ctx_unpin_cslot] == 0) fail("unpin of an unpinned context");
      else cslot_pins[ctx_unpin_cslot]--;
    end

    // context updates
    if (ctxu_valid && ctxu_ready) begin
      int s;
      int c;
      s = entry_sub[ctxu.job];
      c = cslot_ctx[ctxu.cslot];
      if (!older_same_ctx_retired(s))
        fail($sformatf("update of submission %0d before an older one retired", s));
      for (int k = 0; k < s; k++) begin
        if (subs[k].is_cmd && subs[k].cmd.op == MEL_CMD_MIGRATE && ctx_of(
                k
            ) == ctx_of(
                s
            ) && sub_entry[k] >= 0 && !sub_done[k] &&
                (copy_reads_open[k] != 0 || job_writes[sub_entry[k]] != 0))
          fail($sformatf("update of submission %0d while migration %0d still copies", s, k));
      end
      sub_ctxu[s] = 1;
      if (sub_ahead_answered[s] && !sub_ahead_ok[s])
        fail($sformatf("table update of submission %0d after its write-ahead failed", s));
      if (ctxu.op != MEL_CTXU_AHEAD && sub_ahead_sent[s] && !sub_ahead_answered[s])
        fail($sformatf("table update of submission %0d with its write-ahead open", s));
      unique case (ctxu.op)
        MEL_CTXU_COMMIT:
        if (c >= 0) begin
          logic [31:0] mask;
          mask = heads_of(int'(subs[s].desc.head0), int'(subs[s].desc.head_count));
          if (ctxu.head_mask != mask) fail("commit head mask");
          if (ctxu.tokens != subs[s].desc.tokens) fail("commit tokens");
          if (sub_spilled[s] != mask) fail("commit before every head spilled");
          if (job_wr_busy[ctxu.job]) fail("commit with writes outstanding");
          if (subs[s].need_ahead && !subs[s].may_abort && !sub_ahead_ok[s])
            fail($sformatf("commit of submission %0d without its write-ahead", s));
          table_ctx[c] = commit_applied(table_ctx[c], mask, int'(ctxu.tokens));
          table_ctx[c].host_tag = ctxu.host_tag;
          table_ctx[c].commit_count++;
          sub_committed[s] = 1;
        end
        MEL_CTXU_AHEAD: begin
          logic [31:0] mask;
          mask = heads_of(int'(subs[s].desc.head0), int'(subs[s].desc.head_count));
          if (subs[s].is_cmd) fail("write-ahead of a command");
          if (sub_ahead_sent[s]) fail($sformatf("second write-ahead of submission %0d", s));
          if (!subs[s].may_abort && !subs[s].need_ahead)
            fail($sformatf("write-ahead of submission %0d, which needs none", s));
          if (ctxu.head_mask != mask || ctxu.tokens != subs[s].desc.tokens)
            fail("write-ahead head mask or tokens");
          sub_ahead_sent[s] = 1;
          if (c >= 0 && !subs[s].ahead_err)
            table_ctx[c] = ahead_applied(table_ctx[c], mask, int'(ctxu.tokens));
          if (c >= 0 && subs[s].ahead_err) table_ctx[c].state = MEL_CTX_FAULTED;
        end
        MEL_CTXU_ROLLBACK:
        if (c >= 0) begin
          logic [31:0] mask;
          mask = heads_of(int'(subs[s].cmd.head0), int'(subs[s].cmd.head_count));
          if (!subs[s].is_cmd || subs[s].cmd.op != MEL_CMD_ROLLBACK) fail("rollback of no ROLLBACK");
          if (!rollback_ok(table_ctx[c], subs[s].cmd))
            fail($sformatf("rollback of submission %0d outside its range", s));
          if (ctxu.head_mask != mask || ctxu.positions != subs[s].cmd.positions ||
              ctxu.host_tag != subs[s].cmd.tag)
            fail("rollback head mask, positions or tag");
          table_ctx[c] = rollback_applied(table_ctx[c], mask, int'(ctxu.positions));
          table_ctx[c].host_tag = ctxu.host_tag;
        end
        MEL_CTXU_FAULT:
        if (c >= 0) begin
          table_ctx[c].state = MEL_CTX_FAULTED;
          table_ctx[c].fault_code = ctxu.fault_code;
        end
        MEL_CTXU_WRITE:
        if (c >= 0) begin
          if (subs[s].is_cmd && subs[s].cmd.op == MEL_CMD_MIGRATE) begin
            mel_ctx_fields_t want;
            want = migrated(subs[s].start, subs[s].cmd);
            if (ctxu.fields != want) fail($sformatf("migration %0d writes other fields", s));
            for (int h = 0; h < 32; h++) begin
              int want_beats;
              want_beats = !subs[s].copy_mask[h] ? 0 :
                  (copy_depth(s, h) + 1) * (subs[s].start.dim128 ? 1024 + 8 : 256 + 4);
              if (copy_beats[s][h] != want_beats)
                fail($sformatf(
                     "migration %0d written with %0d beats of head %0d copied, expected %0d",
                     s,
                     copy_beats[s][h],
                     h,
                     want_beats
                     ));
            end
            if (job_wr_busy[ctxu.job] || job_writes[ctxu.job] != 0 || copy_reads_open[s] != 0)
              fail("migration written with copies outstanding");
            if (subs[s].exp_code != MEL_ERR_OK) fail("migration written after a copy failed");
          end
          if (subs[s].is_cmd && subs[s].cmd.op == MEL_CMD_RESET &&
              (ctxu.fields.host_tag != subs[s].cmd.tag || ctxu.fields.commit_count != 0 ||
               ctxu.fields.fresh != '1 || ctxu.fields.cur != 0 || ctxu.fields.run != 0 ||
               (subs[s].cmd.new_areas && (ctxu.fields.ring != subs[s].cmd.ring ||
                                          ctxu.fields.area_a != subs[s].cmd.area_a ||
                                          ctxu.fields.area_b != subs[s].cmd.area_b))))
            fail($sformatf(
                 "RESET %0d writes tag %h count %0d",
                 s,
                 ctxu.fields.host_tag,
                 ctxu.fields.commit_count
                 ));
          table_ctx[c] = ctxu.fields;
        end
        default: ;
      endcase
      if (ctxu.op == MEL_CTXU_AHEAD) begin
        post(EvCtxuRsp, lat(ahead_lat), int'(ctxu.job), subs[s].ahead_err, 1);
      end else begin
        post(EvCtxuRsp, lat(8), int'(ctxu.job), 0, 0);
      end
    end
    ctxu_ready <= chance(rate_ready);

    // completion records
    if (rec_valid && rec_ready) begin
      int s;
      s = entry_sub[rec.job];
      if (s < 0 || sub_recorded[s]) fail($sformatf("record for entry %0d unexpected", rec.job));
      else begin
        int older;
        older = record_passes(s, rec.code);
        if (older >= 0) fail($sformatf("record of submission %0d ahead of %0d", s, older));
        sub_recorded[s] = 1;
        sub_code[s] = rec.code;
        rec_cycle[s] = cycle;
        if (!sub_retired[s]) sub_retired[s] = 1;
        if (rec.code != subs[s].exp_code &&
            !(subs[s].may_abort && rec.code == MEL_ERR_ABORTED)) begin
          fail($sformatf(
               "submission %0d code %s, expected %s", s, rec.code.name(), subs[s].exp_code.name()));
        end
        if (rec.code == MEL_ERR_ABORTED && sub_committed[s]) fail("aborted job committed");
        if (is_migration(s) && rec.code == MEL_ERR_OK && !sub_ctxu[s])
          fail($sformatf("migration %0d completed without its table write", s));
        if (is_migration(s) && rec.code != MEL_ERR_OK && sub_ctxu[s])
          fail($sformatf("migration %0d wrote the table and completed with %s", s, rec.code.name()
               ));
        if (is_migration(s) && (copy_reads_open[s] != 0 || job_writes[rec.job] != 0))
          fail($sformatf("migration %0d completed with copies outstanding", s));
        if (rec.cq != 2'(subs[s].cq)) fail("record cq");
        if (is_posted(s) ? rec.sq != 0 || rec.sq_index != 0 :
            rec.sq != 2'(subs[s].sq) || rec.sq_index != MEL_RING_W'(subs[s].sq_index))
          fail("record ring or ring index");
        if (subs[s].desc_err) begin
          if (rec.host_tag != 0 || rec.ctx != 0 || rec.kind != MEL_REC_JOB)
            fail("record of a failed descriptor read carries fields");
        end else if (subs[s].is_cmd) begin
          if (rec.host_tag != subs[s].cmd.tag) fail("command record tag");
          if (rec.ctx != subs[s].cmd.ctx) fail("command record context");
          if (rec.kind != (subs[s].cmd.op == MEL_CMD_INVALIDATE ? MEL_REC_FENCE : MEL_REC_CMD))
            fail("command record kind");
        end else if (rec.host_tag != subs[s].desc.host_tag || rec.kind != MEL_REC_JOB) begin
          fail("job record tag or kind");
        end
        if (sub_ahead_sent[s] && !sub_ahead_answered[s])
          fail($sformatf("record of submission %0d with its write-ahead open", s));
        if (subs[s].need_ahead && !subs[s].may_abort && rec.code == MEL_ERR_OK && !sub_ahead_ok[s])
          fail($sformatf("submission %0d completed without its write-ahead", s));
        post(EvRecDone, lat(rec_lat), int'(rec.job), 0, 0);
      end
    end
    rec_ready <= chance(rate_ready) && (rec_rate >= 100 || chance(rec_rate));

    // head tasks
    if (page_setup_valid) begin
      int p;
      p = int'(page_setup.page);
      if (page_used[p]) fail($sformatf("page %0d set up while in use", p));
      if (page_rd_busy[p]) fail($sformatf("page %0d set up with reads outstanding", p));
      page_used[p] = 1;
      page_task[p] = 0;
      page_fill_err[p] = 0;
      page_sub[p] = -1;
      page_clear[p] = page_setup.clear;
      page_dim[p] = page_setup.dim128;
      page_passes[p] = 0;
      page_done_passes[p] = 0;
      page_done_norm[p] = 0;
      page_sdone[p] = 0;
      page_ndone[p] = 0;
      page_spills[p] = 0;
      page_aborted[p] = 0;
      page_spilled[p] = 0;
      page_fill_req[p] = 0;
      page_fill_done[p] = 0;
      page_last_start[p] = 0;
    end
    if (task_valid && task_ready) begin
      int p;
      int s;
      int h;
      logic [63:0] off;
      p   = int'(task_cmd.page);
      s   = entry_sub[task_cmd.job];
      h   = int'(task_cmd.head);
      off = 64'(h - int'(subs[s].desc.head0)) * 64'(subs[s].desc.head_stride);
      if (!page_used[p]) fail("task for a page never set up");
      if (subs[s].is_cmd) fail("head task for a command");
      page_task[p] = 1;
      page_sub[p] = s;
      page_head[p] = h;
      page_tokens[p] = int'(task_cmd.tokens);
      page_token_busy[p] = int'($urandom % 6);
      if (!sub_started[s]) begin
        sub_started[s] = 1;
        if (!older_same_ctx_retired(s))
          fail($sformatf("submission %0d started before an older one of its context retired", s));
      end
      for (int q = 0; q < NumPages; q++) begin
        if (q != p && page_used[q] && page_task[q] && page_sub[q] != s && ctx_of(
                page_sub[q]
            ) == ctx_of(
                s
            ))
          fail("two entries of one context hold pages");
      end
      if (h < int'(subs[s].desc.head0) || h >= int'(subs[s].desc.head0 + subs[s].desc.head_count))
        fail("task head out of range");
      if (page_clear[p] != subs[s].start.fresh[h]) fail($sformatf("page clear for head %0d", h));
      if (page_dim[p] != subs[s].dim128) fail("page dimension");
      if (task_cmd.tokens != subs[s].desc.tokens) fail("task tokens");
      check_task_inputs(s, h);
      if (slot_gating[subs[s].desc.slot] == MEL_GATE_SCALAR) begin
        if (task_cmd.g_addr != subs[s].desc.g_addr +
            64'(h - int'(subs[s].desc.head0)) * 64'(subs[s].desc.tokens) * 2)
          fail("scalar gate address");
      end else if (task_cmd.g_addr != subs[s].desc.g_addr + off) fail("gate address");
      if (task_cmd.buf_idx != slot_buf(int'(subs[s].desc.slot))) fail("task profile buffer");
      if (task_cmd.g_token_stride != subs[s].desc.token_stride) fail("task gate token stride");
    end
    task_ready <= chance(rate_ready);

    for (int p = 0; p < 16; p++) begin
      if (page_abort[p]) begin
        if (!page_used[p] || !page_task[p]) fail("abort of a page without a task");
        page_aborted[p] = 1;
        page_token_busy[p] = int'($urandom % 3);
      end
    end

    // copies
    if (copy_rd_req_valid && copy_rd_req_ready) copy_read_accept();
    if (copy_wr_req_valid && copy_wr_req_ready) copy_write_accept();
    if (copy_wr_data_valid && copy_wr_data_ready) copy_data_accept();
    copy_wr_req_ready  <= chance(copy_wr_rate);
    copy_wr_data_ready <= copy_wr_q.size() > 0 && chance(copy_wr_rate);

    // fills
    if (fill_req_valid && fill_req_ready) begin
      int s;
      int h;
      int p;
      if (rd_load_model) begin
        rd_free_at = (rd_free_at > cycle ? rd_free_at : cycle) + 64'(fill_req.beats);
        fill_beats_since_copy += int'(fill_req.beats);
      end
      s = entry_sub[fill_req.job];
      p = int'(fill_req.dst_idx);
      if (fill_req.dst == MEL_RD_STATE) begin
        h = head_of_addr(s, fill_req.addr, 0, 64'h1_0000);
        if (h < 0 || sub_fills_state[s][h]) fail($sformatf("state fill address %h", fill_req.addr));
        else sub_fills_state[s][h] = 1;
        if (fill_req.beats != (subs[s].dim128 ? 1024 : 256)) fail("state fill beats");
      end else if (fill_req.dst == MEL_RD_ZNORM) begin
        h = head_of_addr(s, fill_req.addr, MEL_NORM_OFFSET, 64'd512);
        if (h < 0 || sub_fills_z[s][h]) fail($sformatf("z fill address %h", fill_req.addr));
        else sub_fills_z[s][h] = 1;
        if (fill_req.beats != (subs[s].dim128 ? 8 : 4)) fail("z fill beats");
      end else begin
        h = -1;
        fail("fill destination");
      end
      if (!page_used[p]) fail("fill into a free page");
      if (h >= 0 && subs[s].start.fresh[h]) fail("fill of a fresh head");
      if (subs[s].is_cmd) fail("fill for a command");
      page_fill_req[p]++;
      post(EvFillDone, lat(fill_lat), p, fill_req.dst == MEL_RD_STATE ? 0 : 1,
           int'(fill_req.job) + ((h >= 0 && h == subs[s].fill_err_head && fill_req.dst == MEL_RD_STATE) ? 64 : 0));
    end
    if (rd_load_model) begin
      bit channel_free;
      bit copy_turn;
      channel_free = cycle + 1 >= rd_free_at;
      copy_turn = copy_rd_req_valid && (!fill_req_valid || fill_beats_since_copy >= 7 * 64);
      fill_req_ready <= channel_free && !copy_turn;
      copy_rd_req_ready <= channel_free && copy_turn;
    end else begin
      fill_req_ready <= chance(rate_ready);
      copy_rd_req_ready <= chance(rate_ready);
    end

    // passes
    if (pass_start) begin
      int p;
      int s;
      int h;
      logic [63:0] exp_out;
      p = int'(pass.page);
      s = page_sub[p];
      if (!page_used[p] || !page_task[p] || page_aborted[p]) fail("pass on a page without a task");
      else begin
        h = page_head[p];
        exp_out = row_address(s, subs[s].desc.o_addr, slot_fp8_out[subs[s].desc.slot], h,
                              page_passes[p]);
        if (pass.out_addr != exp_out)
          fail($sformatf("pass out address %h, expected %h", pass.out_addr, exp_out));
        if (subs[s].has_ext &&
            pass.scale_addr != scale_address(s, subs[s].ext.o_scale, h, page_passes[p]))
          fail($sformatf("pass scale address %h, expected %h", pass.scale_addr,
                         scale_address(s, subs[s].ext.o_scale, h, page_passes[p])));
        if ($isunknown(pass.scale_addr)) fail("pass scale address unknown");
        fp8_passes += int'(subs[s].has_ext);
        if (pass.last != (page_passes[p] == page_tokens[p] - 1)) fail("pass last flag");
        if (pass.job != 5'(sub_entry[s])) fail("pass job");
        if (pass.dim128 != page_dim[p]) fail("pass dimension");
        if (page_passes[p] >= page_tokens[p]) fail("pass beyond the token count");
        if (!page_clear[p] && page_fill_done[p] < 2) fail("pass before the fill completed");
        page_passes[p]++;
        page_last_start[p] = cycle;
        pass_q.push_back('{cycle + 64'(lat(8)), 0, p, 0, 0});
        norm_q.push_back('{cycle + 64'(lat(20)), 0, p, 0, 0});
        array_free_at = cycle + (page_dim[p] ? 64 : 16);
        array_busy += page_dim[p] ? 64 : 16;
      end
    end
    array_pass_ready <= cycle + 1 >= array_free_at && chance(95);
    norm_pass_ready  <= chance(90);
    for (int p = 0; p < 16; p++) begin
      page_hold[p] <= page_last_start[p] != 0 && cycle + 1 < page_last_start[p] + ArrayHold;
      opnd_ready[p] <= page_used[p] && page_task[p] && !page_aborted[p] &&
          page_passes[p] < page_tokens[p] && chance(
          80
      );
    end
    pass_done_valid <= 1'b0;
    if (pass_q.size() > 0 && pass_q[0].due <= cycle) begin
      pass_done_valid <= 1'b1;
      pass_done_page  <= 4'(pass_q[0].a);
      page_done_passes[pass_q[0].a]++;
      void'(pass_q.pop_front());
    end
    norm_done_valid <= 1'b0;
    if (norm_q.size() > 0 && norm_q[0].due <= cycle) begin
      int p;
      p = norm_q[0].a;
      norm_done_valid <= 1'b1;
      norm_done_page  <= 4'(p);
      page_done_norm[p]++;
      job_writes[sub_entry[page_sub[p]]]++;
      post(EvWriteB, lat(15), sub_entry[page_sub[p]], 0, 0);
      if (slot_fp8_out[subs[page_sub[p]].desc.slot]) begin
        job_writes[sub_entry[page_sub[p]]]++;
        post(EvWriteB, lat(25), sub_entry[page_sub[p]], 0, 0);
      end
      void'(norm_q.pop_front());
    end

    // spill
    if (spill_valid) begin
      int p;
      int s;
      int h;
      logic [63:0] area;
      p = int'(spill.page);
      s = page_sub[p];
      h = page_head[p];
      if (!page_used[p] || !page_task[p]) fail("spill of an idle page");
      else begin
        mel_ctx_fields_t f;
        int r;
        int t;
        int w;
        int i;
        f = subs[s].start;
        r = areas_of(f.ring);
        t = page_tokens[p];
        w = writes_of(f.ring, t);
        // the states after the last W-1 tokens go to the areas ahead of the final one
        if (spill.snapshot === 1'b1) begin
          i = page_done_passes[p] - (t - w);
          if (i < 1 || i >= w)
            fail($sformatf("snapshot spill after pass %0d of %0d", page_done_passes[p], t));
          if (page_passes[p] != page_done_passes[p] || page_done_norm[p] != page_done_passes[p])
            fail("snapshot spill with a pass in flight");
        end else begin
          i = w;
          if (page_done_passes[p] != t || page_done_norm[p] != t)
            fail("spill before the last pass finished");
        end
        area = area_base(f, wrap(int'(f.cur[h]) + i, r));
        if (spill.state_addr != area + 64'(h) * 64'h1_0000) fail("spill state address");
        if (spill.z_addr != area + MEL_NORM_OFFSET + 64'(h) * 512) fail("spill z address");
        if (spill.job != 5'(sub_entry[s])) fail("spill job");
        // every spill of a job waits for its write-ahead, those into the run first of all
        if (!f.fresh[h] && r - i <= int'(f.run[h]) && !sub_ahead_ok[s])
          fail($sformatf("spill of submission %0d into the run of head %0d before the write-ahead",
                         s, h));
        if (subs[s].need_ahead && !sub_ahead_ok[s])
          fail($sformatf("spill of submission %0d before its write-ahead returned OKAY", s));
        page_spills[p]++;
        if (spill.snapshot !== 1'b1) page_spilled[p] = 1;
        post(EvSbufDone, lat(spill_lat), p, 0, 0);
        post(EvNormSpillDone, lat(6), p, 0, 0);
        job_writes[sub_entry[s]] += 2;
      end
    end
    sbuf_spill_ready <= chance(85);
    norm_spill_ready <= chance(90);

    // timed responses, at most one per bus and cycle
    beat_sent  = 0;
    done_sent  = 0;
    lrsp_sent  = 0;
    ursp_sent  = 0;
    rdone_sent = 0;
    sdone_sent = 0;
    ndone_sent = 0;
    rd_beat_valid <= 1'b0;
    rd_done_valid <= 1'b0;
    ctx_lookup_rsp_valid <= 1'b0;
    ctxu_rsp_valid <= 1'b0;
    rec_done_valid <= 1'b0;
    sbuf_spill_done_valid <= 1'b0;
    norm_spill_done_valid <= 1'b0;
    // with copy_reorder the open copy reads interleave their beats, as reads of different
    // AXI IDs may, and a completion can come with the last beat
    begin
      int k;
      k = -1;
      foreach (copy_rd_q[i]) begin
        if (copy_rd_q[i].due <= cycle && (k < 0 || (copy_reorder && chance(50)))) k = i;
        if (!copy_reorder) break;
      end
      if (k >= 0) begin
        mel_rd_beat_t b;
        copy_rd_t r;
        r = copy_rd_q[k];
        b = '0;
        b.dst = MEL_RD_COPY;
        b.dst_idx = 6'(r.half);
        b.dst_off = 10'(r.sent);
        b.err = r.err;
        b.data = pattern(r.addr + 64'(r.sent) * 64);
        rd_beat <= b;
        rd_beat_valid <= 1'b1;
        beat_sent = 1;
        if (k > 0) copy_beats_reordered++;
        copy_rd_q[k].sent++;
        if (copy_rd_q[k].sent == r.beats) begin
          if (copy_reorder && chance(50)) begin
            copy_done_now(r.half, r.job, r.sub, r.err);
            copy_dones_with_beat++;
            done_sent = 1;
          end else begin
            post(EvCopyDone, 1 + int'($urandom % 3), r.half, r.job, r.sub + (r.err ? 10000 : 0));
          end
          copy_rd_q.delete(k);
        end
      end
    end

    foreach (events[i]) begin
      event_t e;
      bit taken;
      e = events[i];
      taken = 0;
      if (e.due <= cycle) begin
        unique case (e.kind)
          EvDescBeat:
          if (!beat_sent) begin
            mel_rd_beat_t b;
            b = '0;
            b.dst = MEL_RD_DESC;
            b.dst_idx = 6'(e.a);
            b.err = subs[e.b].desc_err;
            b.data = subs[e.b].desc;
            rd_beat <= b;
            rd_beat_valid <= 1'b1;
            beat_sent = 1;
            taken = 1;
            post(EvDescDone, 1 + int'($urandom % 3), e.a, e.b, 0);
          end
          EvExtBeat:
          if (!beat_sent) begin
            mel_rd_beat_t b;
            b = '0;
            b.dst = MEL_RD_DESC;
            b.dst_idx = 6'(e.a);
            b.dst_off = MEL_DSTOFF_W'(1);
            b.data = subs[e.b].has_ext ? subs[e.b].ext : ext_slot(e.b);
            rd_beat <= b;
            rd_beat_valid <= 1'b1;
            beat_sent = 1;
            taken = 1;
            sub_ext_sent[e.b] = 1;
            post(EvExtDone, 1 + int'($urandom % 3), e.a, e.b, 0);
          end
          EvExtDone:
          if (!done_sent) begin
            mel_rd_done_t d;
            d = '0;
            d.dst = MEL_RD_DESC;
            d.dst_idx = 6'(e.a);
            d.dst_off = MEL_DSTOFF_W'(1);
            d.job = 5'(e.a);
            rd_done <= d;
            rd_done_valid <= 1'b1;
            done_sent = 1;
            taken = 1;
          end
          EvDescDone, EvFillDone:
          if (!done_sent) begin
            mel_rd_done_t d;
            d = '0;
            if (e.kind == EvDescDone) begin
              d.dst = MEL_RD_DESC;
              d.dst_idx = 6'(e.a);
              d.job = 5'(e.a);
              d.err = subs[e.b].desc_err;
              if (d.err) sq_halted[subs[e.b].sq] <= 1'b1;
            end else begin
              d.dst = e.b == 0 ? MEL_RD_STATE : MEL_RD_ZNORM;
              d.dst_idx = 6'(e.a);
              d.job = 5'(e.c % 64);
              d.err = e.c >= 64;
              page_fill_done[e.a]++;
              if (d.err) begin
                set_failed(e.c % 64, MEL_ERR_STATE_READ);
                page_fill_err[e.a] = 1;
              end
            end
            rd_done <= d;
            rd_done_valid <= 1'b1;
            done_sent = 1;
            taken = 1;
          end
          EvCopyDone:
          if (!done_sent) begin
            copy_done_now(e.a, e.b, e.c % 10000, e.c >= 10000);
            done_sent = 1;
            taken = 1;
          end
          EvLookupRsp:
          if (!lrsp_sent) begin
            ctx_lookup_rsp.job   <= 5'(e.a);
            ctx_lookup_rsp.cslot <= 6'(e.b);
            ctx_lookup_rsp.err   <= 1'b0;
            ctx_lookup_rsp_valid <= 1'b1;
            lrsp_sent = 1;
            taken = 1;
          end
          EvCtxuRsp:
          if (!ursp_sent) begin
            int k;
            k = entry_sub[e.a];
            ctxu_rsp.job   <= 5'(e.a);
            ctxu_rsp.err   <= e.b != 0;
            ctxu_rsp_valid <= 1'b1;
            if (e.c == 1) begin
              for (int p = 0; p < 16; p++) begin
                if (page_used[p] && page_task[p] && page_sub[p] == k && page_spills[p] == 0 &&
                    page_done_passes[p] > page_tokens[p] -
                    writes_of(subs[k].start.ring, page_tokens[p])) begin
                  ahead_spills_held++;
                  break;
                end
              end
              sub_ahead_answered[k] = 1;
              sub_ahead_ok[k] = e.b == 0;
              // the error unit takes the failed table write as the job's first error
              if (e.b != 0) set_failed(e.a, MEL_ERR_TABLE_WRITE);
            end else begin
              sub_retired[k] = 1;
            end
            ursp_sent = 1;
            taken = 1;
          end
          EvRecDone:
          if (!rdone_sent) begin
            rec_done.job <= 5'(e.a);
            rec_done.cq <= 2'(subs[entry_sub[e.a]].cq);
            rec_done.err <= 1'b0;
            rec_done.dropped <= 1'b0;
            rec_done_valid <= 1'b1;
            sub_done[entry_sub[e.a]] = 1;
            entry_sub[e.a] = -1;
            rdone_sent = 1;
            taken = 1;
          end
          EvSbufDone:
          if (!sdone_sent) begin
            sbuf_spill_done_valid <= 1'b1;
            sbuf_spill_done_page  <= 4'(e.a);
            page_sdone[e.a]++;
            post(EvWriteB, lat(15), sub_entry[page_sub[e.a]], 0, 0);
            sdone_sent = 1;
            taken = 1;
          end
          EvNormSpillDone:
          if (!ndone_sent) begin
            norm_spill_done_valid <= 1'b1;
            norm_spill_done_page  <= 4'(e.a);
            page_ndone[e.a]++;
            post(EvWriteB, lat(10), sub_entry[page_sub[e.a]],
                 !page_spilled[e.a] && subs[page_sub[e.a]].snapshot_err, 0);
            ndone_sent = 1;
            taken = 1;
          end
          EvWriteB: begin
            if (job_writes[e.a] == 0) fail("write response with no write");
            else job_writes[e.a]--;
            if (e.b == 1 || (e.b == 0 && entry_sub[e.a] >= 0 && subs[entry_sub[e.a]].wr_err &&
                             !subs[entry_sub[e.a]].is_cmd)) begin
              if (!job_failed[e.a] && snapshot_open(e.a)) snapshot_stops++;
              set_failed(e.a, MEL_ERR_STATE_WRITE);
            end
            taken = 1;
          end
          default: taken = 1;
        endcase
      end
      if (!taken) keep.push_back(e);
    end
    events = keep;
    foreach (posted[i]) events.push_back(posted[i]);
    posted.delete();

    ctx_read_answer();

    // spill writes count until both spill halves are done and their responses return
    for (int j = 0; j < 32; j++) begin
      job_wr_busy[j] <= job_writes[j] != 0;
    end

    // page release as seen from outside
    for (int p = 0; p < 16; p++) begin
      if (page_token_busy[p] > 0) page_token_busy[p]--;
      page_rd_busy[p] <= page_token_busy[p] > 0 || page_fill_req[p] != page_fill_done[p];
      if (page_used[p] && page_task[p]) begin
        bit normal_end;
        bit abort_end;
        normal_end = page_spilled[p] && page_sdone[p] == page_spills[p] &&
            page_ndone[p] == page_spills[p];
        abort_end = page_aborted[p] && page_done_passes[p] == page_passes[p] &&
            page_done_norm[p] == page_passes[p] && page_sdone[p] == page_spills[p] &&
            page_ndone[p] == page_spills[p] && page_fill_req[p] == page_fill_done[p];
        if ((normal_end || abort_end) && page_token_busy[p] == 0) begin
          if (normal_end) sub_spilled[page_sub[p]][page_head[p]] = 1;
          page_used[p] = 0;
        end
      end
    end
  endtask

  // tests
  function automatic void setup_contexts();
    for (int c = 0; c < NumCtx; c++) begin
      ref_ctx[c] = '0;
      ref_ctx[c].area_a = 64'h10_0000_0000 + 64'(c) * 64'h100_0000;
      ref_ctx[c].area_b = 64'h20_0000_0000 + 64'(c) * 64'h100_0000;
      // heads 4 and up of area A, 1 and up of area B and every z block above the boundary
      if (addr_carry) begin
        ref_ctx[c].area_a = 64'h10_0000_0000 + 64'(c) * 64'h1_0000_0000 - 64'h4_0000;
        ref_ctx[c].area_b = 64'h20_0000_0000 + 64'(c) * 64'h1_0000_0000 - 64'h1_0000;
      end
      // Each draw goes to a local first. Verilator calls $urandom once for each word of a field
      // that straddles two words, which can leave the field out of range.
      for (int h = 0; h < 32; h++) begin
        logic [3:0] area;
        area = 4'($urandom % 2);
        ref_ctx[c].cur[h] = area;
      end
      ref_ctx[c].fresh = c >= 8 ? '0 : c % 3 == 0 ? '1 : $urandom;
      ref_ctx[c].state = MEL_CTX_ACTIVE;
      ref_ctx[c].head_count = 32;
      ref_ctx[c].dim128 = c % 2 == 0;
      table_ctx[c] = ref_ctx[c];
      ref_unknown[c] = 0;
    end
    for (int s = 0; s < MEL_NUM_SLOTS; s++) begin
      slot_committed[s] = s != 7;
      slot_dim128[s] = s % 2 == 0;
      slot_gating[s] = mel_gate_e'(s % 3);
      slot_fp8_in[s] = 0;
      slot_fp8_out[s] = 0;
    end
  endfunction

  function automatic void sync_table();
    for (int c = 0; c < NumCtx; c++) table_ctx[c] = ref_ctx[c];
  endfunction

  // a ring of the given size at a base of its own, every head with a random current area
  function automatic void make_ring(int c, int ring, int heads, int run_max, logic [31:0] fresh);
    ref_ctx[c].ring = 4'(ring);
    ref_ctx[c].area_a = 64'h80_0000_0000 + 64'(c) * 64'h1_0000_0000;
    ref_ctx[c].area_b = 64'h40_0000;
    ref_ctx[c].head_count = 6'(heads);
    ref_ctx[c].fresh = fresh;
    for (int h = 0; h < 32; h++) begin
      logic [3:0] area;
      logic [3:0] run;
      area = ring < 3 ? 4'd0 : 4'($urandom % ring);
      run  = fresh[h] || ring < 3 ? 4'd0 : 4'($urandom % (run_max + 1));
      ref_ctx[c].cur[h] = area;
      ref_ctx[c].run[h] = run;
    end
  endfunction

  // a ring command whose descriptor sets reserved bits
  function automatic void add_bad_desc(int ctx, int sq, int bit_index);
    int s;
    s = add_ring_cmd(MEL_CMD_SUSPEND, ctx, sq);
    subs[s].rsvd_bits[bit_index] = 1'b1;
  endfunction

  // reserved bits of a command descriptor, one of every field
  int reserved_bits[$] = '{16, 38, 39, 42, 43, 53, 54, 55, 60, 63, 100, 103, 105, 127, 128, 139, 192,
                           203, 256, 511};
  int bad_rings[$] = '{1, 2, 11, 15};
  int bad_positions[$] = '{0, 9, 15};

  function automatic void build_test();
    int s;
    bit job_since_reset  [NumCtx];
    bit moved_after_job  [NumCtx];
    bit moved_since_reset[NumCtx];
    for (int c = 0; c < NumCtx; c++) begin
      job_since_reset[c]   = 0;
      moved_after_job[c]   = 0;
      moved_since_reset[c] = 0;
    end
    if (test_name == "decode") begin
      void'(add_job(0, 0, 0, 0, 1, 1));
    end else if (test_name == "prefill") begin
      rate_ready = 95;
      fill_lat   = 1200;
      spill_lat  = 1100;
      watchdog   = 2000000;
      for (int c = 0; c < 8; c++) void'(add_job(c % 4, c * 2, 0, 0, 8, 64));
    end else if (test_name == "multi") begin
      rate_ready = 70;
      for (int i = 0; i < 60; i++) begin
        int c;
        c = int'($urandom % 6);
        void'(add_job(
            int'($urandom % 4),
            c,
            (c % 2 == 0) ? 0 : 1,
            int'($urandom % 4),
            1 + int'($urandom % 4),
            1 + int'($urandom % 5)
        ));
      end
    end else if (test_name == "pairs") begin
      // pairs among plain jobs, admitted only after their extension has landed
      for (int i = 0; i < 24; i++) begin
        s = add_job(i % 4, 2 + i % 5, i % 3 == 2 ? 1 : 0, 0, 1 + i % 3, 2 + i % 4);
        if (i % 3 != 1) subs[s].desc.ext = 1'b1;
        if (i == 7) subs[s].desc.ctx = 16'd6000;
        if (i == 11) subs[s].desc.tokens = 13'd0;
        if (i == 13) subs[s].desc.slot = 3'd6;
      end
    end else if (test_name == "errors") begin
      rate_ready = 80;
      s = add_job(0, 0, 0, 0, 2, 3);
      s = add_job(1, 2, 0, 0, 2, 3);
      subs[s].desc.rsvd3 = 1;
      s = add_job(1, 2, 0, 30, 4, 3);
      s = add_job(2, 4, 0, 0, 2, 0);
      s = add_job(2, 4, 0, 0, 2, 3);
      subs[s].desc.q_addr[3] = 1'b1;
      s = add_job(3, 6, 7, 0, 2, 3);
      s = add_job(3, 6, 1, 0, 2, 3);
      s = add_job(0, 8, 0, 0, 2, 3);
      subs[s].fill_err_head = 1;
      s = add_job(0, 8, 0, 0, 2, 3);
      s = add_job(1, 10, 0, 0, 2, 2);
      subs[s].wr_err = 1;
      s = add_job(1, 10, 0, 0, 2, 2);
      s = add_job(2, 12, 0, 0, 1, 1);
      subs[s].desc_err = 1;
      s = add_job(2, 12, 0, 0, 1, 1);
      s = add_job(3, 5000, 0, 0, 1, 1);
      s = add_job(3, 14, 0, 0, 1, 1);
    end else if (test_name == "reset") begin
      rate_ready = 70;
      for (int i = 0; i < 40; i++) begin
        int c;
        c = int'($urandom % 6);
        void'(add_job(
            int'($urandom % 4),
            c,
            (c % 2 == 0) ? 0 : 1,
            0,
            1 + int'($urandom % 6),
            1 + int'($urandom % 30)
        ));
      end
    end else if (test_name == "cmds") begin
      rate_ready = 80;
      void'(add_job(0, 0, 0, 0, 4, 20));
      void'(add_cmd(MEL_CMD_SUSPEND, 0, 1));
      void'(add_job(0, 0, 0, 0, 2, 2));
      void'(add_cmd(MEL_CMD_RESUME, 0, 1));
      void'(add_job(0, 0, 0, 0, 2, 2));
      void'(add_job(1, 2, 0, 0, 8, 200));
      s = add_cmd(MEL_CMD_RESET, 2, 2);
      subs[s].cmd.head_count = 16;
      void'(add_job(1, 2, 0, 0, 2, 2));
      void'(add_job(1, 2, 0, 8, 16, 2));
      void'(add_job(2, 4, 0, 0, 4, 100));
      void'(add_job(2, 4, 0, 0, 1, 1));
      void'(add_cmd(MEL_CMD_DELETE, 4, 3));
      void'(add_job(2, 4, 0, 0, 1, 1));
      void'(add_cmd(MEL_CMD_INVALIDATE, 0, 0));
      s = add_cmd(MEL_CMD_INVALIDATE, 0, 0);
      subs[s].cmd.all = 1;
      void'(add_cmd(MEL_CMD_MIGRATE, 6, 0));
      void'(add_job(3, 6, 0, 0, 2, 2));
    end else if (test_name == "cmd_errors") begin
      rate_ready = 80;
      ref_ctx[15].head_count = 3;
      sync_table();
      // commands refused at admission
      void'(add_cmd(MEL_CMD_NOP, 0, 0));
      void'(add_cmd(mel_cmd_op_e'(4'd9), 2, 1));
      s = add_cmd(MEL_CMD_RESET, 2, 1);
      subs[s].cmd.head_count = 0;
      s = add_cmd(MEL_CMD_RESET, 4, 2);
      subs[s].cmd.head_count = 33;
      void'(add_cmd(MEL_CMD_SUSPEND, 5000, 3));
      void'(add_cmd(MEL_CMD_INVALIDATE, 4096, 3));
      s = add_cmd(MEL_CMD_INVALIDATE, 5000, 3);
      subs[s].cmd.all = 1;
      // a faulted context, then commands that its state refuses or allows
      s = add_job(0, 10, 0, 0, 2, 3);
      subs[s].fill_err_head = 1;
      void'(add_cmd(MEL_CMD_SUSPEND, 10, 0));
      void'(add_job(0, 10, 0, 0, 1, 1));
      void'(add_cmd(MEL_CMD_RESUME, 10, 0));
      void'(add_cmd(MEL_CMD_RESUME, 10, 0));
      void'(add_job(0, 10, 0, 0, 1, 1));
      // a suspended context suspended again
      void'(add_cmd(MEL_CMD_SUSPEND, 12, 1));
      void'(add_cmd(MEL_CMD_SUSPEND, 12, 1));
      void'(add_cmd(MEL_CMD_RESUME, 12, 1));
      void'(add_job(1, 12, 0, 0, 2, 2));
      // jobs refused at admission or at start
      void'(add_job(2, 4, 0, 0, 2, 4097));
      void'(add_job(2, 4, 1, 0, 2, 2));
      void'(add_job(3, 15, 1, 1, 3, 2));
      void'(add_job(3, 15, 1, 0, 3, 2));
    end else if (test_name == "migrate") begin
      rate_ready = 80;
      ref_ctx[8].fresh = 32'h0000_00f0;
      ref_ctx[9].fresh = 32'haaaa_aaaa;
      ref_ctx[15].head_count = 3;
      sync_table();
      // a RESET behind a migration may abort it, so it brings its own areas
      void'(add_cmd(MEL_CMD_INVALIDATE, 14, 3));
      void'(add_migrate(14, 3));
      s = add_cmd(MEL_CMD_RESET, 14, 3);
      subs[s].cmd.head_count = 8;
      subs[s].cmd.dim128 = 1'b0;
      subs[s].cmd.new_areas = 1'b1;
      subs[s].cmd.area_a = 64'h70_0000_0000;
      subs[s].cmd.area_b = 64'h71_0000_0000;
      void'(add_job(1, 14, 1, 0, 8, 2));
      // copies of d = 128 and d = 64 heads, then jobs that read the new areas
      void'(add_job(0, 8, 0, 0, 4, 6));
      void'(add_migrate(8, 1));
      void'(add_job(0, 8, 0, 0, 4, 3));
      void'(add_job(0, 8, 0, 28, 4, 2));
      void'(add_migrate(9, 2));
      void'(add_job(1, 9, 1, 2, 3, 4));
      // every head fresh, so nothing to copy
      void'(add_migrate(0, 0));
      void'(add_job(2, 0, 0, 0, 2, 2));
      // a deleted context, and a suspended one that may still move
      void'(add_cmd(MEL_CMD_DELETE, 1, 3));
      void'(add_migrate(1, 3));
      void'(add_cmd(MEL_CMD_SUSPEND, 10, 0));
      void'(add_migrate(10, 0));
      void'(add_cmd(MEL_CMD_RESUME, 10, 0));
      void'(add_job(3, 10, 0, 0, 2, 2));
      // a read error, then a write error, each leaving the old areas
      s = add_migrate(12, 1);
      subs[s].fill_err_head = 5;
      void'(add_job(3, 12, 0, 0, 1, 1));
      void'(add_cmd(MEL_CMD_RESUME, 12, 1));
      void'(add_job(3, 12, 0, 0, 1, 1));
      s = add_migrate(13, 2);
      subs[s].wr_err = 1;
      void'(add_job(2, 13, 1, 0, 1, 1));
      void'(add_migrate(15, 0));
      void'(add_cmd(MEL_CMD_DELETE, 15, 0));
      void'(add_migrate(15, 0));
      s = add_cmd(MEL_CMD_RESET, 11, 1);
      subs[s].cmd.new_areas = 1'b1;
      subs[s].cmd.area_a = 64'h50_0000_0000;
      subs[s].cmd.area_b = 64'h60_0000_0000;
    end else if (test_name == "copy_heads") begin
      // 32 heads at d = 128 and at d = 64, each with some heads never written
      rate_ready = 85;
      ref_ctx[8].fresh = 32'h0f0f_00f1;
      ref_ctx[9].fresh = 32'h8000_0001;
      sync_table();
      void'(add_migrate(8, 0));
      void'(add_job(0, 8, 0, 0, 32, 1));
      void'(add_migrate(9, 1));
      void'(add_job(1, 9, 1, 4, 8, 2));
    end else if (test_name == "copy_read_error") begin
      rate_ready = 85;
      ref_ctx[10].head_count = 8;
      ref_ctx[10].fresh = 32'h0000_0002;
      sync_table();
      s = add_migrate(10, 0);
      subs[s].fill_err_head = 5;
      void'(add_job(0, 10, 0, 0, 8, 2));
    end else if (test_name == "copy_write_error") begin
      rate_ready = 85;
      ref_ctx[11].head_count = 6;
      sync_table();
      s = add_migrate(11, 2);
      subs[s].wr_err = 1;
      void'(add_job(2, 11, 1, 0, 6, 2));
    end else if (test_name == "copy_abort") begin
      // RESET behind a long copy lands before the commit point
      rate_ready = 85;
      abort_sub = add_migrate(8, 0);
      s = add_cmd(MEL_CMD_RESET, 8, 0);
      subs[s].cmd.head_count = 8;
      void'(add_job(0, 8, 0, 0, 8, 2));
      // RESET held back until the table write of the migration has been issued
      ref_ctx[12].head_count = 2;
      sync_table();
      commit_sub = add_migrate(12, 1);
      s = add_cmd(MEL_CMD_RESET, 12, 1);
      subs[s].cmd.head_count = 2;
      subs[s].cmd.dim128 = 1'b1;
      subs[s].gate_after = commit_sub;
      void'(add_job(1, 12, 0, 0, 2, 2));
    end else if (test_name == "copy_two") begin
      // two migrations wait at once and share the copy engine in turn
      rate_ready = 80;
      ref_ctx[8].head_count = 5;
      ref_ctx[11].head_count = 7;
      sync_table();
      void'(add_migrate(8, 0));
      void'(add_migrate(11, 1));
      void'(add_job(0, 8, 0, 0, 5, 2));
      void'(add_job(1, 11, 1, 0, 7, 2));
      void'(add_migrate(8, 2));
    end else if (test_name == "migrate_load") begin
      rate_ready = 95;
      fill_lat = 1200;
      spill_lat = 1100;
      watchdog = 2000000;
      rd_load_model = 1;
      copy_wr_rate = 50;
      ref_ctx[9].head_count = 2;
      ref_ctx[11].head_count = 2;
      sync_table();
      for (int c = 0; c < 8; c++) void'(add_job(c % 4, c * 2, 0, 0, 8, 64));
      void'(add_migrate(9, 1));
      void'(add_migrate(11, 3));
      void'(add_job(1, 9, 1, 0, 2, 1));
      void'(add_job(3, 11, 1, 0, 2, 1));
      load_jobs = 8;
    end else if (test_name == "record_order") begin
      // A slow record port keeps the record of a finished job waiting while the younger jobs of
      // its context fail their start checks behind it.
      rate_ready = 90;
      rec_rate   = 15;
      for (int c = 0; c < 4; c++) ref_ctx[c].head_count = 4;
      sync_table();
      for (int i = 0; i < 60; i++) begin
        int c;
        int flaw;
        int slot;
        c    = int'($urandom % 4);
        flaw = int'($urandom % 3);
        slot = (c % 2 == 0) == (flaw == 2) ? 1 : 0;
        void'(add_job(c, c, slot, flaw == 1 ? 2 : 0, flaw == 1 ? 4 : 1 + int'($urandom % 2), 1));
      end
    end else if (test_name == "pass_order") begin
      // several pages run at once, so that most passes are chosen among two or more pages
      rate_ready = 95;
      for (int c = 0; c < 8; c++) void'(add_job(c % 4, c, (c % 2 == 0) ? 0 : 1, 0, 4, 12));
    end else if (test_name == "migrate_mix") begin
      rate_ready = 70;
      watchdog   = 1000000;
      for (int c = 8; c < 14; c++) begin
        logic [5:0] heads;
        ref_ctx[c].fresh = $urandom & $urandom;
        heads = 6'(4 + $urandom % 29);
        ref_ctx[c].head_count = heads;
      end
      sync_table();
      for (int i = 0; i < 80; i++) begin
        int c;
        int pick;
        int heads;
        c = 8 + int'($urandom % 6);
        pick = int'($urandom % 100);
        // a RESET may or may not abort older jobs and migrations, so none of them may lie
        // between the RESET and an earlier migration
        if (pick >= 20 && pick < 23 && (moved_after_job[c] || moved_since_reset[c])) pick = 50;
        if (pick < 15) begin
          if (job_since_reset[c]) moved_after_job[c] = 1;
          moved_since_reset[c] = 1;
          s = add_migrate(c, int'($urandom % 4));
          if (chance(20)) subs[s].fill_err_head = int'($urandom % 32);
          else if (chance(15)) subs[s].wr_err = 1;
        end else if (pick < 20) begin
          void'(add_cmd(MEL_CMD_RESUME, c, int'($urandom % 4)));
        end else if (pick < 23) begin
          job_since_reset[c] = 0;
          moved_since_reset[c] = 0;
          s = add_cmd(MEL_CMD_RESET, c, int'($urandom % 4));
          heads = 1 + int'($urandom % 32);
          subs[s].cmd.head_count = 6'(heads);
          subs[s].cmd.dim128 = c % 2 == 0;
        end else begin
          job_since_reset[c] = 1;
          void'(add_job(
              int'($urandom % 4),
              c,
              (c % 2 == 0) ? 0 : 1,
              int'($urandom % 4),
              1 + int'($urandom % 4),
              1 + int'($urandom % 5)
          ));
        end
      end
    end else if (test_name == "ring_cmds") begin
      // commands of every opcode as descriptors, among posted commands and jobs
      rate_ready = 80;
      ref_ctx[15].head_count = 4;
      make_ring(13, 5, 6, 3, 32'h0000_0002);
      sync_table();
      void'(add_job(1, 2, 0, 0, 2, 3));
      void'(add_ring_cmd(MEL_CMD_SUSPEND, 2, 1));
      void'(add_job(1, 2, 0, 0, 1, 1));
      void'(add_ring_cmd(MEL_CMD_RESUME, 2, 1));
      void'(add_job(1, 2, 0, 0, 2, 2));
      void'(add_ring_cmd(MEL_CMD_INVALIDATE, 0, 0));
      s = add_ring_cmd(MEL_CMD_INVALIDATE, 0, 2);
      subs[s].cmd.all = 1;
      s = add_ring_cmd(MEL_CMD_RESET, 4, 2);
      subs[s].cmd.head_count = 8;
      void'(add_job(2, 4, 0, 0, 8, 2));
      void'(add_ring_cmd(MEL_CMD_DELETE, 6, 3));
      void'(add_job(3, 6, 0, 0, 1, 1));
      s = add_ring_cmd(MEL_CMD_MIGRATE, 8, 0);
      subs[s].cmd.area_a = 64'h31_0000_0000;
      subs[s].cmd.area_b = 64'h41_0000_0000;
      void'(add_job(0, 8, 0, 0, 4, 2));
      // an A/B context has no run, so ROLLBACK faults it
      s = add_ring_cmd(MEL_CMD_ROLLBACK, 10, 1);
      subs[s].cmd.head_count = 2;
      subs[s].cmd.positions = 1;
      void'(add_job(1, 10, 0, 0, 1, 1));
      void'(add_cmd(MEL_CMD_RESUME, 10, 1));
      void'(add_job(1, 10, 0, 0, 1, 1));
      s = add_ring_cmd(MEL_CMD_ROLLBACK, 13, 2);
      subs[s].cmd.head0 = 2;
      subs[s].cmd.head_count = 3;
      subs[s].cmd.positions = 1;
      // opcodes above 7
      for (int op = 8; op < 16; op++) void'(add_ring_cmd(mel_cmd_op_e'(op), 12, op % 4));
      // reserved bits of every reserved field
      foreach (reserved_bits[i]) add_bad_desc(12, i % 4, reserved_bits[i]);
      // rings that RESET with NEW_AREAS and MIGRATE refuse, and one that RESET ignores
      foreach (bad_rings[i]) begin
        s = add_ring_cmd(i % 2 == 0 ? MEL_CMD_RESET : MEL_CMD_MIGRATE, 14, i % 4);
        subs[s].cmd.new_areas = 1'b1;
        subs[s].cmd.ring = 4'(bad_rings[i]);
        subs[s].cmd.area_b = 64'h40_0000;
      end
      s = add_ring_cmd(MEL_CMD_RESET, 14, 0);
      subs[s].cmd.new_areas = 1'b1;
      subs[s].cmd.ring = 4'd4;
      subs[s].cmd.area_b = 64'h0;
      s = add_cmd(MEL_CMD_MIGRATE, 14, 1);
      subs[s].cmd.ring = 4'd4;
      subs[s].cmd.area_b = 64'h1_0040_0000;
      s = add_ring_cmd(MEL_CMD_RESET, 14, 1);
      subs[s].cmd.ring = 4'd1;
      subs[s].cmd.head_count = 4;
      s = add_cmd(MEL_CMD_RESET, 15, 2);
      subs[s].cmd.new_areas = 1'b1;
      subs[s].cmd.ring = 4'd10;
      subs[s].cmd.area_a = 64'h90_0000_0000;
      subs[s].cmd.area_b = 64'h80_0000;
      subs[s].cmd.head_count = 4;
      void'(add_ring_cmd(MEL_CMD_SUSPEND, 5000, 3));
      // a command descriptor whose read fails halts its ring for the entries behind it
      s = add_ring_cmd(MEL_CMD_RESUME, 12, 3);
      subs[s].desc_err = 1;
      void'(add_ring_cmd(MEL_CMD_SUSPEND, 12, 3));
      void'(add_job(3, 12, 0, 0, 1, 1));
    end else if (test_name == "rollback") begin
      // ROLLBACK accepted and refused, on rings of three, four and ten areas
      rate_ready = 80;
      make_ring(1, 4, 8, 2, 0);
      for (int h = 0; h < 8; h++) ref_ctx[1].run[h] = 2;
      make_ring(3, 10, 32, 8, 32'h0000_0100);
      for (int h = 0; h < 32; h++) ref_ctx[3].run[h] = h == 8 ? 4'd0 : 4'(1 + h % 8);
      make_ring(5, 3, 4, 1, 0);
      for (int h = 0; h < 4; h++) ref_ctx[5].run[h] = 1;
      make_ring(7, 4, 4, 2, 0);
      ref_ctx[7].state = MEL_CTX_SUSPENDED;
      make_ring(9, 4, 4, 2, 0);
      ref_ctx[9].state = MEL_CTX_FAULTED;
      make_ring(11, 4, 4, 2, 0);
      ref_ctx[11].state = MEL_CTX_INVALID;
      make_ring(12, 4, 4, 2, 0);
      ref_ctx[12].ring = 4'd1;
      make_ring(14, 5, 4, 3, 0);
      ref_ctx[14].ring = 4'd12;
      sync_table();
      void'(add_rollback(1, 0, 0, 4, 1));
      s = add_rollback(1, 1, 0, 4, 1);
      subs[s].ring_cmd = 1;
      subs[s].sq = 1;
      void'(add_rollback(1, 0, 4, 4, 2));
      void'(add_rollback(1, 0, 0, 1, 1));
      void'(add_rollback(1, 2, 4, 1, 1));
      void'(add_cmd(MEL_CMD_RESUME, 1, 2));
      // each refusal faults the context, and RESUME brings it back
      foreach (bad_positions[i]) begin
        void'(add_rollback(3, i, 0, 2, bad_positions[i]));
        void'(add_cmd(MEL_CMD_RESUME, 3, i));
      end
      void'(add_rollback(3, 1, 0, 0, 1));
      void'(add_cmd(MEL_CMD_RESUME, 3, 1));
      void'(add_rollback(3, 2, 30, 3, 1));
      void'(add_cmd(MEL_CMD_RESUME, 3, 2));
      void'(add_rollback(3, 3, 6, 3, 1));
      void'(add_cmd(MEL_CMD_RESUME, 3, 3));
      void'(add_rollback(3, 0, 0, 8, 2));
      void'(add_cmd(MEL_CMD_RESUME, 3, 0));
      void'(add_rollback(3, 0, 7, 1, 8));
      void'(add_rollback(3, 1, 9, 23, 1));
      void'(add_rollback(3, 1, 16, 16, 8));
      void'(add_rollback(3, 1, 23, 1, 1));
      void'(add_cmd(MEL_CMD_SUSPEND, 3, 1));
      void'(add_rollback(3, 1, 0, 1, 1));
      void'(add_rollback(5, 2, 0, 4, 1));
      void'(add_rollback(5, 2, 1, 2, 1));
      void'(add_rollback(7, 3, 0, 1, 1));
      void'(add_rollback(9, 3, 0, 1, 1));
      void'(add_rollback(11, 3, 0, 1, 1));
      void'(add_rollback(12, 3, 0, 1, 1));
      void'(add_rollback(14, 3, 0, 1, 1));
      void'(add_rollback(13, 0, 0, 1, 1));
      void'(add_job(0, 12, 0, 0, 1, 1));
      void'(add_job(0, 13, 1, 0, 1, 1));
      // commands that do not read the areas take an entry of any ring
      void'(add_ring_cmd(MEL_CMD_SUSPEND, 12, 3));
      void'(add_ring_cmd(MEL_CMD_DELETE, 12, 3));
      s = add_cmd(MEL_CMD_RESET, 14, 3);
      subs[s].cmd.new_areas = 1'b1;
      subs[s].cmd.ring = 4'd4;
      subs[s].cmd.area_a = 64'h95_0000_0000;
      subs[s].cmd.area_b = 64'h40_0000;
      subs[s].cmd.head_count = 4;
      void'(add_rollback(14, 3, 0, 1, 1));
      // a RESET aborts a ROLLBACK that still waits behind a long job
      ref_ctx[6].head_count = 8;
      void'(add_job(2, 6, 0, 0, 8, 200));
      aborted_subs.push_back(add_rollback(6, 2, 0, 1, 1));
      s = add_cmd(MEL_CMD_RESET, 6, 2);
      subs[s].cmd.head_count = 8;
      sync_table();
    end else if (test_name == "ring_jobs") begin
      // jobs of 1 to 12 tokens and rollbacks on rings, most jobs needing a write-ahead
      rate_ready = 80;
      watchdog   = 1000000;
      make_ring(1, 3, 6, 1, 32'h0000_0003);
      make_ring(3, 4, 8, 2, 32'h0000_0010);
      make_ring(5, 6, 4, 4, 0);
      make_ring(7, 10, 12, 8, 32'h0000_0400);
      make_ring(9, 8, 4, 6, 32'h0000_000f);
      for (int c = 1; c < 10; c += 2) ref_ctx[c].dim128 = 1'b0;
      sync_table();
      for (int i = 0; i < 70; i++) begin
        int c;
        int pick;
        int heads;
        int first;
        c     = 1 + 2 * int'($urandom % 5);
        pick  = int'($urandom % 100);
        heads = 1 + int'($urandom % int'(ref_ctx[c].head_count));
        first = int'($urandom % (int'(ref_ctx[c].head_count) - heads + 1));
        if (pick < 12) begin
          s = add_rollback(c, int'($urandom % 4), first, heads, 1 + int'($urandom % 2));
          if (chance(40)) begin
            subs[s].ring_cmd = 1;
            subs[s].sq = int'($urandom % 4);
          end
        end else if (pick < 24) begin
          s = add_ring_cmd(MEL_CMD_RESUME, c, int'($urandom % 4));
        end else begin
          void'(add_job(int'($urandom % 4), c, 1, first, heads, 1 + int'($urandom % 12)));
        end
      end
    end else if (test_name == "ring_migrate") begin
      // MIGRATE of rings with runs and FRESH heads to smaller, larger and A/B rings and back
      rate_ready = 80;
      make_ring(1, 10, 4, 8, 0);
      ref_ctx[1].cur[0] = 4'd1;
      ref_ctx[1].run[0] = 4'd6;
      ref_ctx[1].run[1] = 4'd1;
      make_ring(3, 4, 8, 2, 32'h0000_000f);
      ref_ctx[3].cur[4] = 4'd0;
      ref_ctx[3].run[4] = 4'd2;
      make_ring(5, 3, 2, 1, 0);
      make_ring(7, 10, 2, 8, 0);
      ref_ctx[7].run[0] = 4'd8;
      ref_ctx[7].run[1] = 4'd8;
      sync_table();
      void'(add_ring_migrate(1, 0, 4));
      void'(add_job(0, 1, 1, 0, 4, 3));
      void'(add_ring_migrate(3, 1, 10));
      void'(add_job(1, 3, 1, 0, 8, 2));
      void'(add_ring_migrate(5, 2, 0));
      void'(add_job(2, 5, 1, 0, 2, 1));
      // a ring of ten keeps a run of eight, so a ROLLBACK of eight follows
      void'(add_ring_migrate(7, 3, 10));
      void'(add_rollback(7, 3, 0, 2, 8));
      void'(add_job(3, 7, 1, 0, 2, 4));
      void'(add_ring_migrate(9, 0, 10));
      void'(add_job(0, 9, 1, 0, 4, 2));
      void'(add_ring_migrate(9, 1, 3));
      void'(add_job(1, 9, 1, 0, 4, 1));
    end else if (test_name == "fp8") begin
      // both dimensions in every mix of E4M3 inputs and outputs, with BF16 jobs on slot 6
      rate_ready = 80;
      slot_fp8_in[0]  = 1;
      slot_fp8_out[0] = 1;
      slot_fp8_in[1]  = 1;
      slot_fp8_in[2]  = 1;
      slot_fp8_out[3] = 1;
      slot_fp8_out[4] = 1;
      slot_fp8_in[5]  = 1;
      slot_fp8_out[5] = 1;
      for (int i = 0; i < 48; i++) begin
        int c;
        int slot;
        slot = i < 7 ? i : int'($urandom % 7);
        c = 2 * int'($urandom % 3) + (slot % 2);
        if (slot == 6)
          void'(add_job(int'($urandom % 4), c, slot, int'($urandom % 4), 1 + int'($urandom % 4),
                        1 + int'($urandom % 12)));
        else
          void'(add_fp8_job(int'($urandom % 4), c, slot, int'($urandom % 4),
                            1 + int'($urandom % 4), 1 + int'($urandom % 12)));
      end
    end else if (test_name == "snapshot_stop") begin
      // a snapshot write fails while its read-out is still open
      rate_ready = 85;
      spill_lat  = 300;
      make_ring(1, 10, 4, 0, 0);
      make_ring(3, 4, 2, 0, 0);
      sync_table();
      s = add_job(0, 1, 1, 0, 4, 6);
      subs[s].snapshot_err = 1;
      void'(add_cmd(MEL_CMD_RESUME, 1, 0));
      void'(add_job(0, 1, 1, 0, 4, 3));
      s = add_job(1, 3, 1, 0, 2, 5);
      subs[s].snapshot_err = 1;
      void'(add_cmd(MEL_CMD_RESUME, 3, 1));
      void'(add_job(1, 3, 1, 0, 2, 2));
    end else if (test_name == "ahead") begin
      // every job writes into a run, and the write-ahead answers after the job's last pass
      rate_ready = 90;
      ahead_lat  = 700;
      make_ring(1, 4, 4, 2, 0);
      make_ring(3, 6, 2, 4, 0);
      make_ring(5, 10, 3, 8, 0);
      for (int h = 0; h < 32; h++) begin
        ref_ctx[1].run[h] = 2;
        ref_ctx[3].run[h] = 4;
        ref_ctx[5].run[h] = 8;
      end
      for (int c = 1; c < 6; c += 2) ref_ctx[c].dim128 = 1'b0;
      sync_table();
      void'(add_job(0, 1, 1, 0, 4, 1));
      void'(add_job(1, 3, 1, 0, 2, 3));
      void'(add_job(2, 5, 1, 0, 3, 2));
      void'(add_job(0, 1, 1, 0, 2, 2));
      void'(add_job(1, 3, 1, 1, 1, 5));
      void'(add_job(2, 5, 1, 0, 1, 9));
      void'(add_job(3, 5, 1, 0, 3, 12));
    end else if (test_name == "ahead_fail") begin
      // a failed write-ahead faults the context, and the job behind it finds it faulted
      rate_ready = 85;
      make_ring(1, 4, 4, 2, 0);
      for (int h = 0; h < 32; h++) ref_ctx[1].run[h] = 2;
      ref_ctx[1].dim128 = 1'b0;
      sync_table();
      s = add_job(0, 1, 1, 0, 4, 2);
      subs[s].ahead_err = 1;
      void'(add_job(0, 1, 1, 0, 1, 1));
      void'(add_cmd(MEL_CMD_RESUME, 1, 0));
      void'(add_job(0, 1, 1, 0, 2, 3));
    end else if (test_name == "ahead_abort") begin
      // RESET lands while the write-ahead of the job before it is outstanding
      rate_ready = 85;
      ahead_lat  = 3000;
      make_ring(1, 4, 4, 2, 0);
      for (int h = 0; h < 32; h++) ref_ctx[1].run[h] = 2;
      ref_ctx[1].dim128 = 1'b0;
      sync_table();
      s = add_job(0, 1, 1, 0, 4, 2);
      aborted_subs.push_back(s);
      begin
        int r;
        r = add_cmd(MEL_CMD_RESET, 1, 0);
        subs[r].cmd.head_count = 4;
        subs[r].cmd.dim128 = 1'b0;
        subs[r].gate_after = s;
      end
      void'(add_job(0, 1, 1, 0, 4, 3));
    end else begin
      $fatal(1, "unknown test %s", test_name);
    end
    for (int i = 0; i < num_subs; i++) begin
      if (subs[i].ring_cmd) begin
        subs[i].cmd.cq = 2'(subs[i].sq);
        subs[i].cq = subs[i].sq;
        subs[i].desc = command_desc(i);
      end
    end
    // the reference runs over the submissions in order
    for (int i = 0; i < num_subs; i++) begin
      reference(i);
    end
    for (int i = 0; i < num_subs; i++) begin
      copy_writes_total[i] = copy_areas(i) * (subs[i].start.dim128 ? 17 : 5);
    end
    // the abort test knows which side of the commit point each RESET lands on
    if (abort_sub >= 0) begin
      subs[abort_sub].exp_code  = MEL_ERR_ABORTED;
      subs[abort_sub].may_abort = 0;
    end
    if (commit_sub >= 0) subs[commit_sub].may_abort = 0;
    foreach (aborted_subs[i]) begin
      subs[aborted_subs[i]].exp_code  = MEL_ERR_ABORTED;
      subs[aborted_subs[i]].may_abort = 0;
    end
  endfunction

  int first_sub = 0;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    trace = $test$plusargs("trace");
    copy_reorder = $test$plusargs("copy_reorder");
    addr_carry = $test$plusargs("addr_carry");
    ctrl = '0;
    ctrl.enable = 1'b1;
    fatal = 1'b0;
    sq_halted = '0;
    alloc = '0;
    alloc_valid = 1'b0;
    page_rd_busy = '0;
    ctx_lookup_ready = 1'b0;
    ctxu_ready = 1'b0;
    fill_req_ready = 1'b0;
    copy_rd_req_ready = 1'b0;
    copy_wr_req_ready = 1'b0;
    copy_wr_data_ready = 1'b0;
    ctx_read_valid = 1'b0;
    ctx_read_fields = '0;
    for (int x = 0; x < 2; x++) begin
      half_state[x] = HalfFree;
      half_sub[x]   = -1;
    end
    task_ready = 1'b0;
    opnd_ready = '0;
    array_pass_ready = 1'b0;
    norm_pass_ready = 1'b0;
    page_hold = '0;
    sbuf_spill_ready = 1'b0;
    norm_spill_ready = 1'b0;
    job_wr_busy = '0;
    job_failed = '0;
    rec_ready = 1'b0;
    rd_beat = '0;
    rd_done = '0;
    ctx_lookup_rsp = '0;
    ctxu_rsp = '0;
    rec_done = '0;
    for (int i = 0; i < 32; i++) begin
      entry_sub[i] = -1;
      job_writes[i] = 0;
      tb_code[i] = MEL_ERR_OK;
    end
    for (int i = 0; i < MEL_CACHE_ENTRIES; i++) begin
      cslot_ctx[i]  = -1;
      cslot_pins[i] = 0;
    end
    for (int b = 0; b < MEL_NUM_BUFS; b++) buf_count[b] = 0;
    for (int p = 0; p < 16; p++) begin
      page_used[p] = 0;
      page_token_busy[p] = 0;
      page_last_start[p] = 0;
    end
    for (int i = 0; i < MaxSubs; i++) begin
      sub_alloc[i] = 0;
      sub_recorded[i] = 0;
      sub_done[i] = 0;
      sub_retired[i] = 0;
      sub_committed[i] = 0;
      sub_started[i] = 0;
      sub_admitted[i] = 0;
      sub_ext_sent[i] = 0;
      sub_entry[i] = -1;
      sub_fills_state[i] = 0;
      sub_fills_z[i] = 0;
      sub_spilled[i] = 0;
      sub_ctxu[i] = 0;
      sub_ahead_sent[i] = 0;
      sub_ahead_answered[i] = 0;
      sub_ahead_ok[i] = 0;
      copy_reads_open[i] = 0;
      copy_writes_seen[i] = 0;
      for (int h = 0; h < 32; h++) copy_beats[i][h] = 0;
    end
    setup_contexts();
    build_test();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (test_name == "reset") begin
      repeat (2500) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      reset_models();
      repeat (3) @(posedge clk);
      for (int c = 0; c < NumCtx; c++) ref_ctx[c] = table_ctx[c];
      first_sub = num_subs;
      for (int i = 0; i < 12; i++) begin
        int c;
        c = int'($urandom % 6);
        void'(add_job(
            int'($urandom % 4),
            c,
            (c % 2 == 0) ? 0 : 1,
            0,
            1 + int'($urandom % 6),
            1 + int'($urandom % 8)
        ));
      end
      for (int i = first_sub; i < num_subs; i++) reference(i);
      rst_n <= 1'b1;
      @(negedge clk);
      alloc = make_alloc(first_sub);
      alloc_valid = 1'b1;
      next_alloc = first_sub + 1;
      @(posedge clk);
      @(negedge clk);
      if (!sub_alloc[first_sub]) fail("no allocation in the first cycle after reset");
    end
    while (!allDone()) @(posedge clk);
    repeat (20) @(posedge clk);
    finish_checks();
  end

  // every neighbour is reset with the scheduler, so pending responses vanish
  function automatic void reset_models();
    events.delete();
    posted.delete();
    pass_q.delete();
    norm_q.delete();
    for (int i = 0; i < num_subs; i++) begin
      sub_done[i] = 1;
      sub_recorded[i] = 1;
      sub_retired[i] = 1;
    end
    next_alloc = num_subs;
    last_admitted = num_subs - 1;
    for (int i = 0; i < 32; i++) begin
      entry_sub[i]  = -1;
      job_writes[i] = 0;
    end
    for (int i = 0; i < MEL_CACHE_ENTRIES; i++) begin
      cslot_ctx[i]  = -1;
      cslot_pins[i] = 0;
    end
    for (int b = 0; b < MEL_NUM_BUFS; b++) buf_count[b] = 0;
    for (int p = 0; p < 16; p++) begin
      page_used[p] = 0;
      page_token_busy[p] = 0;
      page_last_start[p] = 0;
      page_fill_req[p] = 0;
      page_fill_done[p] = 0;
    end
    for (int i = 0; i < 4; i++) sq_halt_ref[i] = 0;
    copy_rd_q.delete();
    copy_wr_q.delete();
    for (int x = 0; x < 2; x++) half_state[x] = HalfFree;
    for (int i = 0; i < 32; i++) tb_code[i] = MEL_ERR_OK;
    sq_halted  <= '0;
    job_failed <= '0;
    array_free_at = 0;
  endfunction

  function automatic bit allDone();
    for (int i = 0; i < num_subs; i++) if (!sub_done[i]) return 0;
    return 1;
  endfunction

  // a migration that a RESET or DELETE may have aborted must leave the table on the
  // areas its record names, unless a later RESET brought areas of its own
  task automatic check_raced_migrations();
    for (int m = 0; m < num_subs; m++) begin
      bit later_areas;
      int c;
      if (!is_migration(m) || !subs[m].may_abort || ref_unknown[ctx_of(m)]) continue;
      c = ctx_of(m);
      later_areas = 0;
      for (int k = m + 1; k < num_subs; k++) begin
        if (ctx_of(
                k
            ) == c && (is_migration(
                k
            ) || (subs[k].is_cmd && subs[k].cmd.op == MEL_CMD_RESET && subs[k].cmd.new_areas)))
          later_areas = 1;
      end
      if (later_areas) continue;
      if (sub_code[m] == MEL_ERR_OK ? table_ctx[c].area_a != subs[m].cmd.area_a :
          table_ctx[c].area_a != subs[m].start.area_a)
        fail($sformatf(
             "migration %0d completed %s but context %0d is on area %h",
             m,
             sub_code[m].name(),
             c,
             table_ctx[c].area_a
             ));
    end
  endtask

  task automatic finish_checks();
    if (!idle) fail("not idle at the end");
    check_raced_migrations();
    for (int b = 0; b < MEL_NUM_BUFS; b++) begin
      if (buf_count[b] != 0) fail($sformatf("buffer %0d holds %0d references", b, buf_count[b]));
    end
    for (int i = 0; i < MEL_CACHE_ENTRIES; i++) begin
      if (cslot_pins[i] != 0) fail($sformatf("cache slot %0d still pinned", i));
    end
    for (int i = 0; i < num_subs; i++) begin
      if (!sub_recorded[i]) fail($sformatf("submission %0d has no record", i));
      if (!subs[i].is_cmd && subs[i].desc.ext && !subs[i].desc_err &&
          subs[i].exp_code != MEL_ERR_SQ_HALTED && (!ext_asks.exists(i) || ext_asks[i] != 1))
        fail($sformatf("extension of submission %0d not asked once", i));
    end
    if (copy_rd_q.size() != 0 || copy_wr_q.size() != 0) fail("copies left in flight at the end");
    if (copy_reorder)
      $display("copy reads: %0d beats out of order, %0d completions with their last beat",
               copy_beats_reordered, copy_dones_with_beat);
    if (copy_reorder && (copy_beats_reordered == 0 || copy_dones_with_beat == 0))
      fail($sformatf("copy reads never reordered (%0d beats) or completed with a beat (%0d)",
                     copy_beats_reordered, copy_dones_with_beat));
    for (int x = 0; x < 2; x++) begin
      if (half_state[x] inside {HalfReading, HalfWriting})
        fail($sformatf("copy half %0d still busy at the end", x));
    end
    // a copy gets one read burst in eight against a saturating fill load, so every
    // migration finishes well before the load does
    if (load_jobs > 0) begin
      longint unsigned load_end;
      load_end = 0;
      for (int i = 0; i < load_jobs; i++) if (rec_cycle[i] > load_end) load_end = rec_cycle[i];
      for (int i = load_jobs; i < num_subs; i++) begin
        if (subs[i].is_cmd)
          $display(
              "%s: migration %0d recorded at cycle %0d, load ends at %0d",
              test_name,
              i,
              rec_cycle[i],
              load_end
          );
        if (subs[i].is_cmd && rec_cycle[i] > load_end / 4)
          fail($sformatf(
               "migration %0d took until cycle %0d of a load ending at %0d",
               i,
               rec_cycle[i],
               load_end
               ));
      end
    end
    for (int c = 0; c < NumCtx; c++) begin
      if (!ref_unknown[c] && (table_ctx[c].cur != ref_ctx[c].cur ||
                              table_ctx[c].run != ref_ctx[c].run ||
                              table_ctx[c].ring != ref_ctx[c].ring ||
                              table_ctx[c].fault_code != ref_ctx[c].fault_code ||
                              table_ctx[c].state != ref_ctx[c].state ||
                              table_ctx[c].commit_count != ref_ctx[c].commit_count ||
                              table_ctx[c].area_a != ref_ctx[c].area_a ||
                              table_ctx[c].area_b != ref_ctx[c].area_b ||
                              table_ctx[c].fresh != ref_ctx[c].fresh ||
                              table_ctx[c].host_tag != ref_ctx[c].host_tag)) begin
        bit raced;
        raced = 0;
        for (int i = 0; i < num_subs; i++) if (subs[i].may_abort && ctx_of(i) == c) raced = 1;
        if (!raced) fail($sformatf("context %0d differs from the reference", c));
      end
    end
    begin
      int aborted;
      int committed;
      int failed;
      int aheads;
      aheads = 0;
      for (int i = 0; i < num_subs; i++) aheads += sub_ahead_sent[i];
      aborted = 0;
      committed = 0;
      failed = 0;
      for (int i = 0; i < num_subs; i++) begin
        if (sub_code[i] == MEL_ERR_ABORTED) aborted++;
        if (sub_committed[i]) committed++;
        if (sub_code[i] != MEL_ERR_OK && sub_code[i] != MEL_ERR_ABORTED) failed++;
      end
      $display("%s: %0d submissions, %0d committed, %0d aborted, %0d failed, %0d cycles",
               test_name, num_subs, committed, aborted, failed, cycle);
      $display("%s: array busy %0d of %0d cycles", test_name, array_busy, cycle);
      $display("%s: %0d passes, %0d chosen among two or more pages", test_name, order_passes,
               order_contested);
      if (test_name == "pass_order" && order_contested < 20)
        fail($sformatf("only %0d passes had a choice of page", order_contested));
      $display("%s: %0d write-aheads, %0d answered while a spill of their job waited", test_name,
               aheads, ahead_spills_held);
      if (test_name == "ahead" && ahead_spills_held < 3)
        fail($sformatf("only %0d write-aheads held a spill back", ahead_spills_held));
      $display("%s: %0d jobs failed while a snapshot was read out", test_name, snapshot_stops);
      if (test_name == "snapshot_stop" && snapshot_stops < 2)
        fail($sformatf("only %0d jobs failed while a snapshot was read out", snapshot_stops));
      if (test_name == "fp8") begin
        for (int slot = 0; slot < 6; slot++) begin
          if (fp8_slot_tasks[slot] == 0) fail($sformatf("no E4M3 head task on slot %0d", slot));
        end
        if (fp8_passes == 0) fail("no pass of an E4M3 job");
        $display("fp8: %0d head tasks and %0d passes of E4M3 jobs checked", fp8_tasks, fp8_passes);
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "failed");
    end
  endtask

endmodule
