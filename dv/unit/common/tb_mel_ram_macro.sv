module tb_mel_ram_macro;

  localparam int unsigned NumCycles = 8000;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned NumTwoPort = 5;
  localparam int unsigned NumOnePort = 3;

  logic clk = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  logic [NumTwoPort-1:0] two_port_done;
  logic [NumOnePort-1:0] one_port_done;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int unsigned chunk = 0; chunk < 32; chunk++) begin
      bits[32*chunk+:32] = $urandom;
    end
    return bits;
  endfunction

  // expected layout, as kind, fold, rows and columns of register file macros
  function automatic int unsigned two_port_shape(int unsigned lane, int unsigned field);
    int unsigned shapes[NumTwoPort][6] = '{
        '{2048, 32, 2, 2, 8, 1},
        '{200, 40, 2, 1, 2, 1},
        '{64, 130, 0, 1, 2, 3},
        '{64, 512, 1, 1, 1, 8},
        '{256, 512, 2, 1, 2, 8}
    };
    return shapes[lane][field];
  endfunction

  // expected layout, as kind, rows and columns of single-port macros
  function automatic int unsigned one_port_shape(int unsigned lane, int unsigned field);
    int unsigned shapes[NumOnePort][5] = '{
        '{64, 273, 0, 1, 13},
        '{1000, 39, 0, 16, 2},
        '{300, 64, 1, 5, 3}
    };
    return shapes[lane][field];
  endfunction

  // two-port wrappers
  for (genvar lane = 0; lane < NumTwoPort; lane++) begin : g_two_port
    localparam int unsigned Depth = two_port_shape(lane, 0);
    localparam int unsigned Width = two_port_shape(lane, 1);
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

    initial begin
      if (dut.g_macro.Kind != two_port_shape(
              lane, 2
          ) || dut.g_macro.Fold != two_port_shape(
              lane, 3
          ) || dut.g_macro.Rows != two_port_shape(
              lane, 4
          ) || dut.g_macro.Cols != two_port_shape(
              lane, 5
          )) begin
        errors++;
        $error("%0dx%0d: kind %0d, fold %0d, %0d x %0d macros", Depth, Width, dut.g_macro.Kind,
               dut.g_macro.Fold, dut.g_macro.Rows, dut.g_macro.Cols);
      end
    end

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

      next_wr = (cycle < Depth) ? cycle : $urandom_range(0, Depth - 1);
      next_rd = $urandom_range(0, Depth - 1);
      wr_en   <= (cycle < Depth) || ($urandom_range(0, 1) == 1);
      rd_en   <= ($urandom_range(0, 2) != 0) && (next_rd != next_wr);
      wr_addr <= AddrWidth'(next_wr);
      rd_addr <= AddrWidth'(next_rd);
      wr_data <= word_t'(random_bits());
    end

    assign two_port_done[lane] = (checks > (NumCycles - Depth) / 2);
  end

  // single-port wrappers
  for (genvar lane = 0; lane < NumOnePort; lane++) begin : g_one_port
    localparam int unsigned Depth = one_port_shape(lane, 0);
    localparam int unsigned Width = one_port_shape(lane, 1);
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

    initial begin
      if (dut.g_macro.Kind != one_port_shape(
              lane, 2
          ) || dut.g_macro.Rows != one_port_shape(
              lane, 3
          ) || dut.g_macro.Cols != one_port_shape(
              lane, 4
          )) begin
        errors++;
        $error("%0dx%0d: kind %0d, %0d x %0d macros", Depth, Width, dut.g_macro.Kind,
               dut.g_macro.Rows, dut.g_macro.Cols);
      end
    end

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

    assign one_port_done[lane] = (checks > (NumCycles - Depth) / 2);
  end

  initial begin
    while (cycle < NumCycles) @(posedge clk);
    if (!(&two_port_done) || !(&one_port_done)) begin
      errors++;
      $error("too few reads checked (%b, %b)", two_port_done, one_port_done);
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
