module mel_csr
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type alloc_t = mel_alloc_t,
    parameter type rd_req_t = mel_rd_req_t,
    parameter type rd_done_t = mel_rd_done_t,
    parameter type rec_done_t = mel_rec_done_t,
    parameter type profw_t = mel_profw_t,
    parameter type ext_req_t = mel_ext_req_t,
    parameter type ext_rsp_t = mel_ext_rsp_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // axi-lite subordinate
    input  logic                                   s_axil_awvalid,
    output logic                                   s_axil_awready,
    input  logic             [MEL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic             [                2:0] s_axil_awprot,
    input  logic                                   s_axil_wvalid,
    output logic                                   s_axil_wready,
    input  logic             [MEL_AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic             [                3:0] s_axil_wstrb,
    output logic                                   s_axil_bvalid,
    input  logic                                   s_axil_bready,
    output logic             [                1:0] s_axil_bresp,
    input  logic                                   s_axil_arvalid,
    output logic                                   s_axil_arready,
    input  logic             [MEL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic             [                2:0] s_axil_arprot,
    output logic                                   s_axil_rvalid,
    input  logic                                   s_axil_rready,
    output logic             [MEL_AXIL_DATA_W-1:0] s_axil_rdata,
    output logic             [                1:0] s_axil_rresp,
    // engine control and status
    output mel_ctrl_t                              ctrl,
    input  logic                                   fatal,
    input  logic                                   rd_idle,
    input  logic                                   wr_idle,
    input  logic                                   sched_idle,
    input  logic                                   perf_array_busy,
    input  logic                                   perf_r_beat,
    input  logic                                   perf_w_beat,
    output logic             [     MEL_NUM_CQ-1:0] irq,
    // job-table allocation
    input  logic                                   alloc_ready,
    input  logic             [      MEL_JOB_W-1:0] alloc_idx,
    output logic                                   alloc_valid,
    output alloc_t                                 alloc,
    output logic             [     MEL_NUM_SQ-1:0] sq_halted,
    input  logic                                   ext_req_valid,
    input  ext_req_t                               ext_req,
    output logic                                   ext_rsp_valid,
    output ext_rsp_t                               ext_rsp,
    input  logic                                   drop_valid,
    input  logic             [      MEL_JOB_W-1:0] drop_job,
    // descriptor fetch
    output logic                                   rd_req_valid,
    input  logic                                   rd_req_ready,
    output rd_req_t                                rd_req,
    input  logic                                   rd_done_valid,
    input  rd_done_t                               rd_done,
    // completion rings
    output mel_cq_slot_t                           cq_slot          [   MEL_NUM_CQ],
    input  logic                                   cq_take_valid,
    input  logic             [                1:0] cq_take,
    input  logic                                   rec_done_valid,
    input  rec_done_t                              rec_done,
    // profile staging and commit
    output logic                                   profw_valid,
    output profw_t                                 profw,
    output logic                                   prof_commit_valid,
    output logic             [     MEL_SLOT_W-1:0] prof_commit_slot,
    input  mel_prof_status_t                       prof_status      [MEL_NUM_SLOTS],
    input  mel_prof_params_t                       prof_staging     [MEL_NUM_SLOTS]
);

  localparam logic [31:0] IdValue = 32'h4D45_4C31;
  localparam logic [31:0] WatchdogReset = 32'h0010_0000;
  localparam int unsigned CmdCountW = $clog2(MEL_CMD_DEPTH + 1);

  // global register addresses
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrId = 16'h0000;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrConfig = 16'h0004;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrCtrl = 16'h0008;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrStatus = 16'h000C;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrCtxBaseLo = 16'h0010;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrCtxBaseHi = 16'h0014;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrWatchdog = 16'h0018;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrPerfCycles = 16'h0020;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrPerfArrayBusy = 16'h0024;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrPerfRBeats = 16'h0028;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrPerfWBeats = 16'h002C;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrPerfCtrl = 16'h0030;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrCmdCtx = 16'h0300;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrCmdAreaALo = 16'h0304;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrCmdAreaAHi = 16'h0308;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrCmdAreaBLo = 16'h030C;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrCmdAreaBHi = 16'h0310;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrCmdConfig = 16'h0314;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrCmdTag = 16'h0318;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrCmdPost = 16'h031C;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrCmdStatus = 16'h0320;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrProfSlot = 16'h0400;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrProfParam0 = 16'h0404;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrProfEps = 16'h0408;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrProfTableIndex = 16'h040C;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrProfTableData = 16'h0410;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrProfCommit = 16'h0414;
  localparam logic [MEL_AXIL_ADDR_W-1:0] AddrProfStatus = 16'h0440;

  // protection and the byte offset within a register are ignored
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // ready outputs rise one cycle after the internal reset ends
  logic ports_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_open <= 1'b0;
    end else begin
      ports_open <= 1'b1;
    end
  end

  // axi-lite channels
  logic                       aw_full;
  logic [MEL_AXIL_ADDR_W-1:0] aw_addr;
  logic                       w_full;
  logic [MEL_AXIL_DATA_W-1:0] w_data;
  logic [                3:0] w_strb;
  logic                       ar_full;
  logic [MEL_AXIL_ADDR_W-1:0] ar_addr;
  logic                       write_go;
  logic                       read_go;
  logic [MEL_AXIL_ADDR_W-1:0] access_addr;
  logic [MEL_AXIL_DATA_W-1:0] access_rdata;
  logic [MEL_AXIL_DATA_W-1:0] write_value;
  logic [MEL_AXIL_DATA_W-1:0] byte_mask;
  logic                       write_error;

  assign s_axil_awready = ports_open && !aw_full && !s_axil_bvalid;
  assign s_axil_wready  = ports_open && !w_full && !s_axil_bvalid;
  assign s_axil_arready = ports_open && !ar_full && !s_axil_rvalid;

  // one register access per cycle, and a write goes ahead of a read
  assign write_go       = aw_full && w_full && !s_axil_bvalid;
  assign read_go        = ar_full && !write_go && !s_axil_rvalid;
  assign access_addr    = write_go ? aw_addr : ar_addr;

  assign byte_mask      = {{8{w_strb[3]}}, {8{w_strb[2]}}, {8{w_strb[1]}}, {8{w_strb[0]}}};
  assign write_value    = (access_rdata & ~byte_mask) | (w_data & byte_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full       <= 1'b0;
      aw_addr       <= '0;
      w_full        <= 1'b0;
      w_data        <= '0;
      w_strb        <= '0;
      ar_full       <= 1'b0;
      ar_addr       <= '0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= MEL_RESP_OKAY;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full <= 1'b1;
        aw_addr <= {s_axil_awaddr[MEL_AXIL_ADDR_W-1:2], 2'b00};
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full <= 1'b1;
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_full <= 1'b1;
        ar_addr <= {s_axil_araddr[MEL_AXIL_ADDR_W-1:2], 2'b00};
      end

      if (write_go) begin
        aw_full       <= 1'b0;
        w_full        <= 1'b0;
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= write_error ? MEL_RESP_SLVERR : MEL_RESP_OKAY;
      end else if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end

      if (read_go) begin
        ar_full       <= 1'b0;
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= access_rdata;
      end else if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  assign s_axil_rresp = MEL_RESP_OKAY;

  // global registers
  logic        enable;
  logic        quiesce;
  logic [63:6] ctx_base;
  logic [31:0] watchdog_limit;
  logic [31:0] perf_cycles;
  logic [31:0] perf_array;
  logic [31:0] perf_r;
  logic [31:0] perf_w;
  logic        perf_clear;

  // PERF_CTRL reads 0, so the clear is taken from the write bytes and not from the
  // read-modify-write, whose register read would sit in front of the counters
  assign perf_clear = write_go && aw_addr == AddrPerfCtrl && w_data[0] && w_strb[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable         <= 1'b0;
      quiesce        <= 1'b0;
      ctx_base       <= '0;
      watchdog_limit <= WatchdogReset;
    end else if (write_go) begin
      if (aw_addr == AddrCtrl) begin
        enable  <= write_value[0];
        quiesce <= write_value[1];
      end
      if (aw_addr == AddrCtxBaseLo) begin
        ctx_base[31:6] <= write_value[31:6];
      end
      if (aw_addr == AddrCtxBaseHi) begin
        ctx_base[63:32] <= write_value;
      end
      if (aw_addr == AddrWatchdog) begin
        watchdog_limit <= write_value;
      end
    end
  end

  // perf counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_cycles <= '0;
      perf_array  <= '0;
      perf_r      <= '0;
      perf_w      <= '0;
    end else if (perf_clear) begin
      perf_cycles <= '0;
      perf_array  <= '0;
      perf_r      <= '0;
      perf_w      <= '0;
    end else begin
      perf_cycles <= perf_cycles + 1'b1;
      perf_array  <= perf_array + 32'(perf_array_busy);
      perf_r      <= perf_r + 32'(perf_r_beat);
      perf_w      <= perf_w + 32'(perf_w_beat);
    end
  end

  assign ctrl.enable         = enable;
  assign ctrl.quiesce        = quiesce;
  assign ctrl.ctx_table_base = {ctx_base, 6'b0};
  assign ctrl.watchdog_limit = watchdog_limit;

  // command assembly and queue
  logic            [         15:0] cmd_ctx;
  logic            [        63:12] cmd_area_a;
  logic            [        63:12] cmd_area_b;
  mel_cmd_config_t                 cmd_config;
  mel_cmd_config_t                 cmd_config_written;
  logic            [         31:0] cmd_tag;
  logic                            cmd_post;
  logic                            cmd_push_ready;
  mel_cmd_t                        cmd_push;
  logic                            cmd_head_valid;
  mel_cmd_t                        cmd_head;
  logic                            cmd_pop;
  logic            [CmdCountW-1:0] cmd_count;

  assign cmd_post    = write_go && aw_addr == AddrCmdPost;
  assign write_error = cmd_post && !cmd_push_ready;

  // reserved bits of CMD_CONFIG read 0
  always_comb begin
    cmd_config_written       = mel_cmd_config_t'(write_value);
    cmd_config_written.rsvd0 = '0;
    cmd_config_written.rsvd1 = '0;
    cmd_config_written.rsvd2 = '0;
    cmd_config_written.rsvd3 = '0;
  end

  always_comb begin
    cmd_push            = '0;
    cmd_push.op         = mel_cmd_op_e'(write_value[3:0]);
    cmd_push.cq         = write_value[5:4];
    cmd_push.all        = write_value[8];
    cmd_push.new_areas  = cmd_config.new_areas;
    cmd_push.ctx        = cmd_ctx;
    cmd_push.area_a     = {cmd_area_a, 12'b0};
    cmd_push.area_b     = {cmd_area_b, 12'b0};
    cmd_push.head_count = cmd_config.head_count;
    cmd_push.dim128     = cmd_config.dim128;
    cmd_push.ring       = cmd_config.ring;
    cmd_push.head0      = cmd_config.head0;
    cmd_push.positions  = cmd_config.positions;
    cmd_push.tag        = cmd_tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ctx    <= '0;
      cmd_area_a <= '0;
      cmd_area_b <= '0;
      cmd_config <= '0;
      cmd_tag    <= '0;
    end else if (write_go) begin
      if (aw_addr == AddrCmdCtx) begin
        cmd_ctx <= write_value[15:0];
      end
      if (aw_addr == AddrCmdAreaALo) begin
        cmd_area_a[31:12] <= write_value[31:12];
      end
      if (aw_addr == AddrCmdAreaAHi) begin
        cmd_area_a[63:32] <= write_value;
      end
      if (aw_addr == AddrCmdAreaBLo) begin
        cmd_area_b[31:12] <= write_value[31:12];
      end
      if (aw_addr == AddrCmdAreaBHi) begin
        cmd_area_b[63:32] <= write_value;
      end
      if (aw_addr == AddrCmdConfig) begin
        cmd_config <= cmd_config_written;
      end
      if (aw_addr == AddrCmdTag) begin
        cmd_tag <= write_value;
      end
    end
  end

  mel_fifo #(
      .T    (mel_cmd_t),
      .DEPTH(MEL_CMD_DEPTH)
  ) u_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmd_post),
      .push_ready(cmd_push_ready),
      .push_data (cmd_push),
      .pop_valid (cmd_head_valid),
      .pop_ready (cmd_pop),
      .pop_data  (cmd_head),
      .count     (cmd_count)
  );

  // profile staging
  logic [MEL_SLOT_W-1:0] prof_slot;
  logic [           7:0] table_index;
  logic                  param0_write;
  logic                  eps_write;
  logic                  table_write;
  logic                  commit_write;

  assign param0_write = write_go && aw_addr == AddrProfParam0;
  assign eps_write    = write_go && aw_addr == AddrProfEps;
  assign table_write  = write_go && aw_addr == AddrProfTableData;
  assign commit_write = write_go && aw_addr == AddrProfCommit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prof_slot         <= '0;
      table_index       <= '0;
      profw_valid       <= 1'b0;
      profw             <= '0;
      prof_commit_valid <= 1'b0;
      prof_commit_slot  <= '0;
    end else begin
      if (write_go && aw_addr == AddrProfSlot) begin
        prof_slot <= write_value[MEL_SLOT_W-1:0];
      end
      if (write_go && aw_addr == AddrProfTableIndex) begin
        table_index <= write_value[7:0];
      end else if (table_write) begin
        table_index <= table_index + 1'b1;
      end

      profw_valid <= param0_write || eps_write || table_write;
      if (param0_write || eps_write || table_write) begin
        profw.slot <= prof_slot;
        profw.kind <= param0_write ? MEL_PROFW_PARAM0 : eps_write ? MEL_PROFW_EPS : MEL_PROFW_TABLE;
        profw.index <= table_index;
        profw.data <= write_value;
      end

      prof_commit_valid <= commit_write;
      if (commit_write) begin
        prof_commit_slot <= write_value[MEL_SLOT_W-1:0];
      end
    end
  end

  // rings
  logic [MEL_AXIL_DATA_W-1:0] fetch_rdata;
  logic [MEL_AXIL_DATA_W-1:0] cq_rdata;
  logic [     MEL_NUM_CQ-1:0] credit_ready;
  logic [     MEL_NUM_CQ-1:0] cq_faulted;
  logic                       claim_valid;
  logic [                1:0] claim_cq;
  logic                       fetch_busy;
  logic [                1:0] credit_return[MEL_NUM_CQ];

  mel_csr_fetch #(
      .CFG       (CFG),
      .alloc_t   (alloc_t),
      .rd_req_t  (rd_req_t),
      .rd_done_t (rd_done_t),
      .rec_done_t(rec_done_t),
      .ext_req_t (ext_req_t),
      .ext_rsp_t (ext_rsp_t)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .quiesce        (quiesce),
      .reg_addr       (access_addr),
      .reg_rdata      (fetch_rdata),
      .reg_wr_valid   (write_go),
      .reg_wr_data    (write_value),
      .reg_wr_low     (w_data[MEL_RING_W-1:0]),
      .reg_wr_low_mask(byte_mask[MEL_RING_W-1:0]),
      .cmd_valid      (cmd_head_valid),
      .cmd            (cmd_head),
      .cmd_pop        (cmd_pop),
      .credit_ready   (credit_ready),
      .cq_faulted     (cq_faulted),
      .claim_valid    (claim_valid),
      .claim_cq       (claim_cq),
      .alloc_ready    (alloc_ready),
      .alloc_idx      (alloc_idx),
      .alloc_valid    (alloc_valid),
      .alloc          (alloc),
      .sq_halted      (sq_halted),
      .ext_req_valid  (ext_req_valid),
      .ext_req        (ext_req),
      .ext_rsp_valid  (ext_rsp_valid),
      .ext_rsp        (ext_rsp),
      .drop_valid     (drop_valid),
      .drop_job       (drop_job),
      .credit_return  (credit_return),
      .rd_req_valid   (rd_req_valid),
      .rd_req_ready   (rd_req_ready),
      .rd_req         (rd_req),
      .rd_done_valid  (rd_done_valid),
      .rd_done        (rd_done),
      .rec_done_valid (rec_done_valid),
      .rec_done       (rec_done),
      .busy           (fetch_busy)
  );

  mel_csr_cq #(
      .CFG       (CFG),
      .rec_done_t(rec_done_t)
  ) u_cq (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_addr        (access_addr),
      .reg_rdata       (cq_rdata),
      .reg_wr_valid    (write_go),
      .reg_wr_data     (write_value),
      .reg_wr_head     (w_data[MEL_RING_W-1:0]),
      .reg_wr_head_mask(byte_mask[MEL_RING_W-1:0]),
      .claim_valid     (claim_valid),
      .claim_cq        (claim_cq),
      .credit_return   (credit_return),
      /* verilator lint_off PINCONNECTEMPTY */  // fetch takes the registered credit
      .credit_ok       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .credit_ready    (credit_ready),
      .faulted         (cq_faulted),
      .cq_slot         (cq_slot),
      .cq_take_valid   (cq_take_valid),
      .cq_take         (cq_take),
      .rec_done_valid  (rec_done_valid),
      .rec_done        (rec_done),
      .fatal           (fatal),
      .irq             (irq)
  );

  // register read
  logic                                   idle;
  logic             [MEL_AXIL_DATA_W-1:0] global_rdata;
  mel_prof_params_t                       staging;
  /* verilator lint_off UNUSEDSIGNAL */  // committed is the same as a nonzero version
  mel_prof_status_t                       slot_status;
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle        = sched_idle && rd_idle && wr_idle && !fetch_busy && !cmd_head_valid;
  assign staging     = prof_staging[prof_slot];
  assign slot_status = prof_status[access_addr[4:2]];

  always_comb begin
    global_rdata = '0;
    unique case (access_addr)
      AddrId: global_rdata = IdValue;
      AddrConfig: global_rdata = {8'(CFG.num_jobs), 8'(CFG.num_pages), 16'(CFG.num_ctx)};
      AddrCtrl: global_rdata = {30'b0, quiesce, enable};
      AddrStatus: global_rdata = {28'b0, wr_idle, rd_idle, fatal, idle};
      AddrCtxBaseLo: global_rdata = {ctx_base[31:6], 6'b0};
      AddrCtxBaseHi: global_rdata = ctx_base[63:32];
      AddrWatchdog: global_rdata = watchdog_limit;
      AddrPerfCycles: global_rdata = perf_cycles;
      AddrPerfArrayBusy: global_rdata = perf_array;
      AddrPerfRBeats: global_rdata = perf_r;
      AddrPerfWBeats: global_rdata = perf_w;
      AddrCmdCtx: global_rdata = {16'b0, cmd_ctx};
      AddrCmdAreaALo: global_rdata = {cmd_area_a[31:12], 12'b0};
      AddrCmdAreaAHi: global_rdata = cmd_area_a[63:32];
      AddrCmdAreaBLo: global_rdata = {cmd_area_b[31:12], 12'b0};
      AddrCmdAreaBHi: global_rdata = cmd_area_b[63:32];
      AddrCmdConfig: global_rdata = cmd_config;
      AddrCmdTag: global_rdata = cmd_tag;
      AddrCmdStatus: global_rdata = 32'(MEL_CMD_DEPTH) - 32'(cmd_count);
      AddrProfSlot: global_rdata = 32'(prof_slot);
      AddrProfParam0:
      global_rdata = {
        22'b0,
        staging.fp8_out,
        staging.fp8_in,
        staging.round_tz,
        staging.norm_en,
        staging.gating,
        staging.fmap,
        1'b0,
        staging.dim128
      };
      AddrProfEps: global_rdata = staging.eps;
      AddrProfTableIndex: global_rdata = {24'b0, table_index};
      default: begin
        if (access_addr[MEL_AXIL_ADDR_W-1:5] == AddrProfStatus[MEL_AXIL_ADDR_W-1:5]) begin
          global_rdata = {
            slot_status.old_count,
            slot_status.superseded,
            3'b0,
            slot_status.pending,
            slot_status.version
          };
        end
      end
    endcase
  end

  assign access_rdata = global_rdata | fetch_rdata | cq_rdata;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("mel_csr: write response dropped while waiting");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ))
  else $error("mel_csr: read response dropped while waiting");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_awready)
  else $error("mel_csr: address accepted while a write response waits");

  a_perf_clear_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_go && aw_addr == AddrPerfCtrl |-> perf_clear == write_value[0])
  else $error("mel_csr: counter clear differs from the written value");

  a_cmd_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_post && !write_error |-> cmd_push_ready)
  else $error("mel_csr: command pushed into a full queue");

  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
      !alloc_valid && !rd_req_valid)
  else $error("mel_csr: handshake output high in reset");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
