module tb_mel_ram_1r1w;

  import tb_common_pkg::random_bits;

`ifdef MEL_ASAP7_MACROS
  localparam int unsigned NumShapes = 5;
  localparam int unsigned NumCycles = 8000;
`else
  localparam int unsigned NumShapes = 2;
  localparam int unsigned NumCycles = 5000;
`endif
  localparam int unsigned WatchdogCycles = 20000;

  logic clk = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  logic [NumShapes-1:0] lane_done;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // depth and width, then the expected kind, fold, rows and columns of register file macros
  function automatic int unsigned shape(int unsigned lane, int unsigned field);
`ifdef MEL_ASAP7_MACROS
    int unsigned shapes[NumShapes][6] = '{
        '{2048, 32, 1, 2, 16, 1},
        '{200, 40, 0, 1, 7, 1},
        '{64, 130, 0, 1, 2, 3},
        '{64, 512, 1, 1, 1, 8},
        '{256, 512, 1, 1, 4, 8}
    };
`else
    // a power-of-two depth and an odd one, kept in flops
    int unsigned shapes[NumShapes][6] = '{'{64, 40, 0, 0, 0, 0}, '{48, 40, 0, 0, 0, 0}};
`endif
    return shapes[lane][field];
  endfunction

  for (genvar lane = 0; lane < NumShapes; lane++) begin : g_lane
    localparam int unsigned Depth = shape(lane, 0);
    localparam int unsigned Width = shape(lane, 1);
    localparam int unsigned AddrWidth = $clog2(Depth);

    typedef logic [Width-1:0] word_t;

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

`ifdef MEL_ASAP7_MACROS
    initial begin
      if (dut.g_macro.Kind != shape(
              lane, 2
          ) || dut.g_macro.Fold != shape(
              lane, 3
          ) || dut.g_macro.Rows != shape(
              lane, 4
          ) || dut.g_macro.Cols != shape(
              lane, 5
          )) begin
        errors++;
        $error("%0dx%0d: kind %0d, fold %0d, %0d x %0d macros", Depth, Width, dut.g_macro.Kind,
               dut.g_macro.Fold, dut.g_macro.Rows, dut.g_macro.Cols);
      end
    end
`endif

    always @(posedge clk) begin
      int unsigned next_wr;
      int unsigned next_rd;

      // rd_data must show the last read, whether or not rd_en is high now
      if (expected_known) begin
        checks++;
        if (rd_data !== expected) begin
          errors++;
          $error("%0dx%0d: read %h, expected %h", Depth, Width, rd_data, expected);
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
      wr_data <= word_t'(random_bits());
    end

    assign lane_done[lane] = (checks > (NumCycles - Depth) / 2);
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
