// Every register starts unknown here, as in a gate-level run without a start state. The inputs
// stay idle and at zero, so any unknown control output after reset comes from the design.
module tb_mel_sbuf_reset;
  import mel_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned IdleCycles = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  mel_tile_t arr_rd_data;
  logic spill_ready;
  logic wr_req_valid;
  mel_wr_req_t wr_req;
  logic wr_data_valid;
  mel_wr_data_t wr_data;
  logic spill_done_valid;
  logic [MEL_PAGE_W-1:0] spill_done_page;

  always #5 clk = ~clk;

  mel_sbuf dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .page_setup_valid(1'b0),
      .page_setup      ('0),
      .arr_rd_valid    (1'b0),
      .arr_rd_page     ('0),
      .arr_rd_word     ('0),
      .arr_rd_data     (arr_rd_data),
      .arr_wr_valid    (1'b0),
      .arr_wr_page     ('0),
      .arr_wr_word     ('0),
      .arr_wr_data     ('0),
      .rd_beat_valid   (1'b0),
      .rd_beat         ('0),
      .spill_valid     (1'b0),
      .spill_ready     (spill_ready),
      .spill           ('0),
      .wr_req_valid    (wr_req_valid),
      .wr_req_ready    (1'b0),
      .wr_req          (wr_req),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (1'b0),
      .wr_data         (wr_data),
      .spill_done_valid(spill_done_valid),
      .spill_done_page (spill_done_page)
  );

  logic [3:0] control;

  assign control = {spill_ready, wr_req_valid, wr_data_valid, spill_done_valid};

  // checked from the second reset cycle on, because the reset is asynchronous
  int unsigned unknown_cycles = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 2 && $isunknown(control)) begin
      unknown_cycles <= unknown_cycles + 1;
      if (unknown_cycles < 5) begin
        $display("cycle %0d: control outputs unknown: %b", cycle, control);
      end
    end
  end

  initial begin
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (IdleCycles) @(negedge clk);
    if (unknown_cycles != 0) begin
      $display("TEST FAILED: control outputs unknown in %0d cycles", unknown_cycles);
      $fatal(1, "unknown control outputs");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
