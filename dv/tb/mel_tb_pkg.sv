package mel_tb_pkg;

  localparam int unsigned TableWords = 192;

  // context command opcodes
  localparam bit [3:0] CmdReset = 4'd1;
  localparam bit [3:0] CmdDelete = 4'd2;
  localparam bit [3:0] CmdSuspend = 4'd3;
  localparam bit [3:0] CmdResume = 4'd4;
  localparam bit [3:0] CmdMigrate = 4'd5;
  localparam bit [3:0] CmdInvalidate = 4'd6;
  localparam bit [3:0] CmdRollback = 4'd7;
  localparam bit [3:0] OpcodeExt = 4'd15;

  // completion codes
  localparam bit [7:0] CodeOk = 8'h00;
  localparam bit [7:0] CodeBadDesc = 8'h01;
  localparam bit [7:0] CodeBadAlign = 8'h05;
  localparam bit [7:0] CodeBadCmd = 8'h07;
  localparam bit [7:0] CodeCtxInvalid = 8'h08;
  localparam bit [7:0] CodeCtxSuspended = 8'h09;
  localparam bit [7:0] CodeCtxFaulted = 8'h0A;
  localparam bit [7:0] CodeRollbackRange = 8'h0D;
  localparam bit [7:0] CodeDescRead = 8'h10;
  localparam bit [7:0] CodeCtxRead = 8'h11;
  localparam bit [7:0] CodeInputRead = 8'h13;
  localparam bit [7:0] CodeStateWrite = 8'h14;
  localparam bit [7:0] CodeOutputWrite = 8'h15;
  localparam bit [7:0] CodeTableWrite = 8'h16;
  localparam bit [7:0] CodeAborted = 8'h18;
  localparam bit [7:0] CodeSqHalted = 8'h19;

  typedef struct {
    bit          is_cmd;
    bit          from_ring;
    int unsigned words[16];
    int          ring;
    int unsigned index;
    int unsigned tag;
    int          ctx;
    int          slot;
    int unsigned version_lo;
    bit          may_abort;
    longint      submitted;
    int          expect_code;
    bit          skip_entry;
    bit          unchecked;
    bit          data_undefined;
    // a pair carries its extension slot, and a stray slot is one fetched alone
    bit          has_ext;
    int unsigned ext[16];
    bit          stray;
    bit          split_ok;
    bit          bad_desc_ok;
    // the model runs it and its record is compared, its entry and areas only by the test
    bit          state_at_end;
  } job_t;

  typedef struct {
    int              heads;
    bit              dim128;
    int              ring;
    longint unsigned area_a;
    longint unsigned area_b;
    int              areas;
  } ctx_t;

  typedef struct {
    int unsigned param0;
    int unsigned eps;
    int unsigned table_words[TableWords];
  } profile_t;

endpackage
