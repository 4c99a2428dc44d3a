module tb_mel_rst_sync;

  localparam int unsigned NumResets = 200;
  localparam int unsigned WatchdogCycles = 50000;

  logic clk = 1'b0;
  logic rst_n_in = 1'b0;
  logic rst_n_out;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned edges_since_release = 0;

  always #5 clk = ~clk;

  mel_rst_sync dut (
      .clk(clk),
      .rst_n_in(rst_n_in),
      .rst_n_out(rst_n_out)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // release must come on exactly the second edge with rst_n_in high
  always @(posedge clk) begin
    #1;
    if (rst_n_in) begin
      edges_since_release++;
      if (rst_n_out !== (edges_since_release >= 2)) begin
        errors++;
        $error("rst_n_out %b after %0d edges out of reset", rst_n_out, edges_since_release);
      end
    end
  end

  // assertion must not wait for a clock
  always @(negedge rst_n_in) begin
    edges_since_release = 0;
    #1;
    if (rst_n_out !== 1'b0) begin
      errors++;
      $error("rst_n_out still high 1 time unit after rst_n_in fell");
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    for (int unsigned i = 0; i < NumResets; i++) begin
      // release and assert between clock edges, never on one
      @(posedge clk);
      #($urandom_range(2, 8));
      rst_n_in = 1'b1;
      repeat ($urandom_range(0, 6)) @(posedge clk);
      @(posedge clk);
      #($urandom_range(2, 8));
      rst_n_in = 1'b0;
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
    #20;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "synchronizer mismatches");
    end
    $finish;
  end

endmodule
