module mel_ctx_store
  import mel_pkg::*;
#(
    parameter type fields_t = mel_ctx_fields_t,
    parameter int unsigned ReadPorts = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      write_valid,
    input  logic    [MEL_CSLOT_W-1:0] write_line,
    input  fields_t                   write_fields,
    input  logic    [MEL_CSLOT_W-1:0] read_line   [ReadPorts],
    output fields_t                   read_fields [ReadPorts]
);

  localparam int unsigned Lines = MEL_CACHE_ENTRIES;
  localparam int unsigned Width = $bits(fields_t);

  // one copy per read port, all written alike
  for (genvar port = 0; port < ReadPorts; port++) begin : g_copy
    logic                collide;
    logic                forward_q;
    fields_t             forward_fields_q;
    logic    [Width-1:0] ram_data;

    // the RAM does not forward a write to a read of the same line in one cycle, so that read is
    // dropped and the written value is returned from a register instead
    assign collide = write_valid && (write_line == read_line[port]);

    mel_ram_1r1w #(
        .WIDTH(Width),
        .DEPTH(Lines)
    ) u_ram (
        .clk    (clk),
        .wr_en  (write_valid),
        .wr_addr(write_line),
        .wr_data(write_fields),
        .rd_en  (!collide),
        .rd_addr(read_line[port]),
        .rd_data(ram_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        forward_q <= 1'b0;
      end else begin
        forward_q <= collide;
      end
    end

    always_ff @(posedge clk) begin
      if (collide) begin
        forward_fields_q <= write_fields;
      end
    end

    assign read_fields[port] = forward_q ? forward_fields_q : fields_t'(ram_data);
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  // reference copy
  fields_t                   shadow         [    Lines];
  logic    [      Lines-1:0] shadow_written;
  logic    [MEL_CSLOT_W-1:0] read_line_q    [ReadPorts];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_written <= '0;
    end else if (write_valid) begin
      shadow_written[write_line] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      shadow[write_line] <= write_fields;
    end
    read_line_q <= read_line;
  end

  for (genvar port = 0; port < ReadPorts; port++) begin : g_read_check
    a_read_current :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && shadow_written[read_line_q[port]] |-> read_fields[port] == shadow[read_line_q[port]])
    else
      $error("mel_ctx_store: port %0d returned stale fields of line %0d", port, read_line_q[port]);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
