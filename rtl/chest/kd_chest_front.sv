// Channel estimator front

module kd_chest_front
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
    kd_unit_if.unit unit,
    // Only the smoothing enable is read here, the rest of the configuration serves other units
    // verilator lint_off UNUSEDSIGNAL
    input kd_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    kd_tone_if.dst tones,
    kd_sig_if.sink sig_result,
    kd_weight_if.chest weights,
    kd_sto_if.src timing_offset,
    kd_event_if.src width_event,

    // Weights pass request
    output logic                   weights_start,
    output logic                   smooth_pass,
    output logic                   score_walk,
    output logic [            3:0] size_log2,
    output logic [    ANGLE_W-1:0] increment,
    output logic [NOISE_SUM_W-1:0] noise_floor  [CHAINS],
    input  logic                   weights_busy,
    input  logic                   weights_done,
    input  logic                   score_met,

    // Averaged estimate for the weights pass
    input  logic              pass_read,
    input  logic [ BIN_W-1:0] pass_bin,
    output logic [HOLD_W-1:0] pass_data,

    // Rotated LTF1A/B average at 1 MHz
    input logic              rotated_valid,
    input logic [ BIN_W-1:0] rotated_bin,
    input logic [HOLD_W-1:0] rotated_data
);

  localparam int unsigned HOLD_WORDS = 1 << (FFT_LOG2_MAX - 1);
  localparam int unsigned HOLD_ADDR_W = FFT_LOG2_MAX - 1;
  localparam int unsigned DIFF_W = TONE_W + 1;
  localparam int unsigned SQUARE_W = 2 * DIFF_W + 1;
  localparam int unsigned PRODUCT_W = 2 * TONE_W + 2;
  localparam int unsigned CORR_W = PRODUCT_W + FFT_LOG2_MAX + 2;
  localparam int unsigned CORR_LOG_W = $clog2(CORR_W);
  localparam int unsigned VECTOR_W = 16;
  localparam logic signed [STO_W-1:0] STO_MAX = STO_W'((1 << (STO_W - 1)) - 1);
  localparam logic signed [STO_W-1:0] STO_MIN = -STO_MAX - 1;
  // LTF1C of a 1 MHz PPDU is held above the 16 words of each bank that a 32-point symbol uses
  localparam logic [HOLD_ADDR_W-1:0] LATE_BASE = HOLD_ADDR_W'(16);
  localparam int unsigned MERGE_W = TONE_W + 2;
  localparam int unsigned RANK_W = 2;
  localparam logic [RANK_W-1:0] RANK_LIVE = RANK_W'(0);
  localparam logic [RANK_W-1:0] RANK_OTHER = RANK_W'(1);
  localparam logic [RANK_W-1:0] RANK_SILENT = RANK_W'(2);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ANGLE,
    ST_WEIGHTS
  } state_e;

  state_e state;

  function automatic logic signed [TONE_W-1:0] negate(logic signed [TONE_W-1:0] value);
    if (value == {1'b1, {(TONE_W - 1) {1'b0}}}) begin
      return {1'b0, {(TONE_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

  function automatic logic [CORR_LOG_W-1:0] leading_one(logic [CORR_W-1:0] operand);
    logic [CORR_LOG_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < CORR_W; bit_index++) begin
      if (operand[bit_index]) begin
        position = CORR_LOG_W'(bit_index);
      end
    end
    return position;
  endfunction

  // Input stage
  logic                          accept;
  logic                          is_store;
  logic                          is_average;
  logic                          s0_valid;
  logic                          s0_store;
  logic                          s0_average;
  logic                          s0_last;
  logic                          s0_long;
  logic                          s0_late;
  logic                          s0_first;
  logic        [      BIN_W-1:0] s0_bin;
  logic signed [     TONE_W-1:0] s0_re              [CHAINS];
  logic signed [     TONE_W-1:0] s0_im              [CHAINS];
  logic        [      EXP_W-1:0] s0_exponent;
  logic        [      TAG_W-1:0] symbol_tag;

  logic                          used;
  logic                          negative;
  logic                          pair_used;
  logic                          segment_unused;
  logic signed [     TONE_W-1:0] wiped_re           [CHAINS];
  logic signed [     TONE_W-1:0] wiped_im           [CHAINS];

  // Hold memory ports
  logic                          hold_write;
  logic                          hold_write_odd;
  logic        [HOLD_ADDR_W-1:0] hold_write_address;
  logic        [     HOLD_W-1:0] hold_write_data;
  logic                          hold_read;
  logic        [HOLD_ADDR_W-1:0] even_read_address;
  logic        [HOLD_ADDR_W-1:0] odd_read_address;
  logic        [     HOLD_W-1:0] even_data;
  logic        [     HOLD_W-1:0] odd_data;
  logic                          pass_odd_q;

  // Average stage
  logic                          s1_valid;
  logic                          s1_last;
  logic                          s1_pair;
  logic                          s1_used;
  logic        [      BIN_W-1:0] s1_bin;
  logic signed [     TONE_W-1:0] s1_re              [CHAINS];
  logic signed [     TONE_W-1:0] s1_im              [CHAINS];
  logic        [      EXP_W-1:0] s1_exponent;
  logic        [      EXP_W-1:0] store_exponent;
  logic        [      EXP_W-1:0] estimate_exponent;
  logic        [      EXP_W-1:0] late_exponent;
  logic        [      EXP_W-1:0] merge_exponent;
  logic                          s1_late;
  logic                          s1_first;
  logic        [      EXP_W-1:0] early_shift;
  logic        [      EXP_W-1:0] late_shift;
  logic signed [     DIFF_W-1:0] aligned_late_re    [CHAINS];
  logic signed [     DIFF_W-1:0] aligned_late_im    [CHAINS];

  logic        [      EXP_W-1:0] held_shift;
  logic        [      EXP_W-1:0] new_shift;
  logic signed [     TONE_W-1:0] held_re            [CHAINS];
  logic signed [     TONE_W-1:0] held_im            [CHAINS];
  logic signed [     DIFF_W-1:0] aligned_held_re    [CHAINS];
  logic signed [     DIFF_W-1:0] aligned_held_im    [CHAINS];
  logic signed [     DIFF_W-1:0] aligned_new_re     [CHAINS];
  logic signed [     DIFF_W-1:0] aligned_new_im     [CHAINS];

  logic                          s2_valid;
  logic                          s2_last;
  logic                          s2_pair;
  logic                          s2_used;
  logic        [      BIN_W-1:0] s2_bin;
  logic signed [     TONE_W-1:0] s2_average_re      [CHAINS];
  logic signed [     TONE_W-1:0] s2_average_im      [CHAINS];
  logic signed [     DIFF_W-1:0] s2_diff_re         [CHAINS];
  logic signed [     DIFF_W-1:0] s2_diff_im         [CHAINS];
  logic signed [     TONE_W-1:0] s2_partner_re      [CHAINS];
  logic signed [     TONE_W-1:0] s2_partner_im      [CHAINS];

  // Accumulation stage
  logic                          s3_valid;
  logic                          s3_last;
  logic                          s3_pair;
  logic                          s3_used;
  logic        [   SQUARE_W-1:0] s3_square          [CHAINS];
  logic        [   SQUARE_W-1:0] s3_energy          [CHAINS];
  logic signed [    PRODUCT_W:0] s3_corr_re;
  logic signed [    PRODUCT_W:0] s3_corr_im;
  logic        [NOISE_SUM_W-1:0] noise_sum          [CHAINS];
  logic        [NOISE_SUM_W-1:0] energy_sum         [CHAINS];
  logic        [     RANK_W-1:0] chain_rank         [CHAINS];
  logic        [     RANK_W-1:0] best_rank;
  logic        [NOISE_SUM_W-1:0] best_sum;
  logic signed [     CORR_W-1:0] corr_re;
  logic signed [     CORR_W-1:0] corr_im;
  logic                          long_pair;

  // Timing offset and weights
  logic        [     CORR_W-1:0] corr_magnitude;
  logic        [ CORR_LOG_W-1:0] corr_leading;
  logic        [ CORR_LOG_W-1:0] corr_shift;
  logic signed [   VECTOR_W-1:0] vector_x;
  logic signed [   VECTOR_W-1:0] vector_y;
  logic                          vector_start;
  logic                          vector_valid;
  logic signed [    ANGLE_W-1:0] vector_angle;
  logic        [     VECTOR_W:0] magnitude_unused;
  logic signed [      ANGLE_W:0] offset_fixed;
  logic signed [      ANGLE_W:0] offset_rounded;
  logic signed [      ANGLE_W:0] offset_samples;
  logic signed [      STO_W-1:0] offset_clamped;

  // Smoothing after the SIG
  logic                          sig_known;
  logic                          smooth_allowed;
  logic                          smooth_pending;

  // Width check and the 1 MHz write-back walk
  logic                          one_mhz;
  logic                          write_back;

  // Take the training symbols only
  assign is_store = (tones.tag.sym == SYM_LTF1A) || (tones.tag.sym == SYM_DLTF) ||
      (tones.tag.sym == SYM_LTF1C);
  assign is_average = (tones.tag.sym == SYM_LTF1B) || (tones.tag.sym == SYM_SIGB) ||
      (tones.tag.sym == SYM_LTF1D);
  assign accept = unit.enable && tones.valid && (is_store || is_average);

  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      s0_valid <= 1'b0;
    end else if (unit.enable) begin
      s0_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s0_store <= is_store;
      s0_average <= is_average;
      s0_last <= tones.last;
      s0_long <= (tones.tag.sym == SYM_DLTF) || (tones.tag.sym == SYM_SIGB) ||
          (tones.tag.sym == SYM_LTF1C) || (tones.tag.sym == SYM_LTF1D);
      s0_late <= (tones.tag.sym == SYM_LTF1C) || (tones.tag.sym == SYM_LTF1D);
      s0_first <= tones.first;
      s0_bin <= tones.bin;
      s0_re <= tones.re;
      s0_im <= tones.im;
      s0_exponent <= tones.exponent;
      symbol_tag <= tones.tag.tag;
      if (tones.first) begin
        size_log2 <= tones.size_log2;
      end
    end
  end

  // Wipe off the training sequence
  kd_chest_ltf u_ltf (
      .size_log2(size_log2),
      .bin(s0_bin),
      .used(used),
      .negative(negative),
      .pair_used(pair_used),
      .segment_start(segment_unused)
  );

  always_comb begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      wiped_re[chain] = '0;
      wiped_im[chain] = '0;
      if (used) begin
        wiped_re[chain] = negative ? negate(s0_re[chain]) : s0_re[chain];
        wiped_im[chain] = negative ? negate(s0_im[chain]) : s0_im[chain];
      end
    end
  end

  // Hold the first symbol of each pair, even and odd bins apart
  always_comb begin
    hold_write = 1'b0;
    hold_write_odd = 1'b0;
    hold_write_address = '0;
    hold_write_data = '0;
    if (s0_valid && s0_store) begin
      hold_write = 1'b1;
      hold_write_odd = s0_bin[0] ^ s0_late;
      hold_write_address = HOLD_ADDR_W'(s0_bin >> 1) + (s0_late ? LATE_BASE : '0);
      for (int chain = 0; chain < CHAINS; chain++) begin
        hold_write_data[chain*2*TONE_W+:TONE_W] = wiped_re[chain];
        hold_write_data[chain*2*TONE_W+TONE_W+:TONE_W] = wiped_im[chain];
      end
    end else if (s2_valid) begin
      hold_write = 1'b1;
      hold_write_odd = s2_bin[0];
      hold_write_address = HOLD_ADDR_W'(s2_bin >> 1);
      for (int chain = 0; chain < CHAINS; chain++) begin
        hold_write_data[chain*2*TONE_W+:TONE_W] = s2_average_re[chain];
        hold_write_data[chain*2*TONE_W+TONE_W+:TONE_W] = s2_average_im[chain];
      end
    end else if (rotated_valid && write_back) begin
      hold_write = 1'b1;
      hold_write_odd = rotated_bin[0];
      hold_write_address = HOLD_ADDR_W'(rotated_bin >> 1);
      hold_write_data = rotated_data;
    end
  end

  // Read LTF1C from the other bank beside the A/B average of the same bin
  assign hold_read = pass_read || (s0_valid && s0_average);

  always_comb begin
    even_read_address = HOLD_ADDR_W'(s0_bin >> 1);
    odd_read_address  = HOLD_ADDR_W'(s0_bin >> 1);
    if (pass_read) begin
      even_read_address = HOLD_ADDR_W'(pass_bin >> 1);
      odd_read_address  = HOLD_ADDR_W'(pass_bin >> 1);
    end else if (s0_late && s0_bin[0]) begin
      even_read_address = HOLD_ADDR_W'(s0_bin >> 1) + LATE_BASE;
    end else if (s0_late) begin
      odd_read_address = HOLD_ADDR_W'(s0_bin >> 1) + LATE_BASE;
    end
  end

  kd_ram_1r1w #(
      .WORDS(HOLD_WORDS),
      .WIDTH(HOLD_W)
  ) u_hold_even (
      .clk(clk),
      .write_enable(unit.enable && hold_write && !hold_write_odd),
      .write_address(hold_write_address),
      .write_data(hold_write_data),
      .read_enable(unit.enable && hold_read),
      .read_address(even_read_address),
      .read_data(even_data)
  );

  kd_ram_1r1w #(
      .WORDS(HOLD_WORDS),
      .WIDTH(HOLD_W)
  ) u_hold_odd (
      .clk(clk),
      .write_enable(unit.enable && hold_write && hold_write_odd),
      .write_address(hold_write_address),
      .write_data(hold_write_data),
      .read_enable(unit.enable && hold_read),
      .read_address(odd_read_address),
      .read_data(odd_data)
  );

  always_ff @(posedge clk) begin
    if (unit.enable && pass_read) begin
      pass_odd_q <= pass_bin[0];
    end
  end

  assign pass_data = pass_odd_q ? odd_data : even_data;

  // Register the second symbol beside the held word
  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      s1_valid <= 1'b0;
    end else if (unit.enable) begin
      s1_valid <= s0_valid && s0_average;
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && s0_valid) begin
      s1_last <= s0_last;
      s1_used <= used;
      s1_pair <= s0_bin[0] && pair_used && !s0_late;
      s1_late <= s0_late;
      s1_first <= s0_first;
      s1_bin <= s0_bin;
      s1_re <= wiped_re;
      s1_im <= wiped_im;
      s1_exponent <= s0_exponent;
      if (s0_store && !s0_late) begin
        store_exponent <= s0_exponent;
      end
      if (s0_store && s0_late) begin
        late_exponent <= s0_exponent;
      end
    end
  end

  // Align the symbols to the largest block exponent
  always_comb begin
    merge_exponent = (s1_exponent > store_exponent) ? s1_exponent : store_exponent;
    if (s1_late) begin
      merge_exponent = (s1_exponent > estimate_exponent) ? s1_exponent : estimate_exponent;
      if (late_exponent > merge_exponent) begin
        merge_exponent = late_exponent;
      end
    end
    held_shift = merge_exponent - (s1_late ? estimate_exponent : store_exponent);
    late_shift = merge_exponent - late_exponent;
    new_shift  = merge_exponent - s1_exponent;
  end

  assign early_shift = held_shift;

  always_comb begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      if (s1_bin[0]) begin
        held_re[chain] = odd_data[chain*2*TONE_W+:TONE_W];
        held_im[chain] = odd_data[chain*2*TONE_W+TONE_W+:TONE_W];
      end else begin
        held_re[chain] = even_data[chain*2*TONE_W+:TONE_W];
        held_im[chain] = even_data[chain*2*TONE_W+TONE_W+:TONE_W];
      end
      aligned_held_re[chain] = DIFF_W'(held_re[chain]) >>> held_shift;
      aligned_held_im[chain] = DIFF_W'(held_im[chain]) >>> held_shift;
      aligned_new_re[chain]  = DIFF_W'(s1_re[chain]) >>> new_shift;
      aligned_new_im[chain]  = DIFF_W'(s1_im[chain]) >>> new_shift;
      if (s1_bin[0]) begin
        aligned_late_re[chain] = DIFF_W'($signed(even_data[chain*2*TONE_W+:TONE_W])) >>> late_shift;
        aligned_late_im[chain] = DIFF_W'($signed(even_data[chain*2*TONE_W+TONE_W+:TONE_W])) >>>
            late_shift;
      end else begin
        aligned_late_re[chain] = DIFF_W'($signed(odd_data[chain*2*TONE_W+:TONE_W])) >>> late_shift;
        aligned_late_im[chain] = DIFF_W'($signed(odd_data[chain*2*TONE_W+TONE_W+:TONE_W])) >>>
            late_shift;
      end
    end
  end

  // Average, difference and the even partner
  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      s2_valid <= 1'b0;
    end else if (unit.enable) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [MERGE_W-1:0] total_re;
    logic signed [MERGE_W-1:0] total_im;
    if (unit.enable && s1_valid) begin
      s2_last <= s1_last;
      s2_pair <= s1_pair;
      s2_used <= s1_used;
      s2_bin  <= s1_bin;
      for (int chain = 0; chain < CHAINS; chain++) begin
        if (s1_late) begin
          // Four symbols, the rotated A/B average counting twice
          total_re = (MERGE_W'(aligned_held_re[chain]) <<< 1) + MERGE_W'(aligned_late_re[chain]) +
              MERGE_W'(aligned_new_re[chain]) + MERGE_W'(2);
          total_im = (MERGE_W'(aligned_held_im[chain]) <<< 1) + MERGE_W'(aligned_late_im[chain]) +
              MERGE_W'(aligned_new_im[chain]) + MERGE_W'(2);
          s2_average_re[chain] <= TONE_W'(total_re >>> 2);
          s2_average_im[chain] <= TONE_W'(total_im >>> 2);
          s2_diff_re[chain] <= aligned_late_re[chain] - aligned_new_re[chain];
          s2_diff_im[chain] <= aligned_late_im[chain] - aligned_new_im[chain];
        end else begin
          total_re = MERGE_W'(aligned_held_re[chain]) + MERGE_W'(aligned_new_re[chain]) + 1;
          total_im = MERGE_W'(aligned_held_im[chain]) + MERGE_W'(aligned_new_im[chain]) + 1;
          s2_average_re[chain] <= TONE_W'(total_re >>> 1);
          s2_average_im[chain] <= TONE_W'(total_im >>> 1);
          s2_diff_re[chain] <= aligned_held_re[chain] - aligned_new_re[chain];
          s2_diff_im[chain] <= aligned_held_im[chain] - aligned_new_im[chain];
        end
        s2_partner_re[chain] <= even_data[chain*2*TONE_W+:TONE_W];
        s2_partner_im[chain] <= even_data[chain*2*TONE_W+TONE_W+:TONE_W];
      end
    end
  end

  // Square the difference and correlate adjacent tones
  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      s3_valid <= 1'b0;
    end else if (unit.enable) begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [PRODUCT_W:0] sum_re;
    logic signed [PRODUCT_W:0] sum_im;
    if (unit.enable && s2_valid) begin
      s3_last <= s2_last;
      s3_pair <= s2_pair;
      s3_used <= s2_used;
      sum_re = '0;
      sum_im = '0;
      for (int chain = 0; chain < CHAINS; chain++) begin
        s3_square[chain] <= SQUARE_W'(SQUARE_W'(s2_diff_re[chain]) * SQUARE_W'(s2_diff_re[chain])) +
            SQUARE_W'(SQUARE_W'(s2_diff_im[chain]) * SQUARE_W'(s2_diff_im[chain]));
        s3_energy[chain] <= SQUARE_W'(
            SQUARE_W'(s2_average_re[chain]) * SQUARE_W'(s2_average_re[chain])) + SQUARE_W'(
            SQUARE_W'(s2_average_im[chain]) * SQUARE_W'(s2_average_im[chain]));
        sum_re = sum_re + (PRODUCT_W + 1)'(
            (PRODUCT_W + 1)'(s2_average_re[chain]) * (PRODUCT_W + 1)'(s2_partner_re[chain]) +
            (PRODUCT_W + 1)'(s2_average_im[chain]) * (PRODUCT_W + 1)'(s2_partner_im[chain]));
        sum_im = sum_im + (PRODUCT_W + 1)'(
            (PRODUCT_W + 1)'(s2_average_im[chain]) * (PRODUCT_W + 1)'(s2_partner_re[chain]) -
            (PRODUCT_W + 1)'(s2_average_re[chain]) * (PRODUCT_W + 1)'(s2_partner_im[chain]));
      end
      s3_corr_re <= sum_re;
      s3_corr_im <= sum_im;
    end
  end

  // Accumulate noise and correlation over the symbol
  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      corr_re <= '0;
      corr_im <= '0;
      for (int chain = 0; chain < CHAINS; chain++) begin
        noise_sum[chain] <= '0;
      end
    end else if (unit.enable) begin
      if (s0_valid && s0_store && !s0_late) begin
        corr_re <= '0;
        corr_im <= '0;
        for (int chain = 0; chain < CHAINS; chain++) begin
          noise_sum[chain] <= '0;
        end
      end else if (s1_valid && s1_late && s1_first) begin
        // Bring the LTF1A/B noise to the exponent of the four-symbol average
        for (int chain = 0; chain < CHAINS; chain++) begin
          noise_sum[chain] <= noise_sum[chain] >> (2 * early_shift);
        end
      end else if (s3_valid) begin
        if (s3_pair) begin
          corr_re <= corr_re + CORR_W'(s3_corr_re);
          corr_im <= corr_im + CORR_W'(s3_corr_im);
        end
        if (s3_used) begin
          for (int chain = 0; chain < CHAINS; chain++) begin
            noise_sum[chain] <= noise_sum[chain] + NOISE_SUM_W'(s3_square[chain]);
          end
        end
      end
    end
  end

  // Sum the energy of the average, restarted with every pair so that it matches the estimate
  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        energy_sum[chain] <= '0;
      end
    end else if (unit.enable) begin
      if (s0_valid && s0_store) begin
        for (int chain = 0; chain < CHAINS; chain++) begin
          energy_sum[chain] <= '0;
        end
      end else if (s3_valid && s3_used) begin
        for (int chain = 0; chain < CHAINS; chain++) begin
          energy_sum[chain] <= energy_sum[chain] + NOISE_SUM_W'(s3_energy[chain]);
        end
      end
    end
  end

  // Rank each chain for the reference of the weights pass. A chain is live when its estimate
  // carries more energy than noise alone leaves in it, a quarter of the difference energy with
  // two symbols and a sixteenth with four, and silent when it carries none.
  always_comb begin
    logic [NOISE_SUM_W+1:0] scaled_energy;
    for (int chain = 0; chain < CHAINS; chain++) begin
      scaled_energy = (NOISE_SUM_W + 2)'(energy_sum[chain]) << (one_mhz ? 2 : 1);
      if (scaled_energy > (NOISE_SUM_W + 2)'(noise_sum[chain])) begin
        chain_rank[chain] = RANK_LIVE;
      end else if (energy_sum[chain] == '0) begin
        chain_rank[chain] = RANK_SILENT;
      end else begin
        chain_rank[chain] = RANK_OTHER;
      end
    end
  end

  // Find the smallest noise sum of the best rank
  always_comb begin
    best_rank = chain_rank[0];
    best_sum  = noise_sum[0];
    for (int chain = 1; chain < CHAINS; chain++) begin
      if (chain_rank[chain] < best_rank ||
          (chain_rank[chain] == best_rank && noise_sum[chain] < best_sum)) begin
        best_rank = chain_rank[chain];
        best_sum  = noise_sum[chain];
      end
    end
  end

  // Raise the noise sum of a chain below the best rank to that sum, so that the weights pass,
  // which takes the quietest chain as its reference, never takes a chain without a signal. Keep
  // every sum above zero so that the ratios stay defined.
  always_ff @(posedge clk) begin
    logic [NOISE_SUM_W-1:0] raised;
    if (!rst_n || unit.flush) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        noise_floor[chain] <= NOISE_SUM_W'(1);
      end
    end else if (unit.enable) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        raised = noise_sum[chain];
        if (chain_rank[chain] != best_rank && raised < best_sum) begin
          raised = best_sum;
        end
        noise_floor[chain] <= (raised == '0) ? NOISE_SUM_W'(1) : raised;
      end
    end
  end

  // Normalize the correlation for the vectoring CORDIC
  always_comb begin
    logic [CORR_W-1:0] magnitude_re;
    logic [CORR_W-1:0] magnitude_im;
    magnitude_re = corr_re[CORR_W-1] ? CORR_W'(-corr_re) : CORR_W'(corr_re);
    magnitude_im = corr_im[CORR_W-1] ? CORR_W'(-corr_im) : CORR_W'(corr_im);
    corr_magnitude = magnitude_re | magnitude_im;
    corr_leading = leading_one(corr_magnitude);
    corr_shift = (corr_leading > CORR_LOG_W'(VECTOR_W - 3)) ?
        corr_leading - CORR_LOG_W'(VECTOR_W - 3) : '0;
    vector_x = VECTOR_W'(corr_re >>> corr_shift);
    vector_y = VECTOR_W'(corr_im >>> corr_shift);
  end

  kd_cordic_vector #(
      .IN_W(VECTOR_W),
      .ANGLE_W(ANGLE_W)
  ) u_vector (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .in_valid(vector_start),
      .x(vector_x),
      .y(vector_y),
      .out_valid(vector_valid),
      .angle(vector_angle),
      .magnitude(magnitude_unused)
  );

  // Turn the slope into a whole-sample shift relative to the T_cp/2 back-off
  always_comb begin
    offset_fixed = (ANGLE_W + 1)'(vector_angle) + (ANGLE_W + 1)'(1 << (ANGLE_W - 3));
    offset_rounded = (offset_fixed + ((ANGLE_W + 1)'(1) <<< (ANGLE_W - 1 - int'(size_log2))))
        >>> (ANGLE_W - int'(size_log2));
    offset_samples = -offset_rounded;

    // At 1 MHz read the slope as up to 24 samples early, because LTF1C/D sit behind a single
    // guard interval and a coarse timing of 1.5 T_cp early turns the A/B slope by half a turn
    if (size_log2 == 4'd5 && offset_samples < -(ANGLE_W + 1)'(8)) begin
      offset_samples = offset_samples + (ANGLE_W + 1)'(32);
    end
    if (offset_samples > (ANGLE_W + 1)'(STO_MAX)) begin
      offset_clamped = STO_MAX;
    end else if (offset_samples < (ANGLE_W + 1)'(STO_MIN)) begin
      offset_clamped = STO_MIN;
    end else begin
      offset_clamped = STO_W'(offset_samples);
    end
  end

  // Sequence timing offset, weights and readiness
  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      state <= ST_IDLE;
      vector_start <= 1'b0;
      weights_start <= 1'b0;
      timing_offset.valid <= 1'b0;
      weights.estimate_ready <= 1'b0;
      long_pair <= 1'b0;
      smooth_pass <= 1'b0;
      score_walk <= 1'b0;
      write_back <= 1'b0;
      width_event.valid <= 1'b0;
    end else if (unit.enable) begin
      vector_start <= 1'b0;
      weights_start <= 1'b0;
      timing_offset.valid <= 1'b0;
      width_event.valid <= 1'b0;
      if (s0_valid && s0_store) begin
        long_pair <= s0_long;
      end
      case (state)
        ST_IDLE: begin
          if (s3_valid && s3_last) begin
            if (long_pair) begin
              state <= ST_WEIGHTS;
              weights_start <= 1'b1;
              smooth_pass <= smooth_allowed;
              score_walk <= 1'b0;
              write_back <= 1'b0;
              weights.estimate_ready <= 1'b0;
            end else begin
              state <= ST_ANGLE;
              vector_start <= 1'b1;
            end
          end else if (smooth_pending) begin
            state <= ST_WEIGHTS;
            weights_start <= 1'b1;
            smooth_pass <= 1'b1;
            score_walk <= 1'b0;
            write_back <= 1'b0;
            weights.estimate_ready <= 1'b0;
          end
        end
        ST_ANGLE: begin
          if (vector_valid) begin
            state <= ST_WEIGHTS;
            weights_start <= 1'b1;
            smooth_pass <= 1'b0;
            score_walk <= 1'b1;
            write_back <= one_mhz;
            weights.estimate_ready <= 1'b0;
          end
        end
        default: begin
          // Hold the offset until the LTF1 walk is done. The synchronizer starts the SIG1 burst
          // on the offset, at once if its samples are in the ring, and its tones must not meet
          // the walk. At 1 MHz the walk also turns the A/B average into the frame of LTF1C.
          if (weights_done) begin
            state <= ST_IDLE;
            weights.estimate_ready <= !write_back;
            timing_offset.valid <= score_walk;
            width_event.valid <= score_walk && !score_met;
            score_walk <= 1'b0;
            write_back <= 1'b0;
          end
        end
      endcase
      if (accept && is_store && tones.first && tones.tag.sym == SYM_LTF1A) begin
        weights.estimate_ready <= 1'b0;
      end
    end
  end

  // Smooth the LTF1 estimate again once an S1G_SHORT SIG asks for it
  assign smooth_allowed = cfg.smoothing_enable && sig_known && sig_result.ctx.smoothing;

  always_ff @(posedge clk) begin
    if (!rst_n || unit.flush) begin
      sig_known <= 1'b0;
      smooth_pending <= 1'b0;
    end else if (unit.enable) begin
      if (accept && tones.first && tones.tag.sym == SYM_LTF1A) begin
        sig_known <= 1'b0;
        smooth_pending <= 1'b0;
      end else if (sig_result.done && sig_result.crc_ok && sig_result.ctx.tag == symbol_tag) begin
        sig_known <= 1'b1;
        smooth_pending <= cfg.smoothing_enable && sig_result.ctx.smoothing &&
            ((sig_result.ctx.fmt == FMT_SHORT && !long_pair) || sig_result.ctx.fmt == FMT_1M);
      end else if (state == ST_IDLE && !(s3_valid && s3_last)) begin
        smooth_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && s1_valid && s1_last) begin
      estimate_exponent <= merge_exponent;
    end
  end

  assign one_mhz = (size_log2 == 4'd5);

  always_ff @(posedge clk) begin
    if (unit.enable && state == ST_ANGLE && vector_valid) begin
      width_event.tag <= symbol_tag;
    end
  end

  assign width_event.event_code = EV_UNSUPPORTED;

  always_ff @(posedge clk) begin
    if (unit.enable && state == ST_IDLE && s3_valid && s3_last) begin
      if (long_pair) begin
        increment <= '0;
      end else begin
        increment <= ANGLE_W'(1 << (ANGLE_W - 4));
      end
    end else if (unit.enable && state == ST_ANGLE && vector_valid) begin
      timing_offset.offset <= offset_clamped;
      timing_offset.tag <= symbol_tag;
      increment <= ANGLE_W'(1 << (ANGLE_W - 4)) +
          ANGLE_W'(ANGLE_W'(offset_clamped) << (ANGLE_W - int'(size_log2)));
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && weights_done) begin
      weights.estimate_tag <= symbol_tag;
      weights.estimate_exponent <= estimate_exponent;
      weights.estimate_smoothed <= smooth_pass;
    end
  end

  // Stay busy through the output pulses, because the controller gates the enable at 1 MHz
  assign unit.idle = (state == ST_IDLE) && !smooth_pending && !weights_busy && !s0_valid &&
      !s1_valid && !s2_valid && !s3_valid && !timing_offset.valid && !width_event.valid;

endmodule
