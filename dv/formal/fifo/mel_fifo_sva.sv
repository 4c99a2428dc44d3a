module mel_fifo_sva #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic push_ready,
    input logic [WIDTH-1:0] push_data,
    input logic pop_valid,
    input logic pop_ready,
    input logic [WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  typedef logic [CountW-1:0] count_t;

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // reference occupancy
  count_t model_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      model_count <= model_count + count_t'(push_fire) - count_t'(pop_fire);
    end
  end

  // one tracked item at a time, a random push picks the next
  logic tracking;
  logic [WIDTH-1:0] tracked_data;
  count_t ahead;
  int unsigned tracked_pops;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      tracked_data <= '0;
      ahead <= '0;
      tracked_pops <= 0;
    end else if (!tracking) begin
      if (push_fire && $urandom_range(0, 3) == 0) begin
        tracking <= 1'b1;
        tracked_data <= push_data;
        ahead <= model_count - count_t'(pop_fire);
      end
    end else if (pop_fire) begin
      if (ahead == '0) begin
        tracking <= 1'b0;
        tracked_pops <= tracked_pops + 1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  // occupancy
  a_count_model :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count)
  else $error("mel_fifo_sva: count %0d, model %0d", count, model_count);

  /* verilator lint_off CMPCONST */  // constant where DEPTH + 1 is a power of two
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) model_count <= count_t'(DEPTH))
  else $error("mel_fifo_sva: occupancy above depth");
  /* verilator lint_on CMPCONST */

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> model_count != count_t'(DEPTH))
  else $error("mel_fifo_sva: push taken while full");

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) model_count != count_t'(DEPTH) |-> push_ready)
  else $error("mel_fifo_sva: push refused with room");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> model_count != '0)
  else $error("mel_fifo_sva: pop offered while empty");

  a_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) model_count != '0 |-> pop_valid)
  else $error("mel_fifo_sva: item held but not offered");

  // order, exactly once
  a_tracked_inside :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> ahead < model_count)
  else $error("mel_fifo_sva: tracked item lost");

  a_tracked_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) tracking && ahead == '0 |->
                   pop_valid && pop_data == tracked_data)
  else $error("mel_fifo_sva: tracked item out of order");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mel_fifo mel_fifo_sva #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH)
) u_fifo_sva (.*);
