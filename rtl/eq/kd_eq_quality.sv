// Format and quality report

module kd_eq_quality
  import kd_pkg::*;
#(
    parameter int unsigned NOISE_SCALE_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // Tones at the input
    input logic    tone_valid,
    input logic    tone_first,
    input kd_sym_e tone_symbol,

    // Scaled tones
    input logic             scaled_valid,
    input logic             scaled_data_used,
    input logic [CSI_W-1:0] scaled_csi,

    // Fitted symbol
    input logic                            applying,
    input logic                            fit_sig,
    input logic                            fit_narrow,
    input kd_sym_tag_t                     fit_tag,
    input logic        [       NSYM_W-1:0] n_sym,
    input logic                            long_format,
    input logic        [NOISE_SCALE_W-1:0] fit_scale,
    input logic signed [        SFO_W-1:0] fit_sfo,

    kd_eq_status_if.eq status
);

  localparam int unsigned CSI_MANTISSA_W = 12;
  localparam int unsigned CSI_EXPONENT_W = CSI_W - CSI_MANTISSA_W;
  localparam int unsigned CSI_LINEAR_W = CSI_MANTISSA_W + (1 << CSI_EXPONENT_W) - 1;
  localparam int unsigned CSI_SUM_W = 48;
  localparam int unsigned LOG_FRACTION_W = 8;
  localparam int unsigned LOG_W = 16;
  localparam int unsigned CSI_COUNT_W = 16;
  // Fraction bits of the CSI (Q10.6) and of the noise scale together
  localparam int unsigned PRODUCT_FRACTION_W = 6 + NOISE_SCALE_W - 8;

  logic                   ppdu_start;
  logic                   last_data;
  logic [  CSI_SUM_W-1:0] csi_sum;
  logic [CSI_COUNT_W-1:0] csi_count;

  // CSI of the estimator, a 12-bit mantissa with a 4-bit exponent, in Q10.6 units
  function automatic logic [CSI_LINEAR_W-1:0] csi_linear(logic [CSI_W-1:0] code);
    return CSI_LINEAR_W'(code[CSI_MANTISSA_W-1:0]) << code[CSI_W-1-:CSI_EXPONENT_W];
  endfunction

  assign ppdu_start = enable && tone_valid && tone_first && tone_symbol == SYM_SIG1;
  assign last_data  = !fit_sig && NSYM_W'(fit_tag.data_index) == n_sym - 1'b1;

  // Report the format after SIG2 and the quality after the last data symbol
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      status.format_valid <= 1'b0;
      status.quality_valid <= 1'b0;
      status.format <= FMT_SHORT;
      status.snr <= '0;
      status.sfo <= '0;
      status.tag <= '0;
    end else if (enable) begin
      status.format_valid  <= 1'b0;
      status.quality_valid <= 1'b0;
      if (applying && fit_tag.sym == SYM_SIG2) begin
        status.format_valid <= 1'b1;
        status.format <= fit_narrow ? FMT_1M : long_format ? FMT_LONG : FMT_SHORT;
        status.tag <= fit_tag.tag;
      end
      if (applying && last_data) begin
        status.quality_valid <= 1'b1;
        status.snr <= snr_estimate(csi_sum, csi_count, fit_scale);
        status.sfo <= fit_sfo;
        status.tag <= fit_tag.tag;
      end
    end
  end

  // Mean CSI times the scale in dB, Q6.2, from base-2 logarithms with eight fraction bits
  function automatic logic [SNR_W-1:0] snr_estimate(logic [CSI_SUM_W-1:0] total,
                                                    logic [CSI_COUNT_W-1:0] count,
                                                    logic [NOISE_SCALE_W-1:0] correction);
    logic signed [ LOG_W-1:0] log_ratio;
    logic signed [LOG_W+13:0] decibels;
    if (total == '0 || count == '0 || correction == '0) return '0;
    log_ratio = log2_q8(total) - log2_q8(CSI_SUM_W'(count)) + log2_q8(CSI_SUM_W'(correction)) -
        LOG_W'(PRODUCT_FRACTION_W << LOG_FRACTION_W);
    decibels = ((LOG_W + 14)'(log_ratio) * (LOG_W + 14)'(3083) + (LOG_W + 14)'(1 << 15)) >>> 16;
    if (decibels < 0) return '0;
    if (decibels > (LOG_W + 14)'(255)) return '1;
    return SNR_W'(decibels);
  endfunction

  // Add f (1 - f) 0.3466 to the mantissa f, which brings log2(1 + f) within 0.01
  function automatic logic signed [LOG_W-1:0] log2_q8(logic [CSI_SUM_W-1:0] value);
    logic [5:0] position;
    logic [LOG_FRACTION_W-1:0] fraction;
    logic [2*LOG_FRACTION_W+6:0] bend;
    position = '0;
    for (int bit_index = 0; bit_index < CSI_SUM_W; bit_index++) begin
      if (value[bit_index]) position = 6'(bit_index);
    end
    fraction = LOG_FRACTION_W'((value << (6'(CSI_SUM_W - 1) - position)) >> (CSI_SUM_W - 1 -
                                                                               LOG_FRACTION_W));
    bend = ((2 * LOG_FRACTION_W + 7)'(fraction) * (2 * LOG_FRACTION_W + 7)'(9'd256 - 9'(fraction)) *
            (2 * LOG_FRACTION_W + 7)'(89));
    return LOG_W'({position, fraction}) + LOG_W'(bend >> 16);
  endfunction

  // Sum the CSI of the data tones of the PPDU
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      csi_sum   <= '0;
      csi_count <= '0;
    end else if (enable) begin
      if (ppdu_start) begin
        csi_sum   <= '0;
        csi_count <= '0;
      end else if (scaled_valid && scaled_data_used && csi_count != '1) begin
        csi_sum   <= csi_sum + CSI_SUM_W'(csi_linear(scaled_csi));
        csi_count <= csi_count + 1'b1;
      end
    end
  end

endmodule
