`ifndef MEL_NUM_CTX
`define MEL_NUM_CTX 4096
`endif
`ifndef MEL_NUM_PAGES
`define MEL_NUM_PAGES 8
`endif
`ifndef MEL_NUM_JOBS
`define MEL_NUM_JOBS 16
`endif

package mel_pkg;

  // build configuration
  typedef struct packed {
    int unsigned num_ctx;
    int unsigned num_pages;
    int unsigned num_jobs;
    int unsigned ring_slots;
  } mel_cfg_t;

  localparam mel_cfg_t MEL_CFG_DEFAULT = '{
      num_ctx: `MEL_NUM_CTX,
      num_pages: `MEL_NUM_PAGES,
      num_jobs: `MEL_NUM_JOBS,
      ring_slots: 10
  };

  // fixed sizes
  localparam int unsigned MEL_NUM_SQ = 4;
  localparam int unsigned MEL_NUM_CQ = 4;
  localparam int unsigned MEL_NUM_SLOTS = 8;
  localparam int unsigned MEL_BUFS_PER_SLOT = 4;
  localparam int unsigned MEL_NUM_BUFS = MEL_NUM_SLOTS * MEL_BUFS_PER_SLOT;
  localparam int unsigned MEL_CACHE_ENTRIES = 64;
  localparam int unsigned MEL_CMD_DEPTH = 4;
  localparam int unsigned MEL_AXI_IDS = 16;
  localparam int unsigned MEL_MAX_RD_BURSTS = 32;
  localparam int unsigned MEL_MAX_BURST = 64;
  localparam int unsigned MEL_MAX_HEADS = 32;
  /* verilator lint_off UNUSEDPARAM */  // limits of the specification, read by the testbenches
  localparam int unsigned MEL_MAX_DIM = 128;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned MEL_MAX_TOKENS = 4096;
  localparam int unsigned MEL_QUAD_SEGMENTS = 64;
  localparam int unsigned MEL_TILE = 16;
  localparam int unsigned MEL_MAX_ROLLBACK = 8;

  // field widths, sized for the largest build
  localparam int unsigned MEL_CTX_W = 12;
  localparam int unsigned MEL_JOB_W = 5;
  localparam int unsigned MEL_PAGE_W = 4;
  localparam int unsigned MEL_SLOT_W = 3;
  localparam int unsigned MEL_BUF_W = 5;
  localparam int unsigned MEL_CSLOT_W = 6;
  localparam int unsigned MEL_HEAD_W = 5;
  localparam int unsigned MEL_HCNT_W = 6;
  localparam int unsigned MEL_TOK_W = 13;
  localparam int unsigned MEL_RING_W = 12;
  localparam int unsigned MEL_VER_W = 16;
  localparam int unsigned MEL_ADDR_W = 64;
  localparam int unsigned MEL_BEATS_W = 11;
  localparam int unsigned MEL_DSTIDX_W = 6;
  localparam int unsigned MEL_DSTOFF_W = 10;
  localparam int unsigned MEL_TWORD_W = 6;
  localparam int unsigned MEL_AREA_W = 4;

  // axi
  localparam int unsigned MEL_AXI_DATA_W = 512;
  localparam int unsigned MEL_AXI_STRB_W = MEL_AXI_DATA_W / 8;
  localparam int unsigned MEL_AXI_ID_W = 4;
  localparam int unsigned MEL_AXIL_ADDR_W = 16;
  localparam int unsigned MEL_AXIL_DATA_W = 32;

  localparam logic [1:0] MEL_RESP_OKAY = 2'b00;
  localparam logic [1:0] MEL_RESP_SLVERR = 2'b10;
  /* verilator lint_off UNUSEDPARAM */  // the design treats both error responses alike
  localparam logic [1:0] MEL_RESP_DECERR = 2'b11;
  /* verilator lint_on UNUSEDPARAM */

  // floating point pipeline latencies
  localparam int unsigned MEL_FP_MUL_LAT = 3;
  localparam int unsigned MEL_FP_ADD_LAT = 3;
  localparam int unsigned MEL_FP_FMA_LAT = 5;

  // operand stream leaves mel_fmap this many cycles after a pass starts
  localparam int unsigned MEL_OPND_LAT = 2;

  // memory layout
  localparam logic [63:0] MEL_NORM_OFFSET = 64'd32 * 64'd65536;
  localparam int unsigned MEL_REC_BYTES = 16;

  typedef logic [31:0] fp32_t;
  typedef logic [15:0] bf16_t;
  typedef logic [MEL_AXI_DATA_W-1:0] mel_beat_t;
  typedef logic [MEL_AXI_STRB_W-1:0] mel_strb_t;
  typedef fp32_t [MEL_TILE-1:0] mel_vec16_t;
  typedef mel_vec16_t [MEL_TILE-1:0] mel_tile_t;

  // error and completion codes
  typedef enum logic [7:0] {
    MEL_ERR_OK            = 8'h00,
    MEL_ERR_BAD_DESC      = 8'h01,
    MEL_ERR_BAD_CTX       = 8'h02,
    MEL_ERR_BAD_HEADS     = 8'h03,
    MEL_ERR_BAD_TOKENS    = 8'h04,
    MEL_ERR_BAD_ALIGN     = 8'h05,
    MEL_ERR_BAD_PROFILE   = 8'h06,
    MEL_ERR_BAD_CMD       = 8'h07,
    MEL_ERR_CTX_INVALID   = 8'h08,
    MEL_ERR_CTX_SUSPENDED = 8'h09,
    MEL_ERR_CTX_FAULTED   = 8'h0A,
    MEL_ERR_HEAD_RANGE    = 8'h0B,
    MEL_ERR_DIM_MISMATCH  = 8'h0C,
    MEL_ERR_ROLLBACK_RANGE = 8'h0D,
    MEL_ERR_DESC_READ     = 8'h10,
    MEL_ERR_CTX_READ      = 8'h11,
    MEL_ERR_STATE_READ    = 8'h12,
    MEL_ERR_INPUT_READ    = 8'h13,
    MEL_ERR_STATE_WRITE   = 8'h14,
    MEL_ERR_OUTPUT_WRITE  = 8'h15,
    MEL_ERR_TABLE_WRITE   = 8'h16,
    MEL_ERR_ABORTED       = 8'h18,
    MEL_ERR_SQ_HALTED     = 8'h19
  } mel_err_e;

  // descriptor, 64 bytes, word 0 in the low bits
  typedef struct packed {
    logic [31:0] token_stride;
    logic [31:0] head_stride;
    logic [63:0] o_addr;
    logic [63:0] g_addr;
    logic [63:0] v_addr;
    logic [63:0] k_addr;
    logic [63:0] q_addr;
    logic [26:0] rsvd3;
    logic        ext;
    logic [3:0]  opcode;
    logic [31:0] host_tag;
    logic [2:0]  rsvd1c;
    logic [12:0] tokens;
    logic [1:0]  rsvd1b;
    logic [5:0]  head_count;
    logic [2:0]  rsvd1a;
    logic [4:0]  head0;
    logic [12:0] rsvd0;
    logic [2:0]  slot;
    logic [15:0] ctx;
  } mel_desc_t;

  // extension slot of a job with E4M3 tensors, the slot after its descriptor
  localparam logic [3:0] MEL_OPCODE_EXT = 4'hF;

  typedef struct packed {
    logic [63:0] rsvd7;
    logic [31:0] fp8_token_stride;
    logic [31:0] fp8_head_stride;
    logic [63:0] o_scale;
    logic [63:0] v_scale;
    logic [63:0] k_scale;
    logic [63:0] q_scale;
    logic [27:0] rsvd3;
    logic [3:0]  opcode;
    logic [95:0] rsvd0;
  } mel_ext_desc_t;

  // context table entry, 64 bytes
  typedef enum logic [1:0] {
    MEL_CTX_INVALID   = 2'd0,
    MEL_CTX_ACTIVE    = 2'd1,
    MEL_CTX_SUSPENDED = 2'd2,
    MEL_CTX_FAULTED   = 2'd3
  } mel_ctx_state_e;

  typedef struct packed {
    logic [31:0][3:0] run;
    logic [23:0][3:0] cur_high;
    logic [31:0]      commit_count;
    logic [31:0]      host_tag;
    logic [7:0]       fault_code;
    logic [3:0]       ring;
    logic [2:0]       rsvd6c;
    logic             dim128;
    logic [1:0]       rsvd6b;
    logic [5:0]       head_count;
    logic [5:0]       rsvd6a;
    mel_ctx_state_e   state;
    logic [31:0]      fresh;
    logic [31:0]      select;
    logic [63:0]      area_b;
    logic [63:0]      area_a;
  } mel_ctx_entry_t;

  // cached part of a context entry, with the slots of an A/B pair as 0 and 1
  typedef struct packed {
    logic [63:0]      area_a;
    logic [63:0]      area_b;
    logic [MEL_AREA_W-1:0] ring;
    logic [31:0][MEL_AREA_W-1:0] cur;
    logic [31:0][MEL_AREA_W-1:0] run;
    logic [31:0]      fresh;
    mel_ctx_state_e   state;
    logic [5:0]       head_count;
    logic             dim128;
    logic [7:0]       fault_code;
    logic [31:0]      host_tag;
    logic [31:0]      commit_count;
  } mel_ctx_fields_t;

  // completion record, 16 bytes
  typedef enum logic [1:0] {
    MEL_REC_JOB   = 2'd0,
    MEL_REC_CMD   = 2'd1,
    MEL_REC_FENCE = 2'd2
  } mel_rec_kind_e;

  typedef struct packed {
    logic [2:0]    rsvd3;
    logic [12:0]   tokens;
    logic [15:0]   version;
    logic [1:0]    rsvd2;
    logic [5:0]    head_count;
    logic [4:0]    head0;
    logic [2:0]    slot;
    logic [15:0]   ctx;
    logic [3:0]    rsvd1b;
    logic [11:0]   sq_index;
    logic [1:0]    rsvd1a;
    mel_rec_kind_e kind;
    logic [1:0]    sq;
    logic          phase;
    logic          nonfinite;
    mel_err_e      code;
    logic [31:0]   host_tag;
  } mel_record_t;

  // profile
  typedef enum logic [1:0] {
    MEL_FMAP_IDENTITY = 2'd0,
    MEL_FMAP_RELU     = 2'd1,
    MEL_FMAP_ELU1     = 2'd2,
    MEL_FMAP_QUAD     = 2'd3
  } mel_fmap_e;

  typedef enum logic [1:0] {
    MEL_GATE_NONE   = 2'd0,
    MEL_GATE_SCALAR = 2'd1,
    MEL_GATE_VECTOR = 2'd2
  } mel_gate_e;

  typedef struct packed {
    logic      fp8_out;
    logic      fp8_in;
    fp32_t     eps;
    logic      round_tz;
    logic      norm_en;
    mel_gate_e gating;
    mel_fmap_e fmap;
    logic      dim128;
  } mel_prof_params_t;

  typedef struct packed {
    logic [MEL_VER_W-1:0] version;
    logic                 committed;
    logic                 pending;
    logic [3:0]           superseded;
    logic [7:0]           old_count;
  } mel_prof_status_t;

  // profile staging, from mel_csr
  typedef enum logic [1:0] {
    MEL_PROFW_PARAM0 = 2'd0,
    MEL_PROFW_EPS    = 2'd1,
    MEL_PROFW_TABLE  = 2'd2
  } mel_profw_kind_e;

  typedef struct packed {
    logic [MEL_SLOT_W-1:0] slot;
    mel_profw_kind_e       kind;
    logic [7:0]            index;
    logic [31:0]           data;
  } mel_profw_t;

  typedef struct packed {
    logic                 committed;
    logic [MEL_BUF_W-1:0] buf_idx;
    logic [MEL_VER_W-1:0] version;
    mel_prof_params_t     params;
  } mel_prof_acq_t;

  // context commands
  typedef enum logic [3:0] {
    MEL_CMD_NOP        = 4'd0,
    MEL_CMD_RESET      = 4'd1,
    MEL_CMD_DELETE     = 4'd2,
    MEL_CMD_SUSPEND    = 4'd3,
    MEL_CMD_RESUME     = 4'd4,
    MEL_CMD_MIGRATE    = 4'd5,
    MEL_CMD_INVALIDATE = 4'd6,
    MEL_CMD_ROLLBACK   = 4'd7
  } mel_cmd_op_e;

  // CMD_CONFIG, and word 1 of a command descriptor
  typedef struct packed {
    logic [3:0] rsvd3;
    logic [3:0] positions;
    logic [2:0] rsvd2;
    logic [4:0] head0;
    logic [3:0] ring;
    logic [1:0] rsvd1;
    logic       new_areas;
    logic       dim128;
    logic [1:0] rsvd0;
    logic [5:0] head_count;
  } mel_cmd_config_t;

  // command descriptor, the same 64 bytes as a job descriptor with a nonzero opcode
  typedef struct packed {
    logic [255:0]    rsvd4;
    logic [63:0]     area_b;
    logic [63:0]     area_a;
    logic [22:0]     rsvd3b;
    logic            all;
    logic [3:0]      rsvd3a;
    logic [3:0]      opcode;
    logic [31:0]     host_tag;
    mel_cmd_config_t cmd_config;
    logic [15:0]     rsvd0;
    logic [15:0]     ctx;
  } mel_cmd_desc_t;

  typedef struct packed {
    mel_cmd_op_e op;
    logic        all;
    logic        new_areas;
    logic [1:0]  cq;
    logic [15:0] ctx;
    logic [63:0] area_a;
    logic [63:0] area_b;
    logic [5:0]  head_count;
    logic        dim128;
    logic [3:0]  ring;
    logic [4:0]  head0;
    logic [3:0]  positions;
    logic [31:0] tag;
  } mel_cmd_t;

  // job-table allocation, from mel_csr
  typedef struct packed {
    logic                  is_cmd;
    logic [1:0]            sq;
    logic [MEL_RING_W-1:0] sq_index;
    logic [1:0]            cq;
    mel_cmd_t              cmd;
  } mel_alloc_t;

  // extension slot of a pair, asked by admission and answered by mel_csr
  typedef struct packed {
    logic [MEL_JOB_W-1:0]  job;
    logic [1:0]            sq;
    logic [MEL_RING_W-1:0] sq_index;
  } mel_ext_req_t;

  typedef enum logic [1:0] {
    MEL_EXT_READ    = 2'd0,
    MEL_EXT_TAKE    = 2'd1,
    MEL_EXT_MISSING = 2'd2
  } mel_ext_way_e;

  typedef struct packed {
    mel_ext_way_e         way;
    logic [MEL_JOB_W-1:0] job;
  } mel_ext_rsp_t;

  // engine-wide control, from mel_csr
  typedef struct packed {
    logic        enable;
    logic        quiesce;
    logic [63:0] ctx_table_base;
    logic [31:0] watchdog_limit;
  } mel_ctrl_t;

  // read engine
  typedef enum logic [2:0] {
    MEL_RD_DESC  = 3'd0,
    MEL_RD_CTXE  = 3'd1,
    MEL_RD_STATE = 3'd2,
    MEL_RD_ZNORM = 3'd3,
    MEL_RD_TOKEN = 3'd4,
    MEL_RD_COPY  = 3'd5
  } mel_rd_dst_e;

  localparam int unsigned MEL_RD_CLIENTS = 5;
  localparam int unsigned MEL_RDC_DESC = 0;
  localparam int unsigned MEL_RDC_CTXE = 1;
  localparam int unsigned MEL_RDC_FILL = 2;
  localparam int unsigned MEL_RDC_TOKEN = 3;
  localparam int unsigned MEL_RDC_COPY = 4;

  typedef struct packed {
    logic [MEL_ADDR_W-1:0]   addr;
    logic [MEL_BEATS_W-1:0]  beats;
    mel_rd_dst_e             dst;
    logic [MEL_DSTIDX_W-1:0] dst_idx;
    logic [MEL_DSTOFF_W-1:0] dst_off;
    logic [MEL_JOB_W-1:0]    job;
  } mel_rd_req_t;

  typedef struct packed {
    mel_rd_dst_e             dst;
    logic [MEL_DSTIDX_W-1:0] dst_idx;
    logic [MEL_DSTOFF_W-1:0] dst_off;
    logic                    err;
    mel_beat_t               data;
  } mel_rd_beat_t;

  typedef struct packed {
    mel_rd_dst_e             dst;
    logic [MEL_DSTIDX_W-1:0] dst_idx;
    logic [MEL_DSTOFF_W-1:0] dst_off;
    logic [MEL_JOB_W-1:0]    job;
    logic                    err;
    logic [1:0]              resp;
  } mel_rd_done_t;

  // write engine
  typedef enum logic [2:0] {
    MEL_WR_SPILL  = 3'd0,
    MEL_WR_ZSPILL = 3'd1,
    MEL_WR_OUT    = 3'd2,
    MEL_WR_TABLE  = 3'd3,
    MEL_WR_REC    = 3'd4,
    MEL_WR_COPY   = 3'd5
  } mel_wr_src_e;

  localparam int unsigned MEL_WR_CLIENTS = 6;

  typedef struct packed {
    logic [MEL_ADDR_W-1:0]  addr;
    logic [MEL_BEATS_W-1:0] beats;
    logic [MEL_JOB_W-1:0]   job;
    logic [1:0]             cq;
  } mel_wr_req_t;

  typedef struct packed {
    mel_beat_t data;
    mel_strb_t strb;
  } mel_wr_data_t;

  typedef struct packed {
    mel_wr_src_e          src;
    logic [MEL_JOB_W-1:0] job;
    logic [1:0]           cq;
    logic                 last;
    logic                 err;
    logic [1:0]           resp;
  } mel_wr_bevt_t;

  // axi channels
  typedef struct packed {
    logic [MEL_AXI_ID_W-1:0] id;
    logic [MEL_ADDR_W-1:0]   addr;
    logic [7:0]              len;
  } mel_axi_a_t;

  typedef struct packed {
    logic [MEL_AXI_ID_W-1:0] id;
    mel_beat_t               data;
    logic [1:0]              resp;
    logic                    last;
  } mel_axi_r_t;

  typedef struct packed {
    mel_beat_t data;
    mel_strb_t strb;
    logic      last;
  } mel_axi_w_t;

  typedef struct packed {
    logic [MEL_AXI_ID_W-1:0] id;
    logic [1:0]              resp;
  } mel_axi_b_t;

  // page and pass control, from mel_sched
  typedef struct packed {
    logic [MEL_PAGE_W-1:0] page;
    logic                  dim128;
    logic                  clear;
  } mel_page_setup_t;

  typedef struct packed {
    logic [MEL_PAGE_W-1:0] page;
    logic                  dim128;
    logic [MEL_JOB_W-1:0]  job;
    logic [MEL_ADDR_W-1:0] state_addr;
    logic [MEL_ADDR_W-1:0] z_addr;
    logic                  snapshot;
  } mel_spill_t;

  typedef struct packed {
    logic [MEL_PAGE_W-1:0] page;
    logic [MEL_JOB_W-1:0]  job;
    logic [MEL_BUF_W-1:0]  buf_idx;
    logic [MEL_HEAD_W-1:0] head;
    logic [MEL_TOK_W-1:0]  tokens;
    logic [MEL_ADDR_W-1:0] q_addr;
    logic [MEL_ADDR_W-1:0] k_addr;
    logic [MEL_ADDR_W-1:0] v_addr;
    logic [MEL_ADDR_W-1:0] g_addr;
    logic [31:0]           token_stride;
    // E4M3 inputs: q, k and v rows use fp8 strides, g keeps the descriptor's
    logic [31:0]           g_token_stride;
    logic [MEL_ADDR_W-1:0] q_scale;
    logic [MEL_ADDR_W-1:0] k_scale;
    logic [MEL_ADDR_W-1:0] v_scale;
  } mel_task_t;

  typedef struct packed {
    logic [MEL_PAGE_W-1:0] page;
    logic                  dim128;
    logic [MEL_JOB_W-1:0]  job;
    logic [MEL_BUF_W-1:0]  buf_idx;
    logic [MEL_ADDR_W-1:0] out_addr;
    logic [MEL_ADDR_W-1:0] scale_addr;
    logic                  last;
  } mel_pass_t;

  // operand beat, one tile's slice of a pass
  typedef struct packed {
    logic [MEL_PAGE_W-1:0] page;
    logic [2:0]            row_tile;
    logic [2:0]            col_tile;
    logic                  first;
    logic                  last;
    mel_vec16_t            k;
    mel_vec16_t            a;
    mel_vec16_t            q;
    mel_vec16_t            v;
  } mel_opnd_t;

  // readout of one column tile after the row-tile sum
  typedef struct packed {
    logic [MEL_PAGE_W-1:0] page;
    logic [2:0]            col_tile;
    logic                  last;
    mel_vec16_t            sum;
  } mel_readout_t;

  // context cache
  typedef struct packed {
    logic [MEL_CTX_W-1:0] ctx;
    logic [MEL_JOB_W-1:0] job;
  } mel_ctx_lookup_t;

  typedef struct packed {
    logic [MEL_JOB_W-1:0]   job;
    logic [MEL_CSLOT_W-1:0] cslot;
    logic                   err;
  } mel_ctx_lookup_rsp_t;

  typedef enum logic [2:0] {
    MEL_CTXU_COMMIT     = 3'd0,
    MEL_CTXU_FAULT      = 3'd1,
    MEL_CTXU_WRITE      = 3'd2,
    MEL_CTXU_REFILL     = 3'd3,
    MEL_CTXU_REFILL_ALL = 3'd4,
    MEL_CTXU_AHEAD      = 3'd5,
    MEL_CTXU_ROLLBACK   = 3'd6
  } mel_ctxu_op_e;

  typedef struct packed {
    mel_ctxu_op_e           op;
    logic [MEL_CSLOT_W-1:0] cslot;
    logic [MEL_JOB_W-1:0]   job;
    logic [31:0]            head_mask;
    logic [MEL_TOK_W-1:0]   tokens;
    logic [3:0]             positions;
    logic [31:0]            host_tag;
    mel_err_e               fault_code;
    mel_ctx_fields_t        fields;
  } mel_ctxu_t;

  typedef struct packed {
    logic [MEL_JOB_W-1:0] job;
    logic                 err;
  } mel_ctxu_rsp_t;

  // completion record request, from mel_sched
  typedef struct packed {
    logic [MEL_JOB_W-1:0]  job;
    logic [1:0]            cq;
    mel_err_e              code;
    logic                  nonfinite;
    mel_rec_kind_e         kind;
    logic [1:0]            sq;
    logic [MEL_RING_W-1:0] sq_index;
    logic [15:0]           ctx;
    logic [2:0]            slot;
    logic [4:0]            head0;
    logic [5:0]            head_count;
    logic [MEL_VER_W-1:0]  version;
    logic [12:0]           tokens;
    logic [31:0]           host_tag;
  } mel_rec_req_t;

  typedef struct packed {
    logic [MEL_JOB_W-1:0] job;
    logic [1:0]           cq;
    logic                 err;
    logic                 dropped;
  } mel_rec_done_t;

  // completion ring slot, from mel_csr
  typedef struct packed {
    logic [MEL_ADDR_W-1:0] addr;
    logic [MEL_RING_W-1:0] index;
    logic                  phase;
    logic                  halted;
  } mel_cq_slot_t;

  // per-job error event, into mel_err
  typedef struct packed {
    logic [MEL_JOB_W-1:0] job;
    mel_err_e             code;
  } mel_job_err_t;

  // state beat index to bank and word of a page
  /* verilator lint_off UNUSEDSIGNAL */  // each dimension uses its own bits of the index
  function automatic logic [3:0] mel_state_bank(input logic [MEL_DSTOFF_W-1:0] beat,
                                                input logic dim128);
    return dim128 ? beat[6:3] : beat[5:2];
  endfunction

  function automatic logic [MEL_TWORD_W-1:0] mel_state_word(input logic [MEL_DSTOFF_W-1:0] beat,
                                                            input logic dim128);
    return dim128 ? {beat[9:7], beat[2:0]} : {2'b00, beat[7:6], beat[1:0]};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ring contexts

  function automatic logic [MEL_AREA_W-1:0] mel_area_count(input logic [MEL_AREA_W-1:0] ring);
    return ring == '0 ? MEL_AREA_W'(2) : ring;
  endfunction

  // areas a job of the given length writes per head
  function automatic logic [MEL_AREA_W-1:0] mel_area_writes(input logic [MEL_AREA_W-1:0] ring,
                                                            input logic [MEL_TOK_W-1:0] tokens);
    logic [MEL_AREA_W-1:0] size;
    size = mel_area_count(ring);
    return tokens < MEL_TOK_W'(size - 1'b1) ? MEL_AREA_W'(tokens) : size - 1'b1;
  endfunction

  // Byte offset of an area in a ring. The stride is a whole number of 4 KiB pages, so only
  // bits [31:12] are multiplied, and the partial products are kept in carry-save form until
  // one 24-bit sum.
  function automatic logic [MEL_AREA_W+31:0] mel_area_offset(input logic [MEL_AREA_W-1:0] area,
                                                             input logic [31:12] stride);
    logic [MEL_AREA_W+19:0] sum;
    logic [MEL_AREA_W+19:0] carry;
    logic [MEL_AREA_W+19:0] term;
    logic [MEL_AREA_W+19:0] next_sum;
    sum   = '0;
    carry = '0;
    for (int b = 0; b < MEL_AREA_W; b++) begin
      term     = area[b] ? (MEL_AREA_W + 20)'(stride) << b : '0;
      next_sum = sum ^ carry ^ term;
      carry    = ((sum & carry) | (sum & term) | (carry & term)) << 1;
      sum      = next_sum;
    end
    return {sum + carry, 12'd0};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // reserved bytes of the entry are ignored on a fill
  function automatic mel_ctx_fields_t mel_entry_fields(input mel_ctx_entry_t entry);
    mel_ctx_fields_t fields;
    fields.area_a       = entry.area_a;
    fields.area_b       = entry.area_b;
    fields.ring         = entry.ring;
    fields.fresh        = entry.fresh;
    fields.state        = entry.state;
    fields.head_count   = entry.head_count;
    fields.dim128       = entry.dim128;
    fields.fault_code   = entry.fault_code;
    fields.host_tag     = entry.host_tag;
    fields.commit_count = entry.commit_count;
    for (int h = 0; h < MEL_MAX_HEADS; h++) begin
      if (entry.ring == '0) begin
        fields.cur[h] = {3'b000, entry.select[h]};
        fields.run[h] = '0;
      end else begin
        fields.cur[h] = h < 8 ? entry.select[4*h+:4] : entry.cur_high[h-8];
        fields.run[h] = entry.run[h];
      end
    end
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic mel_ctx_entry_t mel_fields_entry(input mel_ctx_fields_t fields);
    mel_ctx_entry_t entry;
    entry              = '0;
    entry.area_a       = fields.area_a;
    entry.area_b       = fields.area_b;
    entry.ring         = fields.ring;
    entry.fresh        = fields.fresh;
    entry.state        = fields.state;
    entry.head_count   = fields.head_count;
    entry.dim128       = fields.dim128;
    entry.fault_code   = fields.fault_code;
    entry.host_tag     = fields.host_tag;
    entry.commit_count = fields.commit_count;
    for (int h = 0; h < MEL_MAX_HEADS; h++) begin
      if (fields.ring == '0) begin
        entry.select[h] = fields.cur[h][0];
      end else if (h < 8) begin
        entry.select[4*h+:4] = fields.cur[h];
      end else begin
        entry.cur_high[h-8] = fields.cur[h];
      end
      if (fields.ring != '0) begin
        entry.run[h] = fields.run[h];
      end
    end
    return entry;
  endfunction

  // head record offsets within an area
  localparam int unsigned MEL_HEAD_OFFSET_W = 22;

  function automatic logic [MEL_HEAD_OFFSET_W-1:0] mel_head_state_offset(
      input logic [MEL_HEAD_W-1:0] head);
    return MEL_HEAD_OFFSET_W'({head, 16'd0});
  endfunction

  function automatic logic [MEL_HEAD_OFFSET_W-1:0] mel_head_z_offset(
      input logic [MEL_HEAD_W-1:0] head);
    return MEL_HEAD_OFFSET_W'(MEL_NORM_OFFSET) + MEL_HEAD_OFFSET_W'({head, 9'd0});
  endfunction

  // A register write takes the write data in the bytes that its strobes name and keeps the old
  // value in the others. The mask holds the strobes spread to bits; narrower fields are widened
  // to the register and cut back by the caller.
  function automatic logic [MEL_AXIL_DATA_W-1:0] mel_merge_bytes(
      input logic [MEL_AXIL_DATA_W-1:0] old, input logic [MEL_AXIL_DATA_W-1:0] data,
      input logic [MEL_AXIL_DATA_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

endpackage
