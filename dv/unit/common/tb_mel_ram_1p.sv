module tb_mel_ram_1p;

  import tb_common_pkg::random_bits;

`ifdef MEL_ASAP7_MACROS
  localparam int unsigned NumShapes = 8;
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

  // depth and width, then the expected kind, rows and columns of single-port macros
  function automatic int unsigned shape(int unsigned lane, int unsigned field);
`ifdef MEL_ASAP7_MACROS
    // one shape for each macro that can win, since 64x256 and 256x256 never give the least area
    int unsigned shapes[NumShapes][5] = '{
        '{64, 273, 0, 1, 13},
        '{1000, 39, 0, 16, 2},
        '{300, 64, 1, 5, 3},
        '{128, 56, 2, 2, 2},
        '{96, 64, 4, 1, 1},
        '{700, 30, 5, 3, 1},
        '{500, 68, 6, 2, 2},
        '{2048, 39, 8, 1, 1}
    };
`else
    // a power-of-two depth and an odd one, kept in flops
    int unsigned shapes[NumShapes][5] = '{'{32, 72, 0, 0, 0}, '{40, 72, 0, 0, 0}};
`endif
    return shapes[lane][field];
  endfunction

  for (genvar lane = 0; lane < NumShapes; lane++) begin : g_lane
    localparam int unsigned Depth = shape(lane, 0);
    localparam int unsigned Width = shape(lane, 1);
    localparam int unsigned AddrWidth = $clog2(Depth);

    typedef logic [Width-1:0] word_t;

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

`ifdef MEL_ASAP7_MACROS
    initial begin
      if (dut.g_macro.Kind != shape(
              lane, 2
          ) || dut.g_macro.Rows != shape(
              lane, 3
          ) || dut.g_macro.Cols != shape(
              lane, 4
          )) begin
        errors++;
        $error("%0dx%0d: kind %0d, %0d x %0d macros", Depth, Width, dut.g_macro.Kind,
               dut.g_macro.Rows, dut.g_macro.Cols);
      end
    end
`endif

    always @(posedge clk) begin
      // a write or an idle cycle leaves rd_data as it was
      if (expected_known) begin
        checks++;
        if (rd_data !== expected) begin
          errors++;
          $error("%0dx%0d: read %h, expected %h", Depth, Width, rd_data, expected);
        end
      end

      if (en && wr_en) begin
        contents[addr] = wr_data;
      end else if (en) begin
        expected = contents[addr];
        expected_known = 1'b1;
      end

      // the first Depth cycles fill every word
      if (cycle < Depth) begin
        en    <= 1'b1;
        wr_en <= 1'b1;
        addr  <= AddrWidth'(cycle);
      end else begin
        en    <= ($urandom_range(0, 3) != 0);
        wr_en <= ($urandom_range(0, 2) == 0);
        addr  <= AddrWidth'($urandom_range(0, Depth - 1));
      end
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
