module tb_mel_fifo;

  localparam int unsigned NumLanes = 5;
  localparam int unsigned NumCycles = 6000;
  localparam int unsigned ResetCycle = 2500;
  localparam int unsigned WatchdogCycles = 20000;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  logic [NumLanes-1:0] traffic_ok;

  always #5 clk = ~clk;

  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int unsigned chunk = 0; chunk < 32; chunk++) begin
      bits[32*chunk+:32] = $urandom;
    end
    return bits;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // one lane per depth: single entry, power of two, and neither, then two past 4,096 bits that
  // are kept in a RAM
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    localparam int unsigned Depth = (lane == 0) ? 1 : (lane == 1) ? 4 : (lane == 2) ? 5 : (lane == 3) ? 6 : 8;
    localparam int unsigned Width = (lane < 3) ? 16 : (lane == 3) ? 700 : 1024;

    typedef logic [Width-1:0] word_t;

    logic push_valid = 1'b0;
    logic push_ready;
    word_t push_data = '0;
    logic pop_valid;
    logic pop_ready = 1'b0;
    word_t pop_data;
    logic [$clog2(Depth+1)-1:0] count;

    word_t expected[$];
    int unsigned pops = 0;
    int unsigned full_seen = 0;
    int unsigned push_rate = 2;
    int unsigned pop_rate = 2;

    mel_fifo #(
        .T(word_t),
        .DEPTH(Depth)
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

    always @(posedge clk) begin
      if (!rst_n) begin
        expected.delete();
      end else begin
        // compare against the queue
        if (count !== $bits(count)'(expected.size())) begin
          errors++;
          $error("depth %0d: count %0d, expected %0d", Depth, count, expected.size());
        end
        if (pop_valid !== (expected.size() != 0)) begin
          errors++;
          $error("depth %0d: pop_valid %b with %0d entries", Depth, pop_valid, expected.size());
        end
        if (push_ready !== (expected.size() < Depth)) begin
          errors++;
          $error("depth %0d: push_ready %b with %0d entries", Depth, push_ready, expected.size());
        end
        if (pop_valid && expected.size() != 0 && pop_data !== expected[0]) begin
          errors++;
          $error("depth %0d: popped %h, expected %h", Depth, pop_data, expected[0]);
        end
        if (expected.size() == Depth) full_seen++;

        if (pop_valid && pop_ready) begin
          void'(expected.pop_front());
          pops++;
        end
        if (push_valid && push_ready) expected.push_back(push_data);
      end

      // traffic mix changes every 128 cycles
      if (cycle % 128 == 0) begin
        push_rate = $urandom_range(0, 4);
        pop_rate  = $urandom_range(0, 4);
      end
      if (!push_valid || push_ready) begin
        push_valid <= ($urandom_range(0, 3) < push_rate);
        push_data  <= word_t'(random_bits());
      end
      pop_ready <= ($urandom_range(0, 3) < pop_rate);
    end

    assign traffic_ok[lane] = (pops >= NumCycles / 8) && (full_seen != 0);
  end

  // reset at start and once in mid-traffic, with a falling edge at time 0 so that the RAM lanes
  // read from reset pointers at the first clock
  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < ResetCycle) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (cycle < NumCycles) @(posedge clk);
    if (!(&traffic_ok)) begin
      errors++;
      $error("too little traffic on a lane (%b)", traffic_ok);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "fifo mismatches");
    end
    $finish;
  end

endmodule
