module mel_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    output logic push_ready,
    input T push_data,
    output logic pop_valid,
    input logic pop_ready,
    output T pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned RamMinBits = 4096;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  localparam count_t CountFull = count_t'(DEPTH);
  localparam ptr_t PtrLast = ptr_t'(DEPTH - 1);

  logic push_fire;
  logic pop_fire;

  assign push_ready = (count != CountFull);
  assign pop_valid  = (count != '0);
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  // occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push_fire && !pop_fire) begin
      count <= count + 1'b1;
    end else if (pop_fire && !push_fire) begin
      count <= count - 1'b1;
    end
  end

  // storage
  if (DEPTH == 1) begin : g_single
    T entry;

    always_ff @(posedge clk) begin
      if (push_fire) begin
        entry <= push_data;
      end
    end

    assign pop_data = entry;
  end else if ($bits(T) * DEPTH > RamMinBits) begin : g_ram
    ptr_t wr_ptr;
    ptr_t rd_ptr;
    ptr_t rd_ptr_next;
    logic bypass;
    logic bypass_q;
    T bypass_data;
    logic [$bits(T)-1:0] ram_data;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr   <= '0;
        rd_ptr   <= '0;
        bypass_q <= 1'b0;
      end else begin
        if (push_fire) begin
          wr_ptr <= (wr_ptr == PtrLast) ? '0 : wr_ptr + 1'b1;
        end
        rd_ptr   <= rd_ptr_next;
        bypass_q <= bypass;
      end
    end

    // The RAM reads the next head every cycle so that pop_data is ready when count rises. A push
    // that becomes the head at once goes around the RAM, because the RAM does not forward a write.
    assign rd_ptr_next = !pop_fire ? rd_ptr : (rd_ptr == PtrLast) ? '0 : rd_ptr + 1'b1;
    assign bypass = push_fire && wr_ptr == rd_ptr_next;

    always_ff @(posedge clk) begin
      if (bypass) begin
        bypass_data <= push_data;
      end
    end

    mel_ram_1r1w #(
        .WIDTH($bits(T)),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk(clk),
        .wr_en(push_fire),
        .wr_addr(wr_ptr),
        .wr_data(push_data),
        .rd_en(!bypass),
        .rd_addr(rd_ptr_next),
        .rd_data(ram_data)
    );

    assign pop_data = bypass_q ? bypass_data : T'(ram_data);

`ifndef SYNTHESIS
    /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
    if (DEPTH != 2 ** PtrWidth) begin : g_ptr_check
      a_ptr_range :
      assert property (@(posedge clk) disable iff (!rst_n) wr_ptr <= PtrLast && rd_ptr <= PtrLast)
      else $error("mel_fifo: pointer out of range");
    end
    /* verilator lint_on SYNCASYNCNET */
`endif
  end else begin : g_ring
    T storage[DEPTH];
    ptr_t wr_ptr;
    ptr_t rd_ptr;

    // pointers wrap at DEPTH so that any depth works
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
      end else begin
        if (push_fire) begin
          wr_ptr <= (wr_ptr == PtrLast) ? '0 : wr_ptr + 1'b1;
        end
        if (pop_fire) begin
          rd_ptr <= (rd_ptr == PtrLast) ? '0 : rd_ptr + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push_fire) begin
        storage[wr_ptr] <= push_data;
      end
    end

    assign pop_data = storage[rd_ptr];

`ifndef SYNTHESIS
    /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
    if (DEPTH != 2 ** PtrWidth) begin : g_ptr_check
      a_ptr_range :
      assert property (@(posedge clk) disable iff (!rst_n) wr_ptr <= PtrLast && rd_ptr <= PtrLast)
      else $error("mel_fifo: pointer out of range");
    end
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  if (DEPTH + 1 != 2 ** CountWidth) begin : g_count_check
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count <= CountFull)
    else $error("mel_fifo: count %0d above depth %0d", count, DEPTH);
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> count < CountFull)
  else $error("mel_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> count != '0)
  else $error("mel_fifo: pop while empty");

  a_full_blocks_push :
  assert property (@(posedge clk) disable iff (!rst_n) count == CountFull |-> !push_ready)
  else $error("mel_fifo: push_ready asserted while full");

  a_count_up :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && push_fire && !pop_fire |=> count == $past(
      count
  ) + 1'b1)
  else $error("mel_fifo: count missed a push");

  a_count_down :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pop_fire && !push_fire |=> count == $past(
      count
  ) - 1'b1)
  else $error("mel_fifo: count missed a pop");

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ))
  else $error("mel_fifo: head changed while stalled");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
