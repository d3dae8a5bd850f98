// Equalizer and pilot tracking

module kd_eq
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned FFT_LOG2_MAX = 8
) (
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    kd_tone_if.dst tones,
    kd_weight_if.eq weights,
    kd_table_if.eq tables,
    kd_sig_if.sink sig_result,
    kd_eq_if.src out,
    kd_eq_status_if.eq status
);

  localparam int unsigned PHASE_ACC_W = 24;
  localparam int unsigned TONE_WORD_W = 2 * EQ_W + CSI_W;
  localparam int unsigned WORDS = 1 << FFT_LOG2_MAX;
  localparam int unsigned COMBINED_W = 2 * TONE_W + 2;
  localparam int unsigned WIDE_W = COMBINED_W + 16;
  localparam int unsigned ENERGY_W = 48;
  localparam int unsigned SQUARE_W = 2 * EQ_W + 1;
  localparam int unsigned SQUARE_SHIFT = 12;
  localparam int unsigned TRIG_W = 8;
  localparam int unsigned TEST_W = ENERGY_W + TRIG_W + 1;
  localparam int unsigned DATA_PILOTS = n_pilot_tones(MAX_BW);
  localparam int unsigned CSI_MANTISSA_W = 12;
  localparam int unsigned CSI_EXPONENT_W = CSI_W - CSI_MANTISSA_W;
  localparam int unsigned CSI_LINEAR_W = CSI_MANTISSA_W + (1 << CSI_EXPONENT_W) - 1;
  localparam int unsigned CSI_SUM_W = 48;
  localparam int unsigned LOG_FRACTION_W = 8;
  localparam int unsigned LOG_W = 16;
  localparam int unsigned CSI_COUNT_W = 16;
  localparam logic [SCALE_W-1:0] SCALE_ONE = SCALE_W'(256);

  // Pilot polarity p_n, bit n set where p_n = -1, padded to 128 entries
  localparam logic [127:0] POLARITY = {
    1'b0,
    127'b1111111000111011000101001011111010101000010110111100111001010110011000001101101011101000110010001000000100100110100111101110000
  };

  // Pilot rotation Psi per width, bit j set where Psi_j = -1
  localparam logic [7:0] PSI_2MHZ = 8'b0000_1000;
  localparam logic [7:0] PSI_4MHZ = 8'b0001_1000;
  localparam logic [7:0] PSI_8MHZ = 8'b0001_1000;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WAIT,
    ST_FIT,
    ST_APPLY
  } state_e;

  state_e state;

  function automatic logic signed [SUBCARRIER_W-1:0] fixed_pilot(logic [3:0] size_log2,
                                                                 logic [2:0] index);
    logic signed [SUBCARRIER_W-1:0] table_2mhz[4];
    logic signed [SUBCARRIER_W-1:0] table_4mhz[8];
    logic signed [SUBCARRIER_W-1:0] table_8mhz[8];
    table_2mhz = '{-9'sd21, -9'sd7, 9'sd7, 9'sd21};
    table_4mhz = '{-9'sd53, -9'sd25, -9'sd11, 9'sd11, 9'sd25, 9'sd53, 9'sd0, 9'sd0};
    table_8mhz = '{-9'sd103, -9'sd75, -9'sd39, -9'sd11, 9'sd11, 9'sd39, 9'sd75, 9'sd103};
    case (size_log2)
      4'd6: return table_2mhz[index[1:0]];
      4'd7: return table_4mhz[index];
      default: return table_8mhz[index];
    endcase
  endfunction

  function automatic logic [8:0] used_index(logic [3:0] size_log2,
                                            logic signed [SUBCARRIER_W-1:0] subcarrier);
    case (size_log2)
      4'd6: return 9'(subcarrier + ((subcarrier < 0) ? 9'sd28 : 9'sd27));
      4'd7: return 9'(subcarrier + ((subcarrier < 0) ? 9'sd58 : 9'sd55));
      default: return 9'(subcarrier + ((subcarrier < 0) ? 9'sd122 : 9'sd119));
    endcase
  endfunction

  // Input and weight read
  logic                           accept;
  logic                           symbol_start;
  logic                           d1_valid;
  logic                           d2_valid;
  logic                           d1_last;
  logic                           d2_last;
  logic        [       BIN_W-1:0] d1_bin;
  logic        [       BIN_W-1:0] d2_bin;
  logic signed [      TONE_W-1:0] d1_re          [     CHAINS];
  logic signed [      TONE_W-1:0] d1_im          [     CHAINS];
  logic signed [      TONE_W-1:0] d2_re          [     CHAINS];
  logic signed [      TONE_W-1:0] d2_im          [     CHAINS];
  logic        [       EXP_W-1:0] d1_exponent;
  logic        [       EXP_W-1:0] d2_exponent;
  logic                           estimate_match;
  logic                           d1_estimate;
  logic                           d2_estimate;

  // Symbol in pass 1
  kd_sym_tag_t                    symbol_tag;
  logic        [             3:0] size_log2;
  logic                           symbol_sig;
  logic                           write_bank;
  logic                           context_known;

  // Symbol waiting for its pilot fit
  kd_sym_tag_t                    fit_tag;
  logic        [             3:0] fit_size_log2;
  logic                           fit_sig;
  logic                           fit_bank;
  logic                           fit_traveling;
  logic                           fit_long;
  logic        [             3:0] pilot_count;
  logic        [             3:0] psi_phase;
  logic        [             6:0] polarity_index;
  logic        [TP_PATTERN_W-1:0] pattern_index;
  logic        [  TP_PATTERN_W:0] pattern_count;
  logic signed [SUBCARRIER_W-1:0] pattern_pilot  [DATA_PILOTS];
  logic signed [SUBCARRIER_W-1:0] data_pilot     [DATA_PILOTS];
  logic        [ DATA_PILOTS-1:0] data_negative;
  logic                           tp_read_q;
  kd_fmt_e                        format;

  // Combining stage
  logic                           c_valid;
  logic                           c_last;
  logic        [       BIN_W-1:0] c_bin;
  logic signed [  COMBINED_W-1:0] c_re;
  logic signed [  COMBINED_W-1:0] c_im;
  logic signed [             6:0] c_shift;
  logic        [       CSI_W-1:0] c_csi;
  logic                           sig_data;
  logic                           data_used;

  // Scaled stage
  logic                           e_valid;
  logic                           e_last;
  logic        [FFT_LOG2_MAX-1:0] e_bin;
  logic signed [        EQ_W-1:0] e_re;
  logic signed [        EQ_W-1:0] e_im;
  logic        [       CSI_W-1:0] e_csi;
  logic                           e_sig_data;
  logic                           e_data_used;

  // Rotation test and fit sequence
  logic        [       CSI_W-1:0] sig_weight;
  logic signed [    SQUARE_W-1:0] tone_square_re;
  logic signed [    SQUARE_W-1:0] tone_square_im;
  logic signed [    ENERGY_W-1:0] square_re;
  logic signed [    ENERGY_W-1:0] square_im;
  logic signed [    ENERGY_W-1:0] fit_square_re;
  logic signed [    ENERGY_W-1:0] fit_square_im;
  logic signed [      TRIG_W-1:0] double_cos;
  logic signed [      TRIG_W-1:0] double_sin;
  logic signed [      TEST_W-1:0] real_excess;
  logic                           rotation_long;
  logic                           pilot_start;
  logic                           pilot_busy;
  logic                           pilot_fitted;
  logic                           pilot_scaled;
  logic                           pilot_done;
  logic                           pilot_read;
  logic        [FFT_LOG2_MAX-1:0] pilot_address;
  logic        [ TONE_WORD_W-1:0] pilot_data;
  logic signed [ PHASE_ACC_W-1:0] fit_phase;
  logic signed [ PHASE_ACC_W-1:0] fit_slope;
  logic        [     SCALE_W-1:0] fit_scale;
  logic signed [       SFO_W-1:0] fit_sfo;
  logic                           fit_last_data;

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

  // Accept the SIG and data symbols
  assign accept = unit.enable && tones.valid &&
      (tones.tag.sym == SYM_SIG1 || tones.tag.sym == SYM_SIG2 || tones.tag.sym == SYM_DATA);
  assign symbol_start = accept && tones.first;

  assign weights.read_enable = accept;
  assign weights.read_bin = tones.bin;
  assign estimate_match = weights.estimate_ready && weights.estimate_tag == tones.tag.tag;

  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      d1_valid <= 1'b0;
      d2_valid <= 1'b0;
    end else if (unit.enable) begin
      d1_valid <= accept;
      d2_valid <= d1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable) begin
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

  // Latch the symbol in pass 1
  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      write_bank <= 1'b0;
      symbol_sig <= 1'b0;
      size_log2  <= 4'd6;
      symbol_tag <= '0;
    end else if (symbol_start) begin
      symbol_tag <= tones.tag;
      size_log2  <= tones.size_log2;
      symbol_sig <= (tones.tag.sym != SYM_DATA);
      write_bank <= ~write_bank;
    end
  end

  // Note the SIG result of this PPDU, data pilots depend on it
  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      context_known <= 1'b0;
    end else if (unit.enable) begin
      if (symbol_start && tones.tag.sym == SYM_SIG1) begin
        context_known <= 1'b0;
      end else if (sig_result.done && sig_result.crc_ok && sig_result.ctx.tag == symbol_tag.tag) begin
        context_known <= 1'b1;
      end
    end
  end

  // Combine the chains with the weights
  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      c_valid <= 1'b0;
    end else if (unit.enable) begin
      c_valid <= d2_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [COMBINED_W-1:0] sum_re;
    logic signed [COMBINED_W-1:0] sum_im;
    if (unit.enable && d2_valid) begin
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
    if (c_bin >= BIN_W'(1 << (size_log2 - 4'd1))) begin
      subcarrier = $signed({1'b0, c_bin}) - $signed(SUBCARRIER_W'(1) << size_log2);
    end
    case (size_log2)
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
    case (size_log2)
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
    if (!rst_n || unit.flush) begin
      e_valid <= 1'b0;
    end else if (unit.enable) begin
      e_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && c_valid) begin
      e_last <= c_last;
      e_bin <= FFT_LOG2_MAX'(c_bin);
      e_re <= scale_tone(c_re, c_shift);
      e_im <= scale_tone(c_im, c_shift);
      e_csi <= c_csi;
      e_sig_data <= sig_data;
      e_data_used <= data_used;
    end
  end

  // CSI of the estimator, a 12-bit mantissa with a 4-bit exponent, in Q10.6 units
  function automatic logic [CSI_LINEAR_W-1:0] csi_linear(logic [CSI_W-1:0] code);
    return CSI_LINEAR_W'(code[CSI_MANTISSA_W-1:0]) << code[CSI_W-1-:CSI_EXPONENT_W];
  endfunction

  function automatic logic [CSI_W-1:0] csi_saturated(logic [CSI_W-1:0] code);
    logic [CSI_LINEAR_W-1:0] value;
    value = csi_linear(code);
    return (value > CSI_LINEAR_W'({CSI_W{1'b1}})) ? '1 : CSI_W'(value);
  endfunction

  // Ping-pong tone buffer, the pilot fit reads the bank just written
  logic buffer_read;
  logic [FFT_LOG2_MAX-1:0] buffer_address;
  logic [TONE_WORD_W-1:0] buffer_data;
  logic [TONE_WORD_W-1:0] bank_data[2];
  logic reorder_bank;
  logic buffer_bank_q;
  logic pilot_bank_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_pilot;
    assign bank_pilot = pilot_read && fit_bank == 1'(bank);
    kd_ram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(TONE_WORD_W)
    ) u_buffer (
        .clk(clk),
        .write_enable(unit.enable && e_valid && write_bank == 1'(bank)),
        .write_address(e_bin),
        .write_data({e_im, e_re, e_csi}),
        .read_enable(bank_pilot || (buffer_read && reorder_bank == 1'(bank))),
        .read_address(bank_pilot ? pilot_address : buffer_address),
        .read_data(bank_data[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (unit.enable) begin
      buffer_bank_q <= reorder_bank;
      pilot_bank_q  <= fit_bank;
    end
  end

  // Saturate the CSI to Q10.6 for pass 2, the pilot fit takes the full range
  assign buffer_data = {
    bank_data[buffer_bank_q][TONE_WORD_W-1:CSI_W],
    csi_saturated(bank_data[buffer_bank_q][CSI_W-1:0])
  };
  assign pilot_data = bank_data[pilot_bank_q];

  // Sum the squares of the SIG data tones, weighted by their CSI, for the rotation test
  assign sig_weight = csi_saturated(e_csi);
  assign tone_square_re = (SQUARE_W'(e_re) * SQUARE_W'(e_re) - SQUARE_W'(e_im) * SQUARE_W'(e_im)) >>>
      SQUARE_SHIFT;
  assign tone_square_im = (SQUARE_W'(e_re) * SQUARE_W'(e_im)) >>> (SQUARE_SHIFT - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      square_re <= '0;
      square_im <= '0;
    end else if (unit.enable) begin
      if (symbol_start) begin
        square_re <= '0;
        square_im <= '0;
      end else if (e_valid && e_sig_data) begin
        square_re <= square_re + ENERGY_W'(tone_square_re) * ENERGY_W'(signed'({1'b0, sig_weight}));
        square_im <= square_im + ENERGY_W'(tone_square_im) * ENERGY_W'(signed'({1'b0, sig_weight}));
      end
    end
  end

  // Hold the written symbol until its fit may start
  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      state <= ST_IDLE;
    end else if (unit.enable) begin
      case (state)
        ST_IDLE: if (e_valid && e_last) state <= ST_WAIT;
        ST_WAIT: if (fit_sig || context_known) state <= ST_FIT;
        ST_FIT:  if (pilot_done) state <= ST_APPLY;
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && state == ST_IDLE && e_valid && e_last) begin
      fit_tag  <= symbol_tag;
      fit_sig  <= symbol_sig;
      fit_bank <= write_bank;
    end
  end

  // Size of the fitted symbol, which selects the pilot table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fit_size_log2 <= '0;
    end else if (unit.enable && state == ST_IDLE && e_valid && e_last) begin
      fit_size_log2 <= size_log2;
    end
  end

  // Keep the sums of the symbol, the last tone included
  always_ff @(posedge clk) begin
    if (unit.enable && state == ST_WAIT && fit_sig) begin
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

  assign fit_traveling = !fit_sig && sig_result.ctx.traveling;
  assign fit_last_data = !fit_sig && NSYM_W'(fit_tag.data_index) == sig_result.ctx.n_sym - 1'b1;
  assign pilot_start   = unit.enable && state == ST_WAIT && (fit_sig || context_known);

  // Step the pilot sequences after each data symbol
  always_comb begin
    case (fit_size_log2)
      4'd6: pilot_count = 4'd4;
      4'd7: pilot_count = 4'd6;
      default: pilot_count = 4'd8;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      psi_phase <= '0;
      polarity_index <= 7'd2;
      pattern_index <= '0;
      format <= FMT_SHORT;
    end else if (unit.enable) begin
      if (symbol_start && tones.tag.sym == SYM_SIG1) begin
        psi_phase <= '0;
        polarity_index <= 7'd2;
        pattern_index <= '0;
      end else if (state == ST_APPLY && !fit_sig) begin
        psi_phase <= (psi_phase == pilot_count - 1'b1) ? '0 : psi_phase + 1'b1;
        polarity_index <= (polarity_index == 7'd126) ? '0 : polarity_index + 1'b1;
        if ((TP_PATTERN_W + 1)'(pattern_index) + 1'b1 >= pattern_count) begin
          pattern_index <= '0;
        end else begin
          pattern_index <= pattern_index + 1'b1;
        end
      end else if (state == ST_APPLY && fit_tag.sym == SYM_SIG2) begin
        format <= fit_long ? FMT_LONG : FMT_SHORT;
      end
    end
  end

  // Prefetch the next traveling-pilot pattern between symbols
  always_comb begin
    case (fit_size_log2)
      4'd6: pattern_count = tables.tp_count[0];
      4'd7: pattern_count = tables.tp_count[1];
      default: pattern_count = tables.tp_count[2];
    endcase
  end

  assign tables.tp_read = unit.enable && !d1_valid && !accept;
  assign tables.tp_bw = (fit_size_log2 == 4'd6) ? BW_2MHZ :
      (fit_size_log2 == 4'd7) ? BW_4MHZ : BW_8MHZ;
  assign tables.tp_pattern = pattern_index;

  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      tp_read_q <= 1'b0;
    end else if (unit.enable) begin
      tp_read_q <= tables.tp_read;
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && tp_read_q) begin
      for (int pilot = 0; pilot < DATA_PILOTS; pilot++) begin
        pattern_pilot[pilot] <= tables.tp_pilot[pilot];
      end
    end
  end

  // Pilot positions and values P_n p_(n+2) of the data symbol
  always_comb begin
    for (int pilot = 0; pilot < DATA_PILOTS; pilot++) begin
      logic [3:0] rotation;
      logic psi_negative;
      data_pilot[pilot] = fit_traveling ? pattern_pilot[pilot] :
          fixed_pilot(fit_size_log2, 3'(pilot));
      rotation = psi_phase + 4'(pilot);
      if (rotation >= pilot_count) rotation = rotation - pilot_count;
      case (fit_size_log2)
        4'd6: psi_negative = PSI_2MHZ[rotation[2:0]];
        4'd7: psi_negative = PSI_4MHZ[rotation[2:0]];
        default: psi_negative = PSI_8MHZ[rotation[2:0]];
      endcase
      data_negative[pilot] = psi_negative ^ POLARITY[polarity_index];
    end
  end

  kd_eq_pilot #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .DATA_PILOTS (DATA_PILOTS),
      .PHASE_ACC_W (PHASE_ACC_W)
  ) u_pilot (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .start(pilot_start),
      .start_sig(fit_sig),
      .start_restart(fit_tag.sym == SYM_SIG1 ||
                     (fit_tag.sym == SYM_DATA && fit_tag.data_index == '0 && format == FMT_LONG)),
      .start_first_data(!fit_sig && fit_tag.data_index == '0),
      .start_last_data(fit_last_data),
      .start_sgi(sig_result.ctx.sgi),
      .start_traveling(fit_traveling),
      .start_smoothing(weights.estimate_smoothed),
      .start_size_log2(fit_size_log2),
      .start_pilot_count(pilot_count),
      .start_pilot(data_pilot),
      .start_negative(data_negative),
      .start_n_sym(sig_result.ctx.n_sym),
      .busy(pilot_busy),
      .fitted(pilot_fitted),
      .scaled(pilot_scaled),
      .done(pilot_done),
      .read(pilot_read),
      .read_address(pilot_address),
      .read_data(pilot_data),
      .phase(fit_phase),
      .slope(fit_slope),
      .scale(fit_scale),
      .sfo(fit_sfo)
  );

  // Queue the symbol for pass 2 as soon as its phase is fitted
  logic                          reorder_start;
  logic                          reorder_busy;
  logic                          pending;
  logic                          pending_bank;
  logic                          pending_sig;
  logic                          pending_quarter;
  logic signed [PHASE_ACC_W-1:0] pending_phase;
  logic signed [PHASE_ACC_W-1:0] pending_slope;
  logic        [            8:0] pending_pilot_used  [DATA_PILOTS];
  logic        [            3:0] pending_pilot_count;
  kd_mod_e                       pending_modulation;
  logic        [    SCALE_W-1:0] pending_scale;
  logic                          pending_scale_known;
  kd_sym_tag_t                   pending_tag;
  logic        [            3:0] pending_size_log2;
  logic                          queue_fit;
  logic                          scale_ready;
  logic                          scale_load;

  assign queue_fit   = unit.enable && state == ST_FIT && pilot_fitted;
  assign scale_ready = unit.enable && state == ST_FIT && pilot_scaled;

  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      pending <= 1'b0;
    end else if (unit.enable) begin
      if (queue_fit) begin
        pending <= 1'b1;
      end else if (reorder_start) begin
        pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_fit) begin
      pending_bank <= fit_bank;
      pending_sig <= fit_sig;
      pending_quarter <= (fit_tag.sym == SYM_SIG1) || (fit_tag.sym == SYM_SIG2 && !rotation_long);
      fit_long <= rotation_long;
      pending_phase <= fit_phase;
      pending_slope <= fit_slope;
      pending_modulation <= fit_sig ? MOD_BPSK : sig_result.ctx.modulation;
      pending_tag <= fit_tag;
      pending_size_log2 <= fit_size_log2;
      pending_pilot_count <= pilot_count;
      for (int pilot = 0; pilot < DATA_PILOTS; pilot++) begin
        pending_pilot_used[pilot] <= used_index(fit_size_log2, data_pilot[pilot]);
      end
    end
  end

  // Follow with the noise scale of a data symbol
  always_ff @(posedge clk) begin
    if (queue_fit) begin
      pending_scale <= SCALE_ONE;
      pending_scale_known <= fit_sig;
    end else if (scale_ready) begin
      pending_scale <= fit_scale;
      pending_scale_known <= 1'b1;
    end
  end

  // Load the scale into pass 2 once pass 2 holds the symbol. Pass 2 reads a data symbol only
  // once its scale is in place.
  assign scale_load = scale_ready && (!pending || reorder_start);

  assign reorder_start = pending && !reorder_busy;

  kd_eq_reorder #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX),
      .DATA_PILOTS (DATA_PILOTS),
      .PHASE_ACC_W (PHASE_ACC_W)
  ) u_reorder (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .start(reorder_start),
      .start_bank(pending_bank),
      .start_sig(pending_sig),
      .start_quarter(pending_quarter),
      .start_size_log2(pending_size_log2),
      .start_phase(pending_phase),
      .start_slope(pending_slope),
      .start_pilot_used(pending_pilot_used),
      .start_pilot_count(pending_pilot_count),
      .start_modulation(pending_modulation),
      .start_scale(pending_scale),
      .start_scale_known(pending_scale_known),
      .scale_load(scale_load),
      .scale_value(fit_scale),
      .start_tag(pending_tag),
      .busy(reorder_busy),
      .reading_bank(reorder_bank),
      .buffer_read(buffer_read),
      .buffer_address(buffer_address),
      .buffer_data(buffer_data),
      .out(out)
  );

  // Report the format after SIG2 and the quality after the last data symbol
  logic [  CSI_SUM_W-1:0] csi_sum;
  logic [CSI_COUNT_W-1:0] csi_count;

  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      status.format_valid <= 1'b0;
      status.quality_valid <= 1'b0;
      status.format <= FMT_SHORT;
      status.snr <= '0;
      status.sfo <= '0;
      status.tag <= '0;
    end else if (unit.enable) begin
      status.format_valid  <= 1'b0;
      status.quality_valid <= 1'b0;
      if (state == ST_APPLY && fit_tag.sym == SYM_SIG2) begin
        status.format_valid <= 1'b1;
        status.format <= fit_long ? FMT_LONG : FMT_SHORT;
        status.tag <= fit_tag.tag;
      end
      if (state == ST_APPLY && fit_last_data) begin
        status.quality_valid <= 1'b1;
        status.snr <= snr_estimate(csi_sum, csi_count, fit_scale);
        status.sfo <= fit_sfo;
        status.tag <= fit_tag.tag;
      end
    end
  end

  // Mean CSI times the scale in dB, Q6.2, from base-2 logarithms with eight fraction bits
  function automatic logic [SNR_W-1:0] snr_estimate(
      logic [CSI_SUM_W-1:0] total, logic [CSI_COUNT_W-1:0] count, logic [SCALE_W-1:0] correction);
    logic signed [ LOG_W-1:0] log_ratio;
    logic signed [LOG_W+13:0] decibels;
    if (total == '0 || count == '0 || correction == '0) return '0;
    log_ratio = log2_q8(total) - log2_q8(CSI_SUM_W'(count)) + log2_q8(CSI_SUM_W'(correction)) -
        LOG_W'(14 << LOG_FRACTION_W);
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

  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      csi_sum   <= '0;
      csi_count <= '0;
    end else if (unit.enable) begin
      if (symbol_start && tones.tag.sym == SYM_SIG1) begin
        csi_sum   <= '0;
        csi_count <= '0;
      end else if (e_valid && e_data_used && csi_count != '1) begin
        csi_sum   <= csi_sum + CSI_SUM_W'(csi_linear(e_csi));
        csi_count <= csi_count + 1'b1;
      end
    end
  end

  assign unit.idle = (state == ST_IDLE) && !pilot_busy && !pending && !reorder_busy &&
      !d1_valid && !d2_valid && !c_valid && !e_valid && !out.valid;

endmodule
