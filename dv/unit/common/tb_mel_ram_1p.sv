module tb_mel_ram_1p;

  localparam int unsigned Width = 72;
  localparam int unsigned NumCycles = 5000;
  localparam int unsigned WatchdogCycles = 20000;

  typedef logic [Width-1:0] word_t;

  logic clk = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  logic [1:0] lane_done;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    localparam int unsigned Depth = (lane == 0) ? 32 : 40;
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic en = 1'b0;
    logic wr_en = 1'b0;
    logic [AddrWidth-1:0] addr = '0;
    word_t wr_data = '0;
    word_t rd_data;

    word_t contents[Depth];
    word_t expected;
    bit expected_known = 1'b0;
    int unsigned checks = 0;

    mel_ram_1p #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) dut (
        .clk(clk),
        .en(en),
        .wr_en(wr_en),
        .addr(addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );

    always @(posedge clk) begin
      // a write or an idle cycle leaves rd_data as it was
      if (expected_known) begin
        checks++;
        if (rd_data !== expected) begin
          errors++;
          $error("depth %0d: read %h, expected %h", Depth, rd_data, expected);
        end
      end

      if (en && wr_en) begin
        contents[addr] = wr_data;
      end else if (en) begin
        expected = contents[addr];
        expected_known = 1'b1;
      end

      if (cycle < Depth) begin
        en    <= 1'b1;
        wr_en <= 1'b1;
        addr  <= AddrWidth'(cycle);
      end else begin
        en    <= ($urandom_range(0, 3) != 0);
        wr_en <= ($urandom_range(0, 2) == 0);
        addr  <= AddrWidth'($urandom_range(0, Depth - 1));
      end
      wr_data <= {$urandom, $urandom, $urandom};
    end

    assign lane_done[lane] = (checks > NumCycles / 2);
  end

  initial begin
    while (cycle < NumCycles) @(posedge clk);
    if (!(&lane_done)) begin
      errors++;
      $error("too few reads checked (%b)", lane_done);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "ram mismatches");
    end
    $finish;
  end

endmodule
