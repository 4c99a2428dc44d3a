module mel_csr_cq
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type rec_done_t = mel_rec_done_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // register access
    /* verilator lint_off UNUSEDSIGNAL */  // word addresses, the low bits are zero
    input  logic         [MEL_AXIL_ADDR_W-1:0] reg_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [MEL_AXIL_DATA_W-1:0] reg_rdata,
    input  logic                               reg_wr_valid,
    input  logic         [MEL_AXIL_DATA_W-1:0] reg_wr_data,
    input  logic         [     MEL_RING_W-1:0] reg_wr_head,
    input  logic         [     MEL_RING_W-1:0] reg_wr_head_mask,
    // credits for the fetch path
    input  logic                               claim_valid,
    input  logic         [                1:0] claim_cq,
    input  logic         [                1:0] credit_return   [MEL_NUM_CQ],
    output logic         [     MEL_NUM_CQ-1:0] credit_ok,
    output logic         [     MEL_NUM_CQ-1:0] credit_ready,
    output logic         [     MEL_NUM_CQ-1:0] faulted,
    // record slots
    output mel_cq_slot_t                       cq_slot         [MEL_NUM_CQ],
    input  logic                               cq_take_valid,
    input  logic         [                1:0] cq_take,
    input  logic                               rec_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the job is not needed for ring state
    input  rec_done_t                          rec_done,
    /* verilator lint_on UNUSEDSIGNAL */
    // interrupts
    input  logic                               fatal,
    output logic         [     MEL_NUM_CQ-1:0] irq
);

  localparam int unsigned Rings = MEL_NUM_CQ;
  localparam int unsigned IndexW = MEL_RING_W;
  localparam int unsigned SizeW = MEL_RING_W + 1;
  localparam int unsigned ClaimW = $clog2(CFG.num_jobs + 1) + 1;
  localparam int unsigned TimerW = 24;
  localparam int unsigned DropW = 16;
  localparam logic [MEL_AXIL_ADDR_W-1:0] RegionBase = 16'h0200;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [SizeW-1:0] size_t;
  typedef logic [ClaimW-1:0] claim_t;

  // register offsets within a ring
  localparam logic [4:0] OffBaseLo = 5'h00;
  localparam logic [4:0] OffBaseHi = 5'h04;
  localparam logic [4:0] OffSize = 5'h08;
  localparam logic [4:0] OffTail = 5'h0C;
  localparam logic [4:0] OffHead = 5'h10;
  localparam logic [4:0] OffIrqCount = 5'h14;
  localparam logic [4:0] OffIrqTimer = 5'h18;
  localparam logic [4:0] OffStatus = 5'h1C;

  logic   [      63:6] base         [Rings];
  logic   [       3:0] size_log2    [Rings];
  index_t              tail         [Rings];
  index_t              head         [Rings];
  index_t              wptr         [Rings];
  logic                tail_phase   [Rings];
  logic                wptr_phase   [Rings];
  logic   [IndexW-1:0] irq_count    [Rings];
  logic   [TimerW-1:0] irq_timer    [Rings];
  logic                irq_enable   [Rings];
  logic   [TimerW-1:0] timer        [Rings];
  logic                clear_pending[Rings];
  logic   [ DropW-1:0] dropped      [Rings];
  claim_t              claims       [Rings];
  claim_t              inflight     [Rings];
  logic   [ Rings-1:0] fault_flag;

  // register decode
  logic                in_region;
  logic   [       1:0] reg_ring;
  logic   [       4:0] reg_offset;
  logic   [ Rings-1:0] write_ring;

  assign in_region  = reg_addr[MEL_AXIL_ADDR_W-1:7] == RegionBase[MEL_AXIL_ADDR_W-1:7];
  assign reg_ring   = reg_addr[6:5];
  assign reg_offset = {reg_addr[4:2], 2'b00};

  always_comb begin
    write_ring = '0;
    if (reg_wr_valid && in_region) begin
      write_ring[reg_ring] = 1'b1;
    end
  end

  // ring geometry
  index_t mask[Rings];
  index_t pending[Rings];
  size_t used[Rings];
  logic nonempty[Rings];

  always_comb begin
    for (int n = 0; n < Rings; n++) begin
      mask[n] = (size_log2[n] > 4'd12) ? '1 : index_t'((size_t'(1) << size_log2[n]) - 1'b1);
      pending[n] = (tail[n] - head[n]) & mask[n];
      used[n] = size_t'(pending[n]) + size_t'(claims[n]);
      nonempty[n] = pending[n] != '0;
      credit_ok[n] = used[n] < size_t'(mask[n]);
    end
  end

  assign faulted = fault_flag;

  // events per ring
  logic [Rings-1:0] claim_hit;
  logic [Rings-1:0] take_hit;
  logic [Rings-1:0] done_hit;
  logic [Rings-1:0] publish;
  logic [Rings-1:0] restart;

  always_comb begin
    for (int n = 0; n < Rings; n++) begin
      claim_hit[n] = claim_valid && claim_cq == 2'(n);
      take_hit[n]  = cq_take_valid && cq_take == 2'(n);
      done_hit[n]  = rec_done_valid && rec_done.cq == 2'(n);
      publish[n]   = done_hit[n] && !rec_done.dropped && !rec_done.err && !fault_flag[n];
      restart[n]   = clear_pending[n] && inflight[n] == '0;
    end
  end

  // write bytes at register width
  logic [MEL_AXIL_DATA_W-1:0] head_wide;
  logic [MEL_AXIL_DATA_W-1:0] head_mask_wide;

  assign head_wide      = MEL_AXIL_DATA_W'(reg_wr_head);
  assign head_mask_wide = MEL_AXIL_DATA_W'(reg_wr_head_mask);

  // registered credit for the fetch path
  logic   [Rings-1:0] head_write;
  logic   [Rings-1:0] size_write;
  index_t             head_written   [Rings];
  index_t             pending_written[Rings];
  logic   [Rings-1:0] credit_written;
  logic   [Rings-1:0] credit_ready_q;

  // The head that a write leaves is merged here from the ring's own head and the strobed write
  // bytes. reg_wr_data carries the same value, but through the read of the whole register file,
  // which in front of the ring arithmetic was the latest path of the unit.
  always_comb begin
    for (int n = 0; n < Rings; n++) begin
      head_write[n] = write_ring[n] && reg_offset == OffHead;
      size_write[n] = write_ring[n] && reg_offset == OffSize;
      head_written[n] =
          index_t'(mel_merge_bytes(MEL_AXIL_DATA_W'(head[n]), head_wide, head_mask_wide));
      pending_written[n] = (tail[n] - head_written[n]) & mask[n];
      credit_written[n] = size_t'(pending_written[n]) + size_t'(claims[n]) < size_t'(mask[n]);
    end
  end

  // The credit is formed from the next head with the current tail and claims, which never
  // overstates the room, and keeps the ring arithmetic out of the fetch arbitration. A claim or a
  // size write withholds it for a cycle, in which a claim leaves the fetch path busy anyway.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_ready_q <= '0;
    end else begin
      for (int n = 0; n < Rings; n++) begin
        credit_ready_q[n] <= (head_write[n] ? credit_written[n] : credit_ok[n]) && !claim_hit[n]
            && !size_write[n];
      end
    end
  end

  assign credit_ready = credit_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < Rings; n++) begin
        base[n]          <= '0;
        size_log2[n]     <= '0;
        tail[n]          <= '0;
        head[n]          <= '0;
        wptr[n]          <= '0;
        tail_phase[n]    <= 1'b1;
        wptr_phase[n]    <= 1'b1;
        irq_count[n]     <= '0;
        irq_timer[n]     <= '0;
        irq_enable[n]    <= 1'b0;
        timer[n]         <= '0;
        fault_flag[n]    <= 1'b0;
        clear_pending[n] <= 1'b0;
        dropped[n]       <= '0;
        claims[n]        <= '0;
        inflight[n]      <= '0;
      end
    end else begin
      for (int n = 0; n < Rings; n++) begin
        // host writes
        if (write_ring[n]) begin
          unique case (reg_offset)
            OffBaseLo: base[n][31:6] <= reg_wr_data[31:6];
            OffBaseHi: base[n][63:32] <= reg_wr_data;
            OffSize: size_log2[n] <= reg_wr_data[3:0];
            OffHead: head[n] <= reg_wr_data[IndexW-1:0];
            OffIrqCount: irq_count[n] <= reg_wr_data[IndexW-1:0];
            OffIrqTimer: begin
              irq_timer[n]  <= reg_wr_data[TimerW-1:0];
              irq_enable[n] <= reg_wr_data[31];
            end
            OffStatus: begin
              if (reg_wr_data[0] && fault_flag[n]) begin
                clear_pending[n] <= 1'b1;
              end
            end
            default: ;
          endcase
        end

        // credits
        claims[n] <= claims[n] + claim_t'(claim_hit[n]) - claim_t'(done_hit[n]) -
            claim_t'(credit_return[n]);
        inflight[n] <= inflight[n] + claim_t'(take_hit[n])
            - claim_t'(done_hit[n] && !rec_done.dropped);

        // write pointer
        if (take_hit[n]) begin
          wptr[n] <= (wptr[n] + 1'b1) & mask[n];
          if (wptr[n] == mask[n]) begin
            wptr_phase[n] <= !wptr_phase[n];
          end
        end

        // tail over acknowledged records
        if (publish[n]) begin
          tail[n] <= (tail[n] + 1'b1) & mask[n];
          if (tail[n] == mask[n]) begin
            tail_phase[n] <= !tail_phase[n];
          end
        end

        // fault, drops and restart
        if (done_hit[n] && fault_flag[n]) begin
          if (dropped[n] != '1) begin
            dropped[n] <= dropped[n] + 1'b1;
          end
        end else if (done_hit[n] && rec_done.err) begin
          fault_flag[n] <= 1'b1;
        end
        if (restart[n]) begin
          fault_flag[n]    <= 1'b0;
          clear_pending[n] <= 1'b0;
          dropped[n]       <= '0;
          wptr[n]          <= tail[n];
          wptr_phase[n]    <= tail_phase[n];
        end

        // coalescing timer
        if (head_write[n]) begin
          timer[n] <= '0;
        end else if (!nonempty[n]) begin
          timer[n] <= '0;
        end else if (timer[n] != irq_timer[n] && irq_timer[n] != '0) begin
          timer[n] <= timer[n] + 1'b1;
        end
      end
    end
  end

  // The slot address adds the write pointer to the low base bits only and selects between the
  // upper base bits and their increment on the carry, to keep the long carry off the pointer path.
  localparam int unsigned SlotTop = IndexW + 4;

  logic [63:SlotTop] base_upper_inc[Rings];
  logic [SlotTop:6] slot_low[Rings];

  always_comb begin
    for (int n = 0; n < Rings; n++) begin
      base_upper_inc[n] = base[n][63:SlotTop] + 1'b1;
      slot_low[n] = {1'b0, base[n][SlotTop-1:6]} + {1'b0, wptr[n][IndexW-1:2]};
    end
  end

  // slots and interrupts
  always_comb begin
    for (int n = 0; n < Rings; n++) begin
      index_t threshold;
      logic   count_hit;
      logic   timer_hit;
      cq_slot[n].addr = {slot_low[n][SlotTop] ? base_upper_inc[n] : base[n][63:SlotTop],
                         slot_low[n][SlotTop-1:6], wptr[n][1:0], 4'b0};
      cq_slot[n].index = wptr[n];
      cq_slot[n].phase = wptr_phase[n];
      cq_slot[n].halted = fault_flag[n];
      threshold = (irq_count[n] == '0) ? index_t'(1) : irq_count[n];
      count_hit = pending[n] >= threshold;
      timer_hit = irq_timer[n] != '0 && timer[n] == irq_timer[n];
      irq[n] = fatal || (irq_enable[n] && nonempty[n] && (count_hit || timer_hit));
    end
  end

  // register read
  always_comb begin
    reg_rdata = '0;
    if (in_region) begin
      unique case (reg_offset)
        OffBaseLo: reg_rdata = {base[reg_ring][31:6], 6'b0};
        OffBaseHi: reg_rdata = base[reg_ring][63:32];
        OffSize: reg_rdata = {28'b0, size_log2[reg_ring]};
        OffTail: reg_rdata = {20'b0, tail[reg_ring]};
        OffHead: reg_rdata = {20'b0, head[reg_ring]};
        OffIrqCount: reg_rdata = {20'b0, irq_count[reg_ring]};
        OffIrqTimer: reg_rdata = {irq_enable[reg_ring], 7'b0, irq_timer[reg_ring]};
        OffStatus: reg_rdata = {dropped[reg_ring], 15'b0, fault_flag[reg_ring]};
        default: reg_rdata = '0;
      endcase
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  for (genvar n = 0; n < Rings; n++) begin : g_check
    a_claim_room :
    assert property (@(posedge clk) disable iff (!rst_n) claim_hit[n] |-> credit_ok[n])
    else $error("mel_csr_cq: ring %0d claimed with no free slot", n);

    a_credit_ready :
    assert property (@(posedge clk) disable iff (!rst_n) credit_ready[n] |-> credit_ok[n])
    else $error("mel_csr_cq: ring %0d offers a credit it does not have", n);

    a_done_claimed :
    assert property (@(posedge clk) disable iff (!rst_n) done_hit[n] |-> claims[n] != '0)
    else $error("mel_csr_cq: ring %0d record done with no claim", n);

    // a credit is returned only by an entry that was claimed and will write no record
    a_return_claimed :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_return[n] != '0 |-> 32'(claims[n]) >= 32'(inflight[n]) + 32'(credit_return[n]))
    else $error("mel_csr_cq: ring %0d returned a credit it had not claimed", n);

    a_take_claimed :
    assert property (@(posedge clk) disable iff (!rst_n) take_hit[n] |-> claims[n] > inflight[n])
    else $error("mel_csr_cq: ring %0d slot taken with no claim", n);

    a_take_live :
    assert property (@(posedge clk) disable iff (!rst_n) take_hit[n] |-> !fault_flag[n])
    else $error("mel_csr_cq: ring %0d slot taken while faulted", n);

    a_drop_faulted :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_hit[n] && rec_done.dropped |-> fault_flag[n])
    else $error("mel_csr_cq: ring %0d record dropped while not faulted", n);

    a_done_inflight :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_hit[n] && !rec_done.dropped |-> inflight[n] != '0)
    else $error("mel_csr_cq: ring %0d record done with nothing in flight", n);

    a_head_merge :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_write[n] |-> reg_wr_data[IndexW-1:0] == head_written[n])
    else $error("mel_csr_cq: ring %0d head merged as %03h", n, head_written[n]);

    a_used_bound :
    assert property (@(posedge clk) disable iff (!rst_n) used[n] <= size_t'(mask[n]))
    else $error("mel_csr_cq: ring %0d holds more records than slots", n);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
