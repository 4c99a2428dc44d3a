package mel_tb_pkg;

  localparam int unsigned TableWords = 192;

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
