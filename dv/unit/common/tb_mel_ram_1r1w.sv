module tb_mel_ram_1r1w;

  localparam int unsigned Width = 40;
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

  // a power-of-two depth and an odd one
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    localparam int unsigned Depth = (lane == 0) ? 64 : 48;
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic wr_en = 1'b0;
    logic [AddrWidth-1:0] wr_addr = '0;
    word_t wr_data = '0;
    logic rd_en = 1'b0;
    logic [AddrWidth-1:0] rd_addr = '0;
    word_t rd_data;

    word_t contents[Depth];
    bit written[Depth];
    word_t expected;
    bit expected_known = 1'b0;
    int unsigned checks = 0;

    mel_ram_1r1w #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) dut (
        .clk(clk),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    always @(posedge clk) begin
      int unsigned next_wr;
      int unsigned next_rd;

      // rd_data must show the last read, whether or not rd_en is high now
      if (expected_known) begin
        checks++;
        if (rd_data !== expected) begin
          errors++;
          $error("depth %0d: read %h, expected %h", Depth, rd_data, expected);
        end
      end

      if (rd_en && written[rd_addr]) begin
        expected = contents[rd_addr];
        expected_known = 1'b1;
      end else if (rd_en) begin
        expected_known = 1'b0;
      end
      if (wr_en) begin
        contents[wr_addr] = wr_data;
        written[wr_addr]  = 1'b1;
      end

      // the first Depth cycles fill every word
      next_wr = (cycle < Depth) ? cycle : $urandom_range(0, Depth - 1);
      next_rd = $urandom_range(0, Depth - 1);
      wr_en   <= (cycle < Depth) || ($urandom_range(0, 1) == 1);
      rd_en   <= ($urandom_range(0, 2) != 0) && (next_rd != next_wr);
      wr_addr <= AddrWidth'(next_wr);
      rd_addr <= AddrWidth'(next_rd);
      wr_data <= {$urandom, $urandom};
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
