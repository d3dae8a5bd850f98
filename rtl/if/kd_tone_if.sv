// FFT output tones, bit-reversed order

interface kd_tone_if #(
    parameter int unsigned CHAINS = 2
);
  import kd_pkg::*;

  logic                     valid;
  logic                     first;
  logic                     last;
  logic        [BIN_W-1:0]  bin;
  logic signed [TONE_W-1:0] re[CHAINS];
  logic signed [TONE_W-1:0] im[CHAINS];
  logic        [3:0]        size_log2;
  logic        [EXP_W-1:0]  exponent;
  kd_sym_tag_t              tag;

  modport src(
      output valid,
      output first,
      output last,
      output bin,
      output re,
      output im,
      output size_log2,
      output exponent,
      output tag
  );
  modport dst(
      input valid,
      input first,
      input last,
      input bin,
      input re,
      input im,
      input size_log2,
      input exponent,
      input tag
  );
endinterface
