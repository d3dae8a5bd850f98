// Placeholder for kd_fft

module kd_fft
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned FFT_LOG2_MAX = 8
)
(
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    kd_win_if.dst window,
    kd_tone_if.src tones
);

endmodule
