// Depunctured code bits, up to STEPS trellis steps a beat

interface kd_code_if #(
    parameter int unsigned STEPS = 4
);
  import kd_pkg::*;

  logic                     valid;
  logic                     ready;
  logic signed [LLR_W-1:0]  llr_a[STEPS];
  logic signed [LLR_W-1:0]  llr_b[STEPS];
  logic        [2:0]        count;
  logic                     sig_mode;
  logic                     symbol_last;
  kd_sym_tag_t              tag;

  modport src(
      output valid,
      input ready,
      output llr_a,
      output llr_b,
      output count,
      output sig_mode,
      output symbol_last,
      output tag
  );
  modport dst(
      input valid,
      output ready,
      input llr_a,
      input llr_b,
      input count,
      input sig_mode,
      input symbol_last,
      input tag
  );
endinterface
