// Chain sample stream

interface kd_sample_if #(
    parameter int unsigned CHAINS = 2
);
  import kd_pkg::*;

  logic                       valid;
  logic signed [ADC_W-1:0]    re[CHAINS];
  logic signed [ADC_W-1:0]    im[CHAINS];
  logic        [INDEX_W-1:0]  index;

  modport src(output valid, output re, output im, output index);
  modport dst(input valid, input re, input im, input index);
endinterface
