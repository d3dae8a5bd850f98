// FFT twiddle multiplier

module kd_fft_multiply #(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned DATA_W = 25,
    parameter int unsigned POSITION_W = 8,
    parameter int unsigned TWIDDLE_W = 18,
    parameter int unsigned TWIDDLE_FRACTION = 16
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         advance,
    input  logic                         in_valid,
    input  logic                         in_first,
    input  logic signed [    DATA_W-1:0] in_re     [CHAINS],
    input  logic signed [    DATA_W-1:0] in_im     [CHAINS],
    output logic        [POSITION_W-1:0] position,
    input  logic signed [ TWIDDLE_W-1:0] twiddle_re,
    input  logic signed [ TWIDDLE_W-1:0] twiddle_im,
    output logic                         out_valid,
    output logic                         out_first,
    output logic signed [    DATA_W-1:0] out_re    [CHAINS],
    output logic signed [    DATA_W-1:0] out_im    [CHAINS]
);

  localparam int unsigned PARTIAL_W = DATA_W + TWIDDLE_W;
  localparam int unsigned PRODUCT_W = PARTIAL_W + 1;
  localparam logic signed [PRODUCT_W-1:0] HALF = PRODUCT_W'(1) <<< (TWIDDLE_FRACTION - 1);

  // Position of the incoming item in its frame
  logic [POSITION_W-1:0] position_q;

  assign position = in_first ? '0 : position_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      position_q <= '0;
    end else if (advance) begin
      position_q <= position;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
    end else if (advance) begin
      out_valid <= in_valid;
      out_first <= in_first;
    end
  end

  // Complex product per chain, rounded back to the data format
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    logic signed [PARTIAL_W-1:0] real_by_real;
    logic signed [PARTIAL_W-1:0] imag_by_imag;
    logic signed [PARTIAL_W-1:0] real_by_imag;
    logic signed [PARTIAL_W-1:0] imag_by_real;
    logic signed [PRODUCT_W-1:0] product_re;
    logic signed [PRODUCT_W-1:0] product_im;
    logic signed [   DATA_W-1:0] rounded_re;
    logic signed [   DATA_W-1:0] rounded_im;

    assign real_by_real = in_re[chain] * twiddle_re;
    assign imag_by_imag = in_im[chain] * twiddle_im;
    assign real_by_imag = in_re[chain] * twiddle_im;
    assign imag_by_real = in_im[chain] * twiddle_re;
    assign product_re   = PRODUCT_W'(real_by_real) - PRODUCT_W'(imag_by_imag);
    assign product_im   = PRODUCT_W'(real_by_imag) + PRODUCT_W'(imag_by_real);
    assign rounded_re   = DATA_W'((product_re + HALF) >>> TWIDDLE_FRACTION);
    assign rounded_im   = DATA_W'((product_im + HALF) >>> TWIDDLE_FRACTION);

    always_ff @(posedge clk) begin
      if (advance && in_valid) begin
        out_re[chain] <= rounded_re;
        out_im[chain] <= rounded_im;
      end
    end
  end

endmodule
