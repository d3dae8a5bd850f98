// Soft bits of one tone

interface kd_llr_if;
  import kd_pkg::*;

  logic                     valid;
  logic                     ready;
  logic signed [LLR_W-1:0]  llr[MAX_BPSCS];
  logic        [3:0]        count;
  logic                     sig_mode;
  logic                     symbol_last;
  kd_sym_tag_t              tag;

  modport src(
      output valid,
      input ready,
      output llr,
      output count,
      output sig_mode,
      output symbol_last,
      output tag
  );
  modport dst(
      input valid,
      output ready,
      input llr,
      input count,
      input sig_mode,
      input symbol_last,
      input tag
  );
endinterface
