package mel_model_dpi;

  // shadow memory
  import "DPI-C" function void mel_model_reset();
  import "DPI-C" function void mel_model_engine_reset();
  import "DPI-C" function void mel_model_mem_write8(
    input longint unsigned addr,
    input byte unsigned data
  );
  import "DPI-C" function byte unsigned mel_model_mem_read8(input longint unsigned addr);
  import "DPI-C" function void mel_model_mem_write32(
    input longint unsigned addr,
    input int unsigned data
  );
  import "DPI-C" function int unsigned mel_model_mem_read32(input longint unsigned addr);

  // mirrored configuration
  import "DPI-C" function void mel_model_set_ctx_table_base(input longint unsigned base);
  import "DPI-C" function void mel_model_set_num_contexts(input int count);
  import "DPI-C" function void mel_model_profile_set(
    input int slot,
    input int version,
    input int unsigned param0,
    input int unsigned eps_bits
  );
  import "DPI-C" function void mel_model_profile_set_table(
    input int slot,
    input int version,
    input int index,
    input int unsigned value
  );
  import "DPI-C" function void mel_model_inject_read_error(
    input longint unsigned addr_lo,
    input longint unsigned addr_hi,
    input int resp
  );
  import "DPI-C" function void mel_model_inject_write_error(
    input longint unsigned addr_lo,
    input longint unsigned addr_hi,
    input int resp
  );
  import "DPI-C" function void mel_model_inject_entry_write_error(
    input longint unsigned addr_lo,
    input longint unsigned addr_hi,
    input int resp,
    input int lands,
    input int count
  );
  import "DPI-C" function void mel_model_inject_entry_write_error_after(
    input longint unsigned addr_lo,
    input longint unsigned addr_hi,
    input int resp,
    input int lands,
    input int count,
    input int skip
  );
  import "DPI-C" function void mel_model_clear_errors();

  // execution
  import "DPI-C" function int mel_model_run_job(
    input int unsigned desc[16],
    input int version,
    output int unsigned record[4]
  );
  import "DPI-C" function int mel_model_run_cmd(
    input int unsigned cmd[8],
    output int unsigned record[4]
  );
  import "DPI-C" function int mel_model_run_cmd_desc(
    input int unsigned desc[16],
    input int ring,
    input int index,
    output int unsigned record[4]
  );
  import "DPI-C" function int mel_model_abort_cmd(
    input int unsigned cmd[8],
    output int unsigned record[4]
  );
  import "DPI-C" function int mel_model_context_state(input int ctx);
  import "DPI-C" function int mel_model_job_ahead(
    input int unsigned desc[16],
    input int apply,
    output int unsigned entry[16]
  );
  import "DPI-C" function int mel_model_job_spills(
    input int unsigned tag,
    output int unsigned entry[16],
    output int unsigned fields[4]
  );

  // arithmetic
  import "DPI-C" function int unsigned mel_model_fp_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned mel_model_fp_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned mel_model_fp_fma(
    input int unsigned a,
    input int unsigned b,
    input int unsigned c
  );
  import "DPI-C" function int unsigned mel_model_bf16_to_fp32(input int unsigned h);
  import "DPI-C" function int unsigned mel_model_fp32_to_bf16(
    input int unsigned f,
    input int mode
  );
  import "DPI-C" function int unsigned mel_model_exp(input int unsigned g);
  import "DPI-C" function int unsigned mel_model_fmap(
    input int unsigned x,
    input int kind,
    input int slot,
    input int version
  );
  import "DPI-C" function int unsigned mel_model_recip(input int unsigned d);

  // e4m3
  import "DPI-C" function int unsigned mel_model_fp8_widen(input int unsigned b);
  import "DPI-C" function int unsigned mel_model_fp8_input(
    input int unsigned b,
    input int unsigned scale
  );
  import "DPI-C" function void mel_model_fp8_row_begin();
  import "DPI-C" function void mel_model_fp8_row_add(input int unsigned o);
  import "DPI-C" function int mel_model_fp8_row_exp();
  import "DPI-C" function int unsigned mel_model_fp8_narrow(
    input int unsigned o,
    input int s,
    input int round_tz
  );
  import "DPI-C" function int unsigned mel_model_fp8_scale_word(input int s);

endpackage
