module tb_model_dpi;
  import mel_model_dpi::*;

  localparam longint unsigned CtxBase = 64'h1000_0000;
  localparam longint unsigned AreaA = 64'h2000_0000;
  localparam longint unsigned AreaB = 64'h2040_0000;
  localparam longint unsigned TensorBase = 64'h4000_0000;
  localparam longint unsigned OutputBase = TensorBase + 64'h40_0000;
  localparam int unsigned WatchdogCycles = 10000;

  logic clk;
  int   errors = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  task automatic expect_equal(string what, int unsigned seen, int unsigned expected);
    if (seen !== expected) begin
      errors++;
      $error("%s: seen %h, expected %h", what, seen, expected);
    end
  endtask

  function automatic void fill_descriptor(output int unsigned desc[16], input int unsigned tag);
    desc = '{default: 0};
    desc[1] = 32'h0001_0100;
    desc[2] = tag;
    for (int tensor = 0; tensor < 5; tensor++) begin
      desc[4+2*tensor] = 32'(TensorBase + 64'h10_0000 * longint'(tensor));
    end
    desc[14] = 32'h0001_0000;
    desc[15] = 32'd128;
  endfunction

  initial begin
    int unsigned cmd[8];
    int unsigned desc[16];
    int unsigned record[4];
    int code;

    // element operations
    expect_equal("mul", mel_model_fp_mul(32'h3FC0_0000, 32'h4000_0000), 32'h4040_0000);
    expect_equal("add tie to even", mel_model_fp_add(32'h3F80_0000, 32'h3380_0000), 32'h3F80_0000);
    expect_equal("fma tie broken by addend", mel_model_fp_fma(
                 32'h3F80_0003, 32'h3FC0_0000, 32'h0D80_0000), 32'h3FC0_0005);
    expect_equal("mul flush", mel_model_fp_mul(32'h0080_0000, 32'h3F00_0000), 32'h0000_0000);
    expect_equal("exp of zero", mel_model_exp(32'h8000_0000), 32'h3F80_0000);
    expect_equal("exp of -inf", mel_model_exp(32'hFF80_0000), 32'h0000_0000);
    expect_equal("narrow tie", mel_model_fp32_to_bf16(32'h3F81_8000, 0), 32'h3F82);
    expect_equal("narrow toward zero", mel_model_fp32_to_bf16(32'h3F81_8000, 1), 32'h3F81);
    expect_equal("widen nan", mel_model_bf16_to_fp32(32'hFF81), 32'h7FC0_0000);

    // e4m3 conversions
    expect_equal("e4m3 widen max", mel_model_fp8_widen(32'h7E), 32'h43E0_0000);
    expect_equal("e4m3 widen subnormal", mel_model_fp8_widen(32'h81), 32'hBB00_0000);
    expect_equal("e4m3 input", mel_model_fp8_input(32'h38, 32'h4040_0000), 32'h4040_0000);
    mel_model_fp8_row_begin();
    mel_model_fp8_row_add(32'hC3E0_0001);
    mel_model_fp8_row_add(32'h7FC0_0000);
    expect_equal("e4m3 row exponent", 32'(mel_model_fp8_row_exp()), 32'd1);
    expect_equal("e4m3 narrow", mel_model_fp8_narrow(32'h43E0_0000, 1, 0), 32'h76);
    expect_equal("e4m3 narrow tie", mel_model_fp8_narrow(32'h4198_0000, 0, 0), 32'h5A);
    expect_equal("e4m3 narrow toward zero", mel_model_fp8_narrow(32'h4198_0000, 0, 1), 32'h59);
    expect_equal("e4m3 narrow -inf", mel_model_fp8_narrow(32'hFF80_0000, 0, 0), 32'hFF);
    expect_equal("e4m3 scale word", mel_model_fp8_scale_word(-126), 32'h0080_0000);

    // one context of two heads, dimension 64
    mel_model_reset();
    mel_model_set_ctx_table_base(CtxBase);
    mel_model_profile_set(0, 3, 32'h0000_0000, 32'h3A83_126F);
    cmd  = '{32'd4, 32'(AreaA), 0, 32'(AreaB), 0, 32'h0000_0202, 32'h55, 32'h1};
    code = mel_model_run_cmd(cmd, record);
    expect_equal("reset code", 32'(code), 0);
    expect_equal("reset record kind", record[1], 32'h0000_1000);

    // q = k = e0 and v = (2, 3, 0, ...), so S row 0 and the output are v
    mel_model_mem_write32(TensorBase, 32'h0000_3F80);
    mel_model_mem_write32(TensorBase + 64'h10_0000, 32'h0000_3F80);
    mel_model_mem_write32(TensorBase + 64'h20_0000, 32'h4040_4000);
    fill_descriptor(desc, 32'hCAFE);
    desc[0] = 32'd4;
    code = mel_model_run_job(desc, 3, record);
    expect_equal("job code", 32'(code), 0);
    expect_equal("record tag", record[0], 32'hCAFE);
    expect_equal("record status", record[1], 0);
    expect_equal("record fields", record[2], 32'h0100_0004);
    expect_equal("record version", record[3], 32'h0001_0003);
    expect_equal("output", mel_model_mem_read32(OutputBase), 32'h4040_4000);
    expect_equal("state row 0", mel_model_mem_read32(AreaB), 32'h4000_0000);
    expect_equal("state row 0 column 1", mel_model_mem_read32(AreaB + 4), 32'h4040_0000);
    expect_equal("z", mel_model_mem_read32(AreaB + 32 * 65536), 32'h3F80_0000);
    expect_equal("select", mel_model_mem_read32(CtxBase + 4 * 64 + 16), 32'h1);
    expect_equal("fresh", mel_model_mem_read32(CtxBase + 4 * 64 + 20), 32'hFFFF_FFFE);
    expect_equal("commit count", mel_model_mem_read32(CtxBase + 4 * 64 + 32), 32'h1);

    // an output write error faults the context and keeps the select
    mel_model_inject_write_error(OutputBase, OutputBase + 64, 2);
    code = mel_model_run_job(desc, 3, record);
    expect_equal("error code", 32'(code), 32'h15);
    expect_equal("error state", mel_model_mem_read32(CtxBase + 4 * 64 + 24) & 32'hFF00_0003,
                 32'h1500_0003);
    expect_equal("error select", mel_model_mem_read32(CtxBase + 4 * 64 + 16), 32'h1);
    mel_model_clear_errors();

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1, "%0d mismatches", errors);
    end
    $finish;
  end

endmodule
