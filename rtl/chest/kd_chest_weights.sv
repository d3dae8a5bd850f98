// Combining weights and CSI

module kd_chest_weights
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned FFT_LOG2_MAX = 8,
    parameter int unsigned NOISE_SUM_W = 44,
    parameter int unsigned ANGLE_W = 16,
    localparam int unsigned HOLD_W = CHAINS * 2 * TONE_W
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // Request from the estimator
    input  logic                   start,
    input  logic                   smooth,
    input  logic                   score,
    input  logic [            3:0] size_log2,
    input  logic [    ANGLE_W-1:0] increment,
    input  logic [NOISE_SUM_W-1:0] noise_sum [CHAINS],
    output logic                   busy,
    output logic                   done,
    output logic                   score_pass,

    // Averaged estimate
    output logic              hold_read,
    output logic [ BIN_W-1:0] hold_bin,
    input  logic [HOLD_W-1:0] hold_data,

    // Rotated estimate for the hold memory
    output logic              rotated_valid,
    output logic [ BIN_W-1:0] rotated_bin,
    output logic [HOLD_W-1:0] rotated_data,

    // Weight memory read port
    input  logic                       read_enable,
    // The station build reads fewer than 2^(BIN_W-1) bins, so there the top bit is always zero
    // verilator lint_off UNUSEDSIGNAL
    input  logic        [   BIN_W-1:0] read_bin,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       read_valid,
    output logic signed [WEIGHT_W-1:0] weight_re   [CHAINS],
    output logic signed [WEIGHT_W-1:0] weight_im   [CHAINS],
    output logic        [   CSI_W-1:0] csi,
    output logic        [         3:0] weight_shift,
    output logic        [ NOISE_W-1:0] noise
);

  localparam int unsigned RECIP_W = NOISE_SUM_W;
  localparam int unsigned RECIP_EXP_W = $clog2(RECIP_W);
  localparam int unsigned MANT_W = 16;
  localparam int unsigned RECIP_LATENCY = 5;
  localparam int unsigned ROTATE_STAGES = 16;
  localparam int unsigned ROTATE_LATENCY = ROTATE_STAGES + 2;
  localparam int unsigned ROTATE_COUNT_W = $clog2(ROTATE_LATENCY + 1);
  localparam int unsigned RATIO_W = 17;
  localparam logic [RATIO_W-1:0] RATIO_ONE = RATIO_W'(1) << 16;
  localparam int unsigned SQUARE_W = 2 * TONE_W;
  localparam int unsigned SUM_W = SQUARE_W + 2;
  localparam int unsigned SCALED_W = TONE_W + RATIO_W;
  localparam int unsigned PRODUCT_W = SCALED_W + MANT_W + 1;
  localparam int unsigned CSI_SCALE_W = MANT_W + 9;
  localparam int unsigned CSI_PRODUCT_W = SUM_W + CSI_SCALE_W;
  localparam int unsigned CSI_SHIFT_W = $clog2(CSI_PRODUCT_W + 1);
  localparam int unsigned CSI_MANTISSA_W = 12;
  localparam int unsigned CSI_EXPONENT_W = CSI_W - CSI_MANTISSA_W;
  localparam int unsigned SHIFT_CODE_W = 4;
  localparam int unsigned NOISE_EXP_W = 6;
  localparam int unsigned NOISE_FRACTION_W = NOISE_W - NOISE_EXP_W;
  localparam int unsigned SMOOTH_W = TONE_W + 2;
  localparam int unsigned SLOPE_FRACTION = 14;
  localparam int unsigned TURN_W = TONE_W + SLOPE_FRACTION + 3;
  // cos and sin of pi/8, the phase step between tones that the T_cp/4 back-off leaves, in Q14
  localparam logic signed [TURN_W-1:0] SLOPE_COS = TURN_W'(15137);
  localparam logic signed [TURN_W-1:0] SLOPE_SIN = TURN_W'(6270);
  localparam int unsigned WORD_W = CHAINS * 2 * WEIGHT_W + CSI_W + SHIFT_CODE_W;
  localparam int unsigned WORDS = 1 << FFT_LOG2_MAX;
  localparam int unsigned COUNT_W = FFT_LOG2_MAX + 1;
  localparam int unsigned PAIR_W = TONE_W + SMOOTH_W + 2;
  localparam int unsigned PAIR_SUM_W = PAIR_W + FFT_LOG2_MAX + 3;
  localparam int unsigned ENERGY_SUM_W = SQUARE_W + FFT_LOG2_MAX + 3;
  // Width check threshold, 8 * pair sum >= 3 * energy
  localparam int unsigned SCORE_NUMERATOR = 3;
  localparam int unsigned SCORE_SHIFT = 3;
  localparam int unsigned COMPARE_W = PAIR_SUM_W + SCORE_SHIFT + 1;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_NOISE,
    ST_PASS,
    ST_DRAIN
  } state_e;

  state_e state;

  function automatic logic signed [WEIGHT_W-1:0] saturate(logic signed [PRODUCT_W-1:0] value);
    localparam logic signed [PRODUCT_W-1:0] LIMIT = PRODUCT_W'((1 << (WEIGHT_W - 1)) - 1);
    if (value > LIMIT) return WEIGHT_W'(LIMIT);
    if (value < -LIMIT) return WEIGHT_W'(-LIMIT);
    return WEIGHT_W'(value);
  endfunction

  // Shared reciprocal
  logic                   recip_in_valid;
  logic [    RECIP_W-1:0] recip_value;
  logic                   recip_out_valid;
  logic [     MANT_W-1:0] recip_mantissa;
  logic [RECIP_EXP_W-1:0] recip_exponent;

  kd_recip #(
      .IN_W  (RECIP_W),
      .MANT_W(MANT_W)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .enable(enable),
      .in_valid(recip_in_valid),
      .value(recip_value),
      .out_valid(recip_out_valid),
      .mantissa(recip_mantissa),
      .exponent(recip_exponent)
  );

  // Noise step state
  logic        [       COUNT_W-1:0] noise_issued;
  logic        [       COUNT_W-1:0] noise_returned;
  logic        [        MANT_W-1:0] noise_mantissa         [        CHAINS];
  logic        [   RECIP_EXP_W-1:0] noise_exponent         [        CHAINS];
  logic        [        CHAINS-1:0] quiet_select;
  logic        [   NOISE_SUM_W-1:0] quiet_sum;
  logic        [        MANT_W-1:0] quiet_mantissa;
  logic        [   RECIP_EXP_W-1:0] quiet_exponent;
  logic        [       RATIO_W-1:0] ratio                  [        CHAINS];
  logic        [   CSI_SCALE_W-1:0] csi_scale;
  logic        [   RECIP_EXP_W-1:0] csi_exponent;
  logic        [               8:0] twice_used;

  // Pass state
  logic                             busy_rotate;
  logic        [ROTATE_COUNT_W-1:0] rotations;
  logic        [       COUNT_W-1:0] pass_bin;
  logic        [       COUNT_W-1:0] pass_size;
  logic        [               3:0] pass_log2;
  logic                             pass_smooth;
  logic                             pass_score;
  logic        [       ANGLE_W-1:0] phase;
  logic                             read_q;
  logic        [       ANGLE_W-1:0] phase_q;
  logic        [  FFT_LOG2_MAX-1:0] bin_q;

  // Rotated estimate
  logic                             rotate_valid           [        CHAINS];
  logic signed [        TONE_W-1:0] rotated_re             [        CHAINS];
  logic signed [        TONE_W-1:0] rotated_im             [        CHAINS];
  logic        [  FFT_LOG2_MAX-1:0] rotate_bin             [ROTATE_LATENCY];

  // Three-tap smoothing over adjacent tones
  logic                             rotate_used;
  logic                             rotate_negative_unused;
  logic                             rotate_pair_unused;
  logic                             rotate_segment_start;
  logic                             center_valid;
  logic                             center_used;
  logic                             left_used;
  logic        [  FFT_LOG2_MAX-1:0] center_bin;
  logic signed [        TONE_W-1:0] center_re              [        CHAINS];
  logic signed [        TONE_W-1:0] center_im              [        CHAINS];
  logic signed [        TONE_W-1:0] left_re                [        CHAINS];
  logic signed [        TONE_W-1:0] left_im                [        CHAINS];
  logic                             smooth_valid;
  logic signed [        TONE_W-1:0] smooth_re              [        CHAINS];
  logic signed [        TONE_W-1:0] smooth_im              [        CHAINS];
  logic signed [      SMOOTH_W-1:0] turned_left_re         [        CHAINS];
  logic signed [      SMOOTH_W-1:0] turned_left_im         [        CHAINS];

  // Adjacent-tone coherence of the width check
  logic                             stage1_pair_valid;
  logic                             stage1_used;
  logic signed [        PAIR_W-1:0] stage1_pair;
  logic signed [    PAIR_SUM_W-1:0] pair_sum;
  logic        [  ENERGY_SUM_W-1:0] energy_sum;
  logic signed [     COMPARE_W-1:0] scaled_pair;
  logic signed [     COMPARE_W-1:0] scaled_energy;

  // Power, ratio and sum stages
  logic                             stage1_valid;
  logic        [  FFT_LOG2_MAX-1:0] stage1_bin;
  logic        [      SQUARE_W-1:0] stage1_power           [        CHAINS];
  logic signed [      SCALED_W-1:0] stage1_scaled_re       [        CHAINS];
  logic signed [      SCALED_W-1:0] stage1_scaled_im       [        CHAINS];

  logic                             stage2_valid;
  logic        [  FFT_LOG2_MAX-1:0] stage2_bin;
  logic        [         SUM_W-1:0] stage2_weighted        [        CHAINS];
  logic signed [      SCALED_W-1:0] stage2_scaled_re       [        CHAINS];
  logic signed [      SCALED_W-1:0] stage2_scaled_im       [        CHAINS];

  logic        [         SUM_W-1:0] stage2_total;

  // Delay alongside the reciprocal
  logic        [  FFT_LOG2_MAX-1:0] delay_bin              [ RECIP_LATENCY];
  logic        [         SUM_W-1:0] delay_total            [ RECIP_LATENCY];
  logic signed [      SCALED_W-1:0] delay_re               [ RECIP_LATENCY] [CHAINS];
  logic signed [      SCALED_W-1:0] delay_im               [ RECIP_LATENCY] [CHAINS];
  logic        [ RECIP_LATENCY-1:0] delay_valid;

  // Weight product stage
  logic                             stage3_valid;
  logic        [  FFT_LOG2_MAX-1:0] stage3_bin;
  logic signed [     PRODUCT_W-1:0] stage3_re              [        CHAINS];
  logic signed [     PRODUCT_W-1:0] stage3_im              [        CHAINS];
  logic        [  SHIFT_CODE_W-1:0] stage3_shift_code;
  logic        [     RECIP_EXP_W:0] stage3_shift;
  logic        [ CSI_PRODUCT_W-1:0] stage3_csi;

  // Write stage
  logic                             write_valid;
  logic        [  FFT_LOG2_MAX-1:0] write_bin;
  logic        [        WORD_W-1:0] write_word;

  logic        [  SHIFT_CODE_W-1:0] shift_code;
  logic        [   CSI_SHIFT_W-1:0] csi_shift;
  logic        [ CSI_PRODUCT_W-1:0] csi_rounded;
  logic        [         CSI_W-1:0] csi_word;
  logic        [        WORD_W-1:0] packed_word;

  // Sequence noise, pass and drain
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= ST_IDLE;
      noise_issued <= '0;
      noise_returned <= '0;
      pass_bin <= '0;
      done <= 1'b0;
    end else if (enable) begin
      done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_NOISE;
            noise_issued <= '0;
            noise_returned <= '0;
            pass_bin <= '0;
          end
        end
        ST_NOISE: begin
          if (noise_issued < COUNT_W'(CHAINS)) begin
            noise_issued <= noise_issued + 1'b1;
          end
          if (recip_out_valid) begin
            noise_returned <= noise_returned + 1'b1;
          end
          if (noise_returned == COUNT_W'(CHAINS)) begin
            state <= ST_PASS;
          end
        end
        ST_PASS: begin
          pass_bin <= pass_bin + 1'b1;
          if (pass_bin == pass_size - 1'b1) begin
            state <= ST_DRAIN;
          end
        end
        default: begin
          if (!read_q && !center_valid && !smooth_valid && !stage1_valid && !stage2_valid &&
              delay_valid == '0 && !stage3_valid && !write_valid && !rotate_valid[0] &&
              !busy_rotate) begin
            state <= ST_IDLE;
            done  <= 1'b1;
          end
        end
      endcase
    end
  end

  assign busy = (state != ST_IDLE);

  // Hold the request parameters
  always_ff @(posedge clk) begin
    if (enable && start && state == ST_IDLE) begin
      pass_size   <= COUNT_W'(1) << size_log2;
      pass_log2   <= size_log2;
      pass_smooth <= smooth;
      pass_score  <= score;
      case (size_log2)
        // Two difference pairs (LTF1A/B and LTF1C/D) over 26 tones
        4'd5: twice_used <= 9'd104;
        4'd6: twice_used <= 9'd112;
        4'd7: twice_used <= 9'd228;
        default: twice_used <= 9'd484;
      endcase
    end
  end

  // Feed the noise sums, then the per-tone sums
  always_comb begin
    recip_in_valid = 1'b0;
    recip_value = '0;
    if (state == ST_NOISE && noise_issued < COUNT_W'(CHAINS)) begin
      recip_in_valid = 1'b1;
      for (int chain = 0; chain < CHAINS; chain++) begin
        if (noise_issued == COUNT_W'(chain)) begin
          recip_value = noise_sum[chain];
        end
      end
    end else if (stage2_valid) begin
      recip_in_valid = 1'b1;
      recip_value = RECIP_W'(stage2_total);
    end
  end

  // Collect the noise reciprocals
  always_ff @(posedge clk) begin
    if (enable && state == ST_NOISE && recip_out_valid) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        if (noise_returned == COUNT_W'(chain)) begin
          noise_mantissa[chain] <= recip_mantissa;
          noise_exponent[chain] <= recip_exponent;
        end
      end
    end
  end

  // Pick the quietest chain
  always_comb begin
    quiet_select = CHAINS'(1);
    quiet_sum = noise_sum[0];
    quiet_mantissa = noise_mantissa[0];
    quiet_exponent = noise_exponent[0];
    for (int chain = 1; chain < CHAINS; chain++) begin
      if (noise_sum[chain] < quiet_sum) begin
        quiet_select = CHAINS'(1) << chain;
        quiet_sum = noise_sum[chain];
        quiet_mantissa = noise_mantissa[chain];
        quiet_exponent = noise_exponent[chain];
      end
    end
  end

  // Form noise ratios and the CSI scale before the pass
  always_ff @(posedge clk) begin
    logic [NOISE_SUM_W+MANT_W:0] ratio_product;
    if (enable && state == ST_NOISE && noise_returned == COUNT_W'(CHAINS)) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        ratio_product = ((NOISE_SUM_W + MANT_W + 1)'(quiet_sum) *
                         (NOISE_SUM_W + MANT_W + 1)'(noise_mantissa[chain])) << 1;
        ratio_product = ratio_product >> noise_exponent[chain];
        if (quiet_select[chain] || ratio_product > (NOISE_SUM_W + MANT_W + 1)'(RATIO_ONE)) begin
          ratio[chain] <= RATIO_ONE;
        end else begin
          ratio[chain] <= RATIO_W'(ratio_product);
        end
      end
      csi_scale <= CSI_SCALE_W'(quiet_mantissa) * CSI_SCALE_W'(twice_used);
      csi_exponent <= quiet_exponent;
    end
  end

  // Walk the bins with one phase accumulator
  assign hold_read = enable && state == ST_PASS;
  assign hold_bin  = BIN_W'(pass_bin);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_q <= 1'b0;
    end else if (enable) begin
      read_q <= (state == ST_PASS);
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      if (state != ST_PASS) begin
        phase <= '0;
      end else begin
        phase <= phase + increment;
      end
      phase_q <= phase;
      bin_q   <= FFT_LOG2_MAX'(pass_bin);
    end
  end

  // Rotate each chain by the window slope
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_rotate
    kd_cordic_rotate #(
        .W(TONE_W),
        .ANGLE_W(ANGLE_W),
        .STAGES(ROTATE_STAGES)
    ) u_rotate (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .enable(enable),
        .in_valid(read_q),
        .x(hold_data[chain*2*TONE_W+:TONE_W]),
        .y(hold_data[chain*2*TONE_W+TONE_W+:TONE_W]),
        .angle(phase_q),
        .out_valid(rotate_valid[chain]),
        .x_out(rotated_re[chain]),
        .y_out(rotated_im[chain])
    );
  end

  // Count the rotations in flight
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rotations <= '0;
    end else if (enable) begin
      rotations <= rotations + ROTATE_COUNT_W'(read_q) - ROTATE_COUNT_W'(rotate_valid[0]);
    end
  end

  assign busy_rotate = (rotations != '0);

  // Carry the bin beside the rotation
  always_ff @(posedge clk) begin
    if (enable) begin
      rotate_bin[0] <= bin_q;
      for (int stage = 1; stage < ROTATE_LATENCY; stage++) begin
        rotate_bin[stage] <= rotate_bin[stage-1];
      end
    end
  end

  // Hold each rotated tone until its right neighbour arrives
  kd_chest_ltf u_ltf (
      .size_log2(pass_log2),
      .bin(BIN_W'(rotate_bin[ROTATE_LATENCY-1])),
      .used(rotate_used),
      .negative(rotate_negative_unused),
      .pair_used(rotate_pair_unused),
      .segment_start(rotate_segment_start)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      center_valid <= 1'b0;
    end else if (enable) begin
      center_valid <= rotate_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    if (enable && rotate_valid[0]) begin
      center_bin <= rotate_bin[ROTATE_LATENCY-1];
      center_used <= rotate_used;
      center_re <= rotated_re;
      center_im <= rotated_im;
      left_used <= center_valid && center_used && !rotate_segment_start;
      left_re <= center_re;
      left_im <= center_im;
    end
  end

  // Turn a neighbour into the frame of the centre tone
  function automatic logic signed [SMOOTH_W-1:0] turn(
      logic signed [TONE_W-1:0] along, logic signed [TONE_W-1:0] across, logic negative);
    logic signed [TURN_W-1:0] product;
    product = TURN_W'(along) * TURN_W'(SLOPE_COS);
    if (negative) begin
      product = product - TURN_W'(across) * TURN_W'(SLOPE_SIN);
    end else begin
      product = product + TURN_W'(across) * TURN_W'(SLOPE_SIN);
    end
    return SMOOTH_W'((product + (TURN_W'(1) <<< (SLOPE_FRACTION - 1))) >>> SLOPE_FRACTION);
  endfunction

  // Filter (1, 2, 1) / 4. A neighbour that is missing, unused or across a change of the tone
  // rotation counts as the centre tone, because the rotation is part of the estimated channel.
  always_comb begin
    logic signed [SMOOTH_W-1:0] total_re;
    logic signed [SMOOTH_W-1:0] total_im;
    logic right_used;
    right_used = rotate_valid[0] && rotate_used && !rotate_segment_start;
    for (int chain = 0; chain < CHAINS; chain++) begin
      total_re = SMOOTH_W'(center_re[chain]) <<< 1;
      total_im = SMOOTH_W'(center_im[chain]) <<< 1;

      // Undo the window slope between neighbours, or a flat channel would lose 0.34 dB
      turned_left_re[chain] = turn(left_re[chain], left_im[chain], 1'b0);
      turned_left_im[chain] = turn(left_im[chain], left_re[chain], 1'b1);
      if (left_used) begin
        total_re = total_re + turned_left_re[chain];
        total_im = total_im + turned_left_im[chain];
      end else begin
        total_re = total_re + SMOOTH_W'(center_re[chain]);
        total_im = total_im + SMOOTH_W'(center_im[chain]);
      end
      if (right_used) begin
        total_re = total_re + turn(rotated_re[chain], rotated_im[chain], 1'b1);
        total_im = total_im + turn(rotated_im[chain], rotated_re[chain], 1'b0);
      end else begin
        total_re = total_re + SMOOTH_W'(center_re[chain]);
        total_im = total_im + SMOOTH_W'(center_im[chain]);
      end
      if (pass_smooth && center_used) begin
        smooth_re[chain] = TONE_W'((total_re + SMOOTH_W'(2)) >>> 2);
        smooth_im[chain] = TONE_W'((total_im + SMOOTH_W'(2)) >>> 2);
      end else begin
        smooth_re[chain] = center_re[chain];
        smooth_im[chain] = center_im[chain];
      end
    end
  end

  assign smooth_valid  = center_valid;

  // Return the rotated estimate to the estimator
  assign rotated_valid = rotate_valid[0];
  assign rotated_bin   = BIN_W'(rotate_bin[ROTATE_LATENCY-1]);

  always_comb begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      rotated_data[chain*2*TONE_W+:TONE_W] = rotated_re[chain];
      rotated_data[chain*2*TONE_W+TONE_W+:TONE_W] = rotated_im[chain];
    end
  end

  // Correlate each tone with its turned left neighbour
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage1_pair_valid <= 1'b0;
    end else if (enable) begin
      stage1_pair_valid <= pass_score && center_valid && center_used && left_used;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [PAIR_W-1:0] total;
    if (enable && center_valid) begin
      total = '0;
      for (int chain = 0; chain < CHAINS; chain++) begin
        total = total + PAIR_W'(center_re[chain]) * PAIR_W'(turned_left_re[chain]) +
            PAIR_W'(center_im[chain]) * PAIR_W'(turned_left_im[chain]);
      end
      stage1_pair <= total;
      stage1_used <= pass_score && center_used;
    end
  end

  // Sum the coherence and the energy over the walk
  always_ff @(posedge clk) begin
    logic [ENERGY_SUM_W-1:0] power;
    if (!rst_n || flush) begin
      pair_sum   <= '0;
      energy_sum <= '0;
    end else if (enable) begin
      if (start && state == ST_IDLE) begin
        pair_sum   <= '0;
        energy_sum <= '0;
      end else begin
        if (stage1_pair_valid) begin
          pair_sum <= pair_sum + PAIR_SUM_W'(stage1_pair);
        end
        if (stage1_valid && stage1_used) begin
          power = '0;
          for (int chain = 0; chain < CHAINS; chain++) begin
            power = power + ENERGY_SUM_W'(stage1_power[chain]);
          end
          energy_sum <= energy_sum + power;
        end
      end
    end
  end

  // Pass when the coherence reaches 3/8 of the energy
  assign scaled_pair = COMPARE_W'(pair_sum) <<< SCORE_SHIFT;
  assign scaled_energy = $signed(COMPARE_W'(energy_sum) * COMPARE_W'(SCORE_NUMERATOR));
  assign score_pass = scaled_pair >= scaled_energy;

  // Square and scale each chain
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else if (enable) begin
      stage1_valid <= smooth_valid;
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && smooth_valid) begin
      stage1_bin <= center_bin;
      for (int chain = 0; chain < CHAINS; chain++) begin
        stage1_power[chain] <= SQUARE_W'(SQUARE_W'(smooth_re[chain]) * SQUARE_W'(smooth_re[chain])) +
            SQUARE_W'(SQUARE_W'(smooth_im[chain]) * SQUARE_W'(smooth_im[chain]));
        stage1_scaled_re[chain] <= SCALED_W'(smooth_re[chain]) * $signed({1'b0, ratio[chain]});
        stage1_scaled_im[chain] <= -(SCALED_W'(smooth_im[chain]) * $signed({1'b0, ratio[chain]}));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && stage1_valid) begin
      stage2_bin <= stage1_bin;
      for (int chain = 0; chain < CHAINS; chain++) begin
        stage2_weighted[chain] <= SUM_W'(((SQUARE_W + RATIO_W)'(stage1_power[chain]) *
                                          (SQUARE_W + RATIO_W)'(ratio[chain])) >> 16);
        stage2_scaled_re[chain] <= stage1_scaled_re[chain];
        stage2_scaled_im[chain] <= stage1_scaled_im[chain];
      end
    end
  end

  always_comb begin
    stage2_total = '0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      stage2_total = stage2_total + stage2_weighted[chain];
    end
  end

  // Delay the numerators beside the reciprocal
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      delay_valid <= '0;
    end else if (enable) begin
      delay_valid <= {delay_valid[RECIP_LATENCY-2:0], stage2_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      delay_bin[0]   <= stage2_bin;
      delay_total[0] <= stage2_total;
      delay_re[0]    <= stage2_scaled_re;
      delay_im[0]    <= stage2_scaled_im;
      for (int stage = 1; stage < RECIP_LATENCY; stage++) begin
        delay_bin[stage]   <= delay_bin[stage-1];
        delay_total[stage] <= delay_total[stage-1];
        delay_re[stage]    <= delay_re[stage-1];
        delay_im[stage]    <= delay_im[stage-1];
      end
    end
  end

  // Keep the shift within four bits, the mantissa absorbs the rest
  assign shift_code = (recip_exponent >> 1) > RECIP_EXP_W'(15) ? SHIFT_CODE_W'(15) :
      SHIFT_CODE_W'(recip_exponent >> 1);

  // Multiply by the reciprocal of the tone sum
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage3_valid <= 1'b0;
    end else if (enable) begin
      stage3_valid <= delay_valid[RECIP_LATENCY-1] && state != ST_NOISE;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && delay_valid[RECIP_LATENCY-1]) begin
      stage3_bin <= delay_bin[RECIP_LATENCY-1];
      for (int chain = 0; chain < CHAINS; chain++) begin
        stage3_re[chain] <= PRODUCT_W'(delay_re[RECIP_LATENCY-1][chain]) * $signed(
            {1'b0, recip_mantissa}
        );
        stage3_im[chain] <= PRODUCT_W'(delay_im[RECIP_LATENCY-1][chain]) * $signed(
            {1'b0, recip_mantissa}
        );
      end
      stage3_shift_code <= shift_code;
      stage3_shift <= (RECIP_EXP_W + 1)'(16) + (RECIP_EXP_W + 1)'(recip_exponent) -
          (RECIP_EXP_W + 1)'(shift_code);
      stage3_csi <= CSI_PRODUCT_W'(delay_total[RECIP_LATENCY-1]) * CSI_PRODUCT_W'(csi_scale);
    end
  end

  // Pack a Q10.6 CSI as a 12-bit mantissa and a 4-bit exponent, so that it does not saturate at
  // 30 dB. Values below 4096 keep exponent 0 and every bit.
  function automatic logic [CSI_W-1:0] pack_csi(logic [CSI_PRODUCT_W-1:0] value);
    int top;
    int exponent;
    top = 0;
    for (int bit_index = 0; bit_index < CSI_PRODUCT_W; bit_index++) begin
      if (value[bit_index]) top = bit_index;
    end
    exponent = (top < CSI_MANTISSA_W) ? 0 : top - CSI_MANTISSA_W + 1;
    if (exponent >= (1 << CSI_EXPONENT_W)) return '1;
    return {CSI_EXPONENT_W'(exponent), CSI_MANTISSA_W'(value >> exponent)};
  endfunction

  // Scale the CSI to Q10.6, rounded
  assign csi_shift = CSI_SHIFT_W'(9) + CSI_SHIFT_W'(csi_exponent);
  assign csi_rounded = (stage3_csi + ((CSI_PRODUCT_W'(1) << csi_shift) >> 1)) >> csi_shift;
  assign csi_word = pack_csi(csi_rounded);

  // Pack the weights with the CSI word
  always_comb begin
    packed_word = '0;
    packed_word[CSI_W-1:0] = csi_word;
    packed_word[CSI_W+:SHIFT_CODE_W] = stage3_shift_code;
    for (int chain = 0; chain < CHAINS; chain++) begin
      packed_word[CSI_W+SHIFT_CODE_W+chain*2*WEIGHT_W+:WEIGHT_W] =
          saturate(stage3_re[chain] >>> stage3_shift);
      packed_word[CSI_W+SHIFT_CODE_W+chain*2*WEIGHT_W+WEIGHT_W+:WEIGHT_W] =
          saturate(stage3_im[chain] >>> stage3_shift);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_valid <= 1'b0;
    end else if (enable) begin
      write_valid <= stage3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && stage3_valid) begin
      write_bin  <= stage3_bin;
      write_word <= packed_word;
    end
  end

  // Weight memory and its read port
  logic                    memory_enable;
  logic [FFT_LOG2_MAX-1:0] memory_address;
  logic [      WORD_W-1:0] memory_data;
  logic                    port_read_q;
  logic [FFT_LOG2_MAX-1:0] port_bin_q;
  logic                    port_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      port_read_q  <= 1'b0;
      port_valid_q <= 1'b0;
    end else if (enable) begin
      port_read_q  <= read_enable;
      port_valid_q <= port_read_q && !write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && read_enable) begin
      port_bin_q <= FFT_LOG2_MAX'(read_bin);
    end
  end

  assign memory_enable  = enable && (write_valid || port_read_q);
  assign memory_address = write_valid ? write_bin : port_bin_q;

  kd_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(WORD_W)
  ) u_weights (
      .clk(clk),
      .enable(memory_enable),
      .write(write_valid),
      .address(memory_address),
      .write_data(write_word),
      .read_data(memory_data)
  );

  assign read_valid = port_valid_q;
  assign csi = memory_data[CSI_W-1:0];
  assign weight_shift = memory_data[CSI_W+:SHIFT_CODE_W];

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_unpack
    assign weight_re[chain] = memory_data[CSI_W+SHIFT_CODE_W+chain*2*WEIGHT_W+:WEIGHT_W];
    assign weight_im[chain] = memory_data[CSI_W+SHIFT_CODE_W+chain*2*WEIGHT_W+WEIGHT_W+:WEIGHT_W];
  end

  // Report the quietest chain's difference energy as exponent and mantissa
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      noise <= '0;
    end else if (enable && state == ST_NOISE && noise_returned == COUNT_W'(CHAINS)) begin
      noise <= {
        NOISE_EXP_W'(quiet_exponent),
        NOISE_FRACTION_W'((quiet_sum << (RECIP_EXP_W'(NOISE_SUM_W - 1) - quiet_exponent)) >>
                          (NOISE_SUM_W - 1 - NOISE_FRACTION_W))
      };
    end
  end

endmodule
