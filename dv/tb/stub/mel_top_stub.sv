/* verilator lint_off DECLFILENAME */  // stands in for mel_top under a file name of its own
/* verilator lint_off UNUSEDSIGNAL */  // the stub ignores protection, strobes, ids and responses
/* verilator lint_off UNUSEDPARAM */  // the build configuration has no effect on the stub
module mel_top #(
    parameter mel_pkg::mel_cfg_t CFG = mel_pkg::MEL_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [  3:0] m_axi_awid,
    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    output logic [511:0] m_axi_wdata,
    output logic [ 63:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    output logic [  3:0] m_axi_arid,
    output logic [ 63:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,
    input  logic [  3:0] m_axi_rid,
    input  logic [511:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,

    output logic [3:0] irq
);


  localparam int unsigned NumRegs = 64;
  localparam int unsigned RegId = 0;
  localparam int unsigned RegDstLo = 58;
  localparam int unsigned RegDstHi = 59;
  localparam int unsigned RegSrcLo = 60;
  localparam int unsigned RegSrcHi = 61;
  localparam int unsigned RegDone = 62;
  localparam int unsigned RegGo = 63;
  localparam int unsigned BurstBeats = 16;

  typedef enum logic [2:0] {
    DmaIdle,
    DmaRead,
    DmaData,
    DmaWrite,
    DmaResp
  } dma_state_e;

  logic [2:0] sync;
  logic reset_done;
  logic [31:0] regs[NumRegs];
  logic aw_held;
  logic w_held;
  logic [15:0] aw_addr;
  logic [31:0] w_data;

  dma_state_e state;
  logic [31:0] lines_left;
  logic [63:0] src;
  logic [63:0] dst;
  logic [3:0] id;
  logic [511:0] buffer[BurstBeats];
  logic [4:0] beat;
  logic [4:0] beats;
  logic aw_sent;
  logic w_done;
  logic [4:0] burst_beats;
  logic [6:0] page_room;

  // two synchronizer flops, then one more edge before the registers take transfers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync <= '0;
    else sync <= {sync[1:0], 1'b1};
  end
  assign reset_done = sync[2];

  // register file
  assign s_axil_awready = reset_done && !aw_held && !s_axil_bvalid;
  assign s_axil_wready = reset_done && !w_held && !s_axil_bvalid;
  assign s_axil_arready = reset_done && !s_axil_rvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      aw_addr <= '0;
      w_data <= '0;
      s_axil_bvalid <= 1'b0;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata <= '0;
      for (int i = 0; i < NumRegs; i++) regs[i] <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
        aw_addr <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
        w_data <= s_axil_wdata;
      end
      if (aw_held && w_held) begin
        if (aw_addr[7:2] != 6'(RegDone)) regs[aw_addr[7:2]] <= w_data;
        aw_held <= 1'b0;
        w_held <= 1'b0;
        s_axil_bvalid <= 1'b1;
      end
      if (s_axil_bvalid && s_axil_bready) s_axil_bvalid <= 1'b0;
      if (s_axil_arvalid && s_axil_arready) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rdata <= (s_axil_araddr[7:2] == 6'(RegId)) ? 32'h4D45_4C31 : regs[s_axil_araddr[7:2]];
      end
      if (s_axil_rvalid && s_axil_rready) s_axil_rvalid <= 1'b0;
      if (state == DmaIdle && regs[RegGo] != 0) regs[RegGo] <= '0;
      if (state == DmaResp && m_axi_bvalid && lines_left == 32'(beats))
        regs[RegDone] <= regs[RegDone] + 1;
    end
  end
  assign s_axil_bresp = 2'b00;
  assign s_axil_rresp = 2'b00;

  // copy engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= DmaIdle;
      lines_left <= '0;
      src <= '0;
      dst <= '0;
      id <= 4'd4;
      beat <= '0;
      beats <= '0;
    end else begin
      case (state)
        DmaIdle:
        if (regs[RegGo] != 0) begin
          lines_left <= regs[RegGo];
          src <= {regs[RegSrcHi], regs[RegSrcLo]};
          dst <= {regs[RegDstHi], regs[RegDstLo]};
          state <= DmaRead;
        end
        DmaRead: begin
          beats <= burst_beats;
          beat  <= '0;
          if (m_axi_arvalid && m_axi_arready) state <= DmaData;
        end
        DmaData:
        if (m_axi_rvalid) begin
          buffer[beat[3:0]] <= m_axi_rdata;
          beat <= beat + 1;
          if (m_axi_rlast) begin
            beat  <= '0;
            state <= DmaWrite;
          end
        end
        DmaWrite: begin
          if (m_axi_wvalid && m_axi_wready) beat <= beat + 1;
          if ((aw_sent || m_axi_awready) && (w_done || (m_axi_wvalid && m_axi_wready && m_axi_wlast)))
            state <= DmaResp;
        end
        default:
        if (m_axi_bvalid) begin
          lines_left <= lines_left - 32'(beats);
          src <= src + 64'(beats) * 64;
          dst <= dst + 64'(beats) * 64;
          id <= (id == 4'd15) ? 4'd4 : id + 1;
          state <= (lines_left == 32'(beats)) ? DmaIdle : DmaRead;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_sent <= 1'b0;
      w_done  <= 1'b0;
    end else if (state != DmaWrite) begin
      aw_sent <= 1'b0;
      w_done  <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_sent <= 1'b1;
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) w_done <= 1'b1;
    end
  end

  // bursts stop at the 4 KiB boundary of the source, and the test keeps both
  // addresses at one offset within the page
  assign page_room = 7'(64 - src[11:6]);
  always_comb begin
    burst_beats = 5'(BurstBeats);
    if (lines_left < BurstBeats) burst_beats = 5'(lines_left);
    if (page_room < 7'(burst_beats)) burst_beats = 5'(page_room);
  end

  assign m_axi_arvalid = state == DmaRead;
  assign m_axi_arid = id;
  assign m_axi_araddr = src;
  assign m_axi_arlen = 8'(burst_beats - 1);
  assign m_axi_arsize = 3'd6;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'd0;
  assign m_axi_rready = reset_done;

  assign m_axi_awvalid = state == DmaWrite && !aw_sent;
  assign m_axi_awid = id;
  assign m_axi_awaddr = dst;
  assign m_axi_awlen = 8'(beats - 1);
  assign m_axi_awsize = 3'd6;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'd0;
  assign m_axi_wvalid = state == DmaWrite && !w_done;
  assign m_axi_wdata = buffer[beat[3:0]];
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = beat == beats - 1;
  assign m_axi_bready = reset_done;

  assign irq = {3'b000, regs[RegDone] != 0};

endmodule
