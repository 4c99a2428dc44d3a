/* verilator lint_off UNUSEDSIGNAL */  // outputs that no property reads are left open
/* verilator lint_off PROCASSINIT */  // the start flag needs a known first value, which a proof may assume
/* verilator lint_off SYNCASYNCNET */  // rst_n also gates the checks, which is no logic
module mel_fifo_formal #(
    parameter int unsigned DEPTH = 3,
    parameter int unsigned WIDTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic pop_ready,
    input logic track_pick
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [CountW-1:0] count_t;

  logic   push_ready;
  logic   pop_valid;
  word_t  pop_data;
  count_t count;

  mel_fifo #(
      .T(word_t),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data(push_data),
      .pop_valid(pop_valid),
      .pop_ready(pop_ready),
      .pop_data(pop_data),
      .count(count)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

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

  // one tracked item, picked freely among the pushes
  logic   tracking;
  logic   tracked_done;
  word_t  tracked_data;
  count_t ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      tracked_done <= 1'b0;
      tracked_data <= '0;
      ahead <= '0;
    end else if (!tracking && !tracked_done) begin
      if (push_fire && track_pick) begin
        tracking <= 1'b1;
        tracked_data <= push_data;
        ahead <= model_count - count_t'(pop_fire);
      end
    end else if (tracking && pop_fire) begin
      if (ahead == '0) begin
        tracking <= 1'b0;
        tracked_done <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // occupancy
  a_count_model :
  assert property (@(posedge clk) !rst_n || count == model_count);

  /* verilator lint_off CMPCONST */  // constant where DEPTH + 1 is a power of two
  a_count_bound :
  assert property (@(posedge clk) !rst_n || model_count <= count_t'(DEPTH));
  /* verilator lint_on CMPCONST */

  a_no_overflow :
  assert property (@(posedge clk) !rst_n || push_ready == (model_count != count_t'(DEPTH)));

  a_no_underflow :
  assert property (@(posedge clk) !rst_n || pop_valid == (model_count != '0));

  // order, exactly once
  a_tracked_inside :
  assert property (@(posedge clk) !rst_n || !tracking || ahead < model_count);

  a_tracked_in_order :
  assert property (@(posedge clk) !rst_n || !tracking || ahead != '0 ||
                   (pop_valid && pop_data == tracked_data));

  c_tracked_popped :
  cover property (@(posedge clk) rst_n && tracked_done && model_count == count_t'(DEPTH));

endmodule
