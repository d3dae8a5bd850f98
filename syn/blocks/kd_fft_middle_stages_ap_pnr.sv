// FFT middle stages layout block, access point build
// Written by syn/gen_blocks.py from rtl/fft/kd_fft.sv, not by hand

module kd_fft_middle_stages_ap_pnr
  import kd_pkg::*;
#(
    localparam int unsigned CHAINS = 2,
    localparam int unsigned FFT_LOG2_MAX = 8,
    localparam int unsigned FIXED_SHIFT_MAX = (FFT_LOG2_MAX + 1) / 2,
    localparam int unsigned INTEGER_W = WIN_W + FFT_LOG2_MAX - FIXED_SHIFT_MAX + 1,
    localparam int unsigned FRACTION_W = 6,
    localparam int unsigned DATA_W = INTEGER_W + FRACTION_W,
    localparam int unsigned SIZE_W = 4,
    localparam int unsigned FIRST_CUT = FFT_LOG2_MAX - 6,
    localparam int unsigned SECOND_CUT = FFT_LOG2_MAX - 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     advance,
    input  logic [SIZE_W-1:0]        size_log2,
    input  logic [FFT_LOG2_MAX-1:0]  filled_slots,
    input  logic                     in_valid,
    input  logic                     in_first,
    input  logic signed [DATA_W-1:0] in_re[CHAINS],
    input  logic signed [DATA_W-1:0] in_im[CHAINS],
    output logic                     out_valid,
    output logic                     out_first,
    output logic signed [DATA_W-1:0] out_re[CHAINS],
    output logic signed [DATA_W-1:0] out_im[CHAINS]
);

  kd_fft_stages #(
      .CHAINS(CHAINS),
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .DATA_W(DATA_W),
      .SIZE_W(SIZE_W),
      .FIRST_STAGE(FIRST_CUT),
      .LAST_STAGE(SECOND_CUT)
  ) u_middle_stages (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .advance(advance),
      .size_log2(size_log2),
      .filled_slots(filled_slots),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_re(in_re),
      .in_im(in_im),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_re(out_re),
      .out_im(out_im)
  );

endmodule
