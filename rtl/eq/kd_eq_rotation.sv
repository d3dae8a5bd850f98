// SIG rotation test

module kd_eq_rotation
  import kd_pkg::*;
#(
    parameter int unsigned PHASE_ACC_W = 24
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
    input logic                    scaled_valid,
    input logic                    scaled_sig_data,
    input logic signed [ EQ_W-1:0] scaled_re,
    input logic signed [ EQ_W-1:0] scaled_im,
    input logic        [CSI_W-1:0] scaled_csi,

    // Fitted symbol
    input logic                          sig_waiting,
    input logic                          queue_fit,
    input kd_sym_e                       fit_symbol,
    input logic signed [PHASE_ACC_W-1:0] fit_phase,
    input logic                          fit_narrow,

    // Test result, latched when the symbol is queued for pass 2
    output logic long_format,
    output logic quarter_turn
);

  localparam int unsigned ENERGY_W = 48;
  localparam int unsigned SQUARE_W = 2 * EQ_W + 1;
  localparam int unsigned SQUARE_SHIFT = 12;
  localparam int unsigned TRIG_W = 8;
  localparam int unsigned TEST_W = ENERGY_W + TRIG_W + 1;
  localparam int unsigned CSI_MANTISSA_W = 12;
  localparam int unsigned CSI_EXPONENT_W = CSI_W - CSI_MANTISSA_W;
  localparam int unsigned CSI_LINEAR_W = CSI_MANTISSA_W + (1 << CSI_EXPONENT_W) - 1;

  logic                       symbol_start;
  logic        [   CSI_W-1:0] sig_weight;
  logic signed [SQUARE_W-1:0] tone_square_re;
  logic signed [SQUARE_W-1:0] tone_square_im;
  logic signed [ENERGY_W-1:0] square_re;
  logic signed [ENERGY_W-1:0] square_im;
  logic signed [ENERGY_W-1:0] fit_square_re;
  logic signed [ENERGY_W-1:0] fit_square_im;
  logic signed [  TRIG_W-1:0] double_cos;
  logic signed [  TRIG_W-1:0] double_sin;
  logic signed [  TEST_W-1:0] real_excess;
  logic                       rotation_long;

  // CSI of the estimator, a 12-bit mantissa with a 4-bit exponent, in Q10.6 units
  function automatic logic [CSI_W-1:0] csi_saturated(logic [CSI_W-1:0] code);
    logic [CSI_LINEAR_W-1:0] value;
    value = CSI_LINEAR_W'(code[CSI_MANTISSA_W-1:0]) << code[CSI_W-1-:CSI_EXPONENT_W];
    return (value > CSI_LINEAR_W'({CSI_W{1'b1}})) ? '1 : CSI_W'(value);
  endfunction

  // Cosine of k pi / 32 for k = 0 to 16, times 127
  function automatic logic signed [TRIG_W-1:0] quarter_cosine(logic [4:0] step);
    case (step)
      5'd0: return 8'sd127;
      5'd1: return 8'sd126;
      5'd2: return 8'sd125;
      5'd3: return 8'sd122;
      5'd4: return 8'sd117;
      5'd5: return 8'sd112;
      5'd6: return 8'sd106;
      5'd7: return 8'sd98;
      5'd8: return 8'sd90;
      5'd9: return 8'sd81;
      5'd10: return 8'sd71;
      5'd11: return 8'sd60;
      5'd12: return 8'sd49;
      5'd13: return 8'sd37;
      5'd14: return 8'sd25;
      5'd15: return 8'sd12;
      default: return 8'sd0;
    endcase
  endfunction

  assign symbol_start = enable && tone_valid && tone_first && (is_sig_symbol(
      tone_symbol
  ) || tone_symbol == SYM_DATA);

  // Sum the squares of the SIG data tones, weighted by their CSI
  assign sig_weight = csi_saturated(scaled_csi);
  assign tone_square_re = (SQUARE_W'(scaled_re) * SQUARE_W'(scaled_re) -
      SQUARE_W'(scaled_im) * SQUARE_W'(scaled_im)) >>> SQUARE_SHIFT;
  assign tone_square_im = (SQUARE_W'(scaled_re) * SQUARE_W'(scaled_im)) >>> (SQUARE_SHIFT - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      square_re <= '0;
      square_im <= '0;
    end else if (enable) begin
      if (symbol_start) begin
        square_re <= '0;
        square_im <= '0;
      end else if (scaled_valid && scaled_sig_data) begin
        square_re <= square_re + ENERGY_W'(tone_square_re) * ENERGY_W'(signed'({1'b0, sig_weight}));
        square_im <= square_im + ENERGY_W'(tone_square_im) * ENERGY_W'(signed'({1'b0, sig_weight}));
      end
    end
  end

  // Keep the sums of the symbol, the last tone included
  always_ff @(posedge clk) begin
    if (enable && sig_waiting) begin
      fit_square_re <= square_re;
      fit_square_im <= square_im;
    end
  end

  // Test the rotation after the fitted phase. The tones leave rotated by -phase, so their sum of
  // squares turns by -2 phase. Unweighted raw tones failed the test at low SNR, where the phase
  // left after the preamble can exceed 45 degrees by SIG2 and weak tones add most of the noise.
  always_comb begin
    logic [5:0] sector;
    logic [3:0] offset;
    sector = 6'((fit_phase + (PHASE_ACC_W'(1) <<< (PHASE_ACC_W - 8))) >>> (PHASE_ACC_W - 7));
    offset = sector[3:0];
    case (sector[5:4])
      2'd0: begin
        double_cos = quarter_cosine(5'(offset));
        double_sin = quarter_cosine(5'd16 - 5'(offset));
      end
      2'd1: begin
        double_cos = -quarter_cosine(5'd16 - 5'(offset));
        double_sin = quarter_cosine(5'(offset));
      end
      2'd2: begin
        double_cos = -quarter_cosine(5'(offset));
        double_sin = -quarter_cosine(5'd16 - 5'(offset));
      end
      default: begin
        double_cos = quarter_cosine(5'd16 - 5'(offset));
        double_sin = -quarter_cosine(5'(offset));
      end
    endcase
    real_excess = TEST_W'(fit_square_re) * TEST_W'(double_cos) +
        TEST_W'(fit_square_im) * TEST_W'(double_sin);
    rotation_long = real_excess > 0;
  end

  // Latch the decision with the queued symbol. Every 1 MHz SIG symbol is BPSK.
  always_ff @(posedge clk) begin
    if (queue_fit) begin
      quarter_turn <= !fit_narrow &&
          ((fit_symbol == SYM_SIG1) || (fit_symbol == SYM_SIG2 && !rotation_long));
      long_format <= !fit_narrow && rotation_long;
    end
  end

endmodule
