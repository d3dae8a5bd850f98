// Combining weights and CSI read port

interface kd_weight_if #(
    parameter int unsigned CHAINS = 2
);
  import kd_pkg::*;

  localparam int unsigned READ_LATENCY = 2;

  logic                       read_enable;
  logic        [BIN_W-1:0]    read_bin;
  logic                       read_valid;
  logic signed [WEIGHT_W-1:0] weight_re[CHAINS];
  logic signed [WEIGHT_W-1:0] weight_im[CHAINS];
  logic        [CSI_W-1:0]    csi;
  logic        [3:0]          weight_shift;
  logic                       estimate_ready;
  logic        [TAG_W-1:0]    estimate_tag;
  logic        [EXP_W-1:0]    estimate_exponent;
  logic                       estimate_smoothed;
  logic        [NOISE_W-1:0]  noise;

  modport eq(
      output read_enable,
      output read_bin,
      input read_valid,
      input weight_re,
      input weight_im,
      input csi,
      input weight_shift,
      input estimate_ready,
      input estimate_tag,
      input estimate_exponent,
      input estimate_smoothed,
      input noise
  );
  modport chest(
      input read_enable,
      input read_bin,
      output read_valid,
      output weight_re,
      output weight_im,
      output csi,
      output weight_shift,
      output estimate_ready,
      output estimate_tag,
      output estimate_exponent,
      output estimate_smoothed,
      output noise
  );
endinterface
