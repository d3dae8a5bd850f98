// Chain combining and scaling

module kd_eq_combine
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned FFT_LOG2_MAX = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,
    kd_tone_if.dst tones,
    kd_weight_if.eq weights,

    // Symbol in pass 1
    output kd_sym_tag_t       symbol_tag,
    output logic        [3:0] symbol_size_log2,
    output logic              symbol_sig,
    output logic              write_bank,
    output logic              symbol_smoothed,

    // Pipeline state
    output logic input_valid,
    output logic busy,

    // Scaled tones
    output logic                           scaled_valid,
    output logic                           scaled_last,
    output logic        [FFT_LOG2_MAX-1:0] scaled_bin,
    output logic signed [        EQ_W-1:0] scaled_re,
    output logic signed [        EQ_W-1:0] scaled_im,
    output logic        [       CSI_W-1:0] scaled_csi,
    output logic                           scaled_sig_data,
    output logic                           scaled_data_used
);

  localparam int unsigned COMBINED_W = 2 * TONE_W + 2;
  localparam int unsigned WIDE_W = COMBINED_W + 16;

  // Input and weight read
  logic                         accept;
  logic                         symbol_start;
  logic                         d1_valid;
  logic                         d2_valid;
  logic                         d1_last;
  logic                         d2_last;
  logic        [     BIN_W-1:0] d1_bin;
  logic        [     BIN_W-1:0] d2_bin;
  logic signed [    TONE_W-1:0] d1_re          [CHAINS];
  logic signed [    TONE_W-1:0] d1_im          [CHAINS];
  logic signed [    TONE_W-1:0] d2_re          [CHAINS];
  logic signed [    TONE_W-1:0] d2_im          [CHAINS];
  logic        [     EXP_W-1:0] d1_exponent;
  logic        [     EXP_W-1:0] d2_exponent;
  logic                         estimate_match;
  logic                         d1_estimate;
  logic                         d2_estimate;

  // Combining stage
  logic                         c_valid;
  logic                         c_last;
  logic        [     BIN_W-1:0] c_bin;
  logic signed [COMBINED_W-1:0] c_re;
  logic signed [COMBINED_W-1:0] c_im;
  logic signed [           6:0] c_shift;
  logic        [     CSI_W-1:0] c_csi;
  logic                         sig_data;
  logic                         data_used;

  // Accept the SIG and data symbols
  assign accept = enable && tones.valid && (is_sig_symbol(
      tones.tag.sym
  ) || tones.tag.sym == SYM_DATA);
  assign symbol_start = accept && tones.first;

  assign weights.read_enable = accept;
  assign weights.read_bin = tones.bin;
  assign estimate_match = weights.estimate_ready && weights.estimate_tag == tones.tag.tag;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      d1_valid <= 1'b0;
      d2_valid <= 1'b0;
    end else if (enable) begin
      d1_valid <= accept;
      d2_valid <= d1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      d1_last <= tones.last;
      d1_bin <= tones.bin;
      d1_re <= tones.re;
      d1_im <= tones.im;
      d1_exponent <= tones.exponent;
      d1_estimate <= estimate_match;
      d2_last <= d1_last;
      d2_estimate <= d1_estimate;
      d2_bin <= d1_bin;
      d2_re <= d1_re;
      d2_im <= d1_im;
      d2_exponent <= d1_exponent;
    end
  end

  assign input_valid = d1_valid;
  assign busy = d1_valid || d2_valid || c_valid || scaled_valid;

  // Latch the symbol in pass 1, with the smoothing of the estimate that equalizes it
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_bank <= 1'b0;
      symbol_sig <= 1'b0;
      symbol_size_log2 <= 4'd6;
      symbol_tag <= '0;
      symbol_smoothed <= 1'b0;
    end else if (symbol_start) begin
      symbol_tag <= tones.tag;
      symbol_size_log2 <= tones.size_log2;
      symbol_sig <= (tones.tag.sym != SYM_DATA);
      write_bank <= ~write_bank;
      symbol_smoothed <= weights.estimate_smoothed;
    end
  end

  // Combine the chains with the weights
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      c_valid <= 1'b0;
    end else if (enable) begin
      c_valid <= d2_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [COMBINED_W-1:0] sum_re;
    logic signed [COMBINED_W-1:0] sum_im;
    if (enable && d2_valid) begin
      sum_re = '0;
      sum_im = '0;
      for (int chain = 0; chain < CHAINS; chain++) begin
        sum_re = sum_re + COMBINED_W'(weights.weight_re[chain]) * COMBINED_W'(d2_re[chain]) -
            COMBINED_W'(weights.weight_im[chain]) * COMBINED_W'(d2_im[chain]);
        sum_im = sum_im + COMBINED_W'(weights.weight_re[chain]) * COMBINED_W'(d2_im[chain]) +
            COMBINED_W'(weights.weight_im[chain]) * COMBINED_W'(d2_re[chain]);
      end
      c_re <= sum_re;
      c_im <= sum_im;
      c_shift <= 7'sd3 + $signed(
          {3'b000, weights.weight_shift}
      ) + $signed(
          {3'b000, weights.estimate_exponent}
      ) - $signed(
          {3'b000, d2_exponent}
      );
      // A tone equalized without its own estimate carries no information
      c_csi <= (d2_estimate && weights.read_valid) ? weights.csi : '0;
      c_last <= d2_last;
      c_bin <= d2_bin;
    end
  end

  // Find the SIG data tones for the rotation test
  always_comb begin
    logic signed [SUBCARRIER_W-1:0] subcarrier;
    logic signed [SUBCARRIER_W-1:0] local_tone;
    logic [SUBCARRIER_W-1:0] magnitude;
    subcarrier = $signed({1'b0, c_bin});
    if (c_bin >= BIN_W'(1 << (symbol_size_log2 - 4'd1))) begin
      subcarrier = $signed({1'b0, c_bin}) - $signed(SUBCARRIER_W'(1) << symbol_size_log2);
    end
    case (symbol_size_log2)
      4'd7: local_tone = subcarrier + ((subcarrier < 0) ? 9'sd32 : -9'sd32);
      4'd8: begin
        if (subcarrier < -9'sd64) local_tone = subcarrier + 9'sd96;
        else if (subcarrier < 0) local_tone = subcarrier + 9'sd32;
        else if (subcarrier < 9'sd64) local_tone = subcarrier - 9'sd32;
        else local_tone = subcarrier - 9'sd96;
      end
      default: local_tone = subcarrier;
    endcase
    magnitude = local_tone[SUBCARRIER_W-1] ? 9'(-local_tone) : 9'(local_tone);
    sig_data = symbol_sig && (magnitude != 0) && (magnitude <= 9'd26) && (magnitude != 9'd7) &&
        (magnitude != 9'd21);
    magnitude = subcarrier[SUBCARRIER_W-1] ? 9'(-subcarrier) : 9'(subcarrier);
    case (symbol_size_log2)
      4'd5: data_used = !symbol_sig && (magnitude != 0) && (magnitude <= 9'd13);
      4'd6: data_used = !symbol_sig && (magnitude != 0) && (magnitude <= 9'd28);
      4'd7: data_used = !symbol_sig && (magnitude > 9'd1) && (magnitude <= 9'd58);
      default: data_used = !symbol_sig && (magnitude > 9'd1) && (magnitude <= 9'd122);
    endcase
  end

  // Scale to Q3.12, round and saturate
  function automatic logic signed [EQ_W-1:0] scale_tone(logic signed [COMBINED_W-1:0] value,
                                                        logic signed [6:0] shift);
    logic signed [WIDE_W-1:0] widened;
    logic signed [WIDE_W-1:0] rounded;
    logic signed [WIDE_W-1:0] half;
    logic [6:0] amount;
    widened = WIDE_W'(value) <<< 16;
    amount  = 7'(shift + 7'sd16);
    if (shift < -7'sd16) amount = '0;
    half = (amount == 0) ? WIDE_W'(0) : WIDE_W'(1) <<< (amount - 1);
    rounded = (widened + half) >>> amount;
    if (rounded > WIDE_W'(32767)) return EQ_W'(32767);
    if (rounded < -WIDE_W'(32767)) return EQ_W'(-32767);
    return EQ_W'(rounded);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scaled_valid <= 1'b0;
    end else if (enable) begin
      scaled_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && c_valid) begin
      scaled_last <= c_last;
      scaled_bin <= FFT_LOG2_MAX'(c_bin);
      scaled_re <= scale_tone(c_re, c_shift);
      scaled_im <= scale_tone(c_im, c_shift);
      scaled_csi <= c_csi;
      scaled_sig_data <= sig_data;
      scaled_data_used <= data_used;
    end
  end

endmodule
