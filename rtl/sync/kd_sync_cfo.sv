// Fine CFO over the STF

module kd_sync_cfo
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned RING_LOG2 = 10
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              enable,
    input  logic                              clear,
    input  logic                              start,
    input  logic                [INDEX_W-1:0] stf_end,
    input  logic signed         [  CFO_W-1:0] coarse_cfo,
    input  logic                [        3:0] size_log2,
    input  logic                [INDEX_W-1:0] arrived_index,
    input  logic                              arrived_known,
           kd_ring_rd_if.reader               ring,
    output logic                              done,
    output logic signed         [  CFO_W-1:0] cfo,
    output logic                [  ADC_W-1:0] peak,
    output logic                              busy
);

  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 2 * ADC_W;
  localparam int unsigned PRODUCT_W = 2 * ADC_W + 1;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned CORDIC_W = 16;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned WORD_COUNT_W = 5;
  localparam int unsigned SHIFT_W = $clog2(SUM_W);

  // 1/5 with 2^16 = 1.0, for the division by the lag 5L
  localparam logic [15:0] ONE_FIFTH = 16'd13107;
  localparam int unsigned ONE_FIFTH_SHIFT = 16;
  localparam int unsigned SCALED_W = CFO_W + 17;

  // The 1 MHz lag of 32 samples, a power of two
  localparam logic [3:0] SIZE_1MHZ = 4'd5;
  localparam int unsigned LAG_1MHZ_LOG2 = 5;

  typedef enum logic [2:0] {
    CFO_IDLE,
    CFO_WAIT,
    CFO_READ_EARLY,
    CFO_READ_LATE,
    CFO_ACCUMULATE,
    CFO_NORMALIZE,
    CFO_ANGLE,
    CFO_FINISH
  } cfo_state_e;

  logic                           angle_valid;
  cfo_state_e                     state;
  logic        [     INDEX_W-1:0] stf_end_q;
  logic        [     INDEX_W-1:0] early_index;
  logic        [     INDEX_W-1:0] late_index;
  logic        [WORD_COUNT_W-1:0] words_left;
  logic        [             1:0] lane;
  logic        [             1:0] returned;
  logic signed [       CFO_W-1:0] coarse_q;
  logic        [             3:0] size_q;
  logic        [     INDEX_W-1:0] repetition;
  logic        [     INDEX_W-1:0] lag;
  logic        [     INDEX_W-1:0] pair_count;
  logic        [     INDEX_W-1:0] first_pair;
  logic        [     INDEX_W-1:0] last_needed;
  logic        [     INDEX_W-1:0] aligned_pair;
  logic        [WORD_COUNT_W-1:0] word_count;
  logic                           narrow;
  logic        [     INDEX_W-1:0] margin;

  // STF repetition L and the lag, 5L or 4L at 1 MHz
  assign narrow = size_q == SIZE_1MHZ;
  assign repetition = INDEX_W'(1) << (size_q - 4'd2);
  assign lag = narrow ? (repetition << 2) : (repetition << 2) + repetition;

  // Pair the fifth repetition with the tenth, after the gain loop has settled, and leave out the
  // last L/4 samples before the STF end, so that a late STF end estimate of up to L/4 samples
  // keeps LTF1 out of the sum. The 1 MHz STF may repeat only every 16 samples, so it is paired
  // at 32 samples, over 64 pairs that end 4 samples before the STF end.
  assign pair_count = narrow ? (repetition << 3) : repetition - (repetition >> 2);
  assign margin = narrow ? (repetition >> 1) : (repetition >> 2);
  assign first_pair = stf_end_q - lag - pair_count - margin;
  assign aligned_pair = first_pair & ~INDEX_W'(LANES - 1);
  assign last_needed = first_pair + lag + pair_count - 1'b1;
  assign word_count = WORD_COUNT_W'((pair_count >> 2) + INDEX_W'(first_pair[1:0] != 2'd0));

  // Words of the early and late halves of the current pair
  logic [LANES*LANE_W-1:0] early_word[CHAINS];
  logic [LANES*LANE_W-1:0] late_word [CHAINS];

  assign ring.word_address = (state == CFO_READ_LATE) ? late_index[RING_LOG2-1:2] :
      early_index[RING_LOG2-1:2];
  assign ring.request = enable && (state == CFO_READ_EARLY || state == CFO_READ_LATE);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= CFO_IDLE;
      words_left <= '0;
      lane <= '0;
      early_index <= '0;
      late_index <= '0;
      stf_end_q <= '0;
      coarse_q <= '0;
      size_q <= 4'd6;
    end else if (enable) begin
      case (state)
        CFO_IDLE: begin
          if (start) begin
            stf_end_q <= stf_end;
            coarse_q <= coarse_cfo;
            size_q <= size_log2;
            state <= CFO_WAIT;
          end
        end

        // Wait until the last late sample is in the ring
        CFO_WAIT: begin
          early_index <= aligned_pair;
          late_index <= aligned_pair + lag;
          words_left <= word_count;
          lane <= '0;
          if (arrived_known && index_reached(arrived_index, last_needed)) begin
            state <= CFO_READ_EARLY;
          end
        end

        CFO_READ_EARLY: begin
          if (ring.grant) begin
            state <= CFO_READ_LATE;
          end
        end

        CFO_READ_LATE: begin
          if (ring.grant) begin
            state <= CFO_ACCUMULATE;
          end
        end

        // Multiply one lane per cycle once both words are back
        CFO_ACCUMULATE: begin
          if (returned == 2'd2) begin
            lane <= lane + 1'b1;
            if (lane == 2'd3) begin
              early_index <= early_index + INDEX_W'(LANES);
              late_index <= late_index + INDEX_W'(LANES);
              words_left <= words_left - 1'b1;
              state <= (words_left == WORD_COUNT_W'(1)) ? CFO_NORMALIZE : CFO_READ_EARLY;
            end
          end
        end

        CFO_NORMALIZE: state <= CFO_ANGLE;

        CFO_ANGLE: begin
          if (angle_valid) begin
            state <= CFO_FINISH;
          end
        end

        CFO_FINISH: state <= CFO_IDLE;

        default: state <= CFO_IDLE;
      endcase
    end
  end

  // Count the returned words of the pair, the early one first. A word that returns after the
  // enable has dropped is still taken, because the ring keeps running and will not send it again.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      returned <= '0;
    end else if (enable && state == CFO_READ_EARLY && ring.grant) begin
      returned <= '0;
    end else if (ring.read_valid) begin
      returned <= returned + 1'b1;
    end
  end

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_capture
    always_ff @(posedge clk) begin
      if (ring.read_valid) begin
        if (returned == '0) begin
          early_word[chain] <= ring.read_data[chain];
        end else begin
          late_word[chain] <= ring.read_data[chain];
        end
      end
    end
  end

  // Sum conj(early) * late over chains and lanes
  logic                      accumulate;
  logic signed [  SUM_W-1:0] sum_re;
  logic signed [  SUM_W-1:0] sum_im;
  logic signed [  SUM_W-1:0] lane_re;
  logic signed [  SUM_W-1:0] lane_im;
  logic        [  ADC_W-1:0] lane_peak;

  // Lanes of the first and last words outside the pairs are skipped
  logic        [INDEX_W-1:0] pair_offset;
  logic                      lane_used;

  assign pair_offset = early_index + INDEX_W'(lane) - first_pair;
  assign lane_used   = pair_offset < pair_count;
  assign accumulate  = enable && state == CFO_ACCUMULATE && returned == 2'd2 && lane_used;

  always_comb begin
    lane_re   = '0;
    lane_im   = '0;
    lane_peak = '0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      logic signed [    ADC_W-1:0] early_re;
      logic signed [    ADC_W-1:0] early_im;
      logic signed [    ADC_W-1:0] late_re;
      logic signed [    ADC_W-1:0] late_im;
      logic signed [PRODUCT_W-1:0] product_re;
      logic signed [PRODUCT_W-1:0] product_im;
      early_re = early_word[chain][lane*LANE_W+:ADC_W];
      early_im = early_word[chain][lane*LANE_W+ADC_W+:ADC_W];
      late_re = late_word[chain][lane*LANE_W+:ADC_W];
      late_im = late_word[chain][lane*LANE_W+ADC_W+:ADC_W];
      product_re = PRODUCT_W'(early_re * late_re) + PRODUCT_W'(early_im * late_im);
      product_im = PRODUCT_W'(early_re * late_im) - PRODUCT_W'(early_im * late_re);
      lane_re = lane_re + SUM_W'(product_re);
      lane_im = lane_im + SUM_W'(product_im);
      lane_peak = max_part(lane_peak, early_re, early_im);
      lane_peak = max_part(lane_peak, late_re, late_im);
    end
  end

  function automatic logic [ADC_W-1:0] magnitude_part(logic signed [ADC_W-1:0] value);
    return value[ADC_W-1] ? ADC_W'(-value) : ADC_W'(value);
  endfunction

  function automatic logic [ADC_W-1:0] max_part(logic [ADC_W-1:0] current,
                                                logic signed [ADC_W-1:0] part_re,
                                                logic signed [ADC_W-1:0] part_im);
    logic [ADC_W-1:0] result;
    result = current;
    if (magnitude_part(part_re) > result) result = magnitude_part(part_re);
    if (magnitude_part(part_im) > result) result = magnitude_part(part_im);
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sum_re <= '0;
      sum_im <= '0;
      peak   <= '0;
    end else if (enable) begin
      if (state == CFO_IDLE && start) begin
        sum_re <= '0;
        sum_im <= '0;
        peak   <= '0;
      end else if (accumulate) begin
        sum_re <= sum_re + lane_re;
        sum_im <= sum_im + lane_im;
        if (lane_peak > peak) begin
          peak <= lane_peak;
        end
      end
    end
  end

  // Normalize the sum to the CORDIC input width
  logic        [ SHIFT_W-1:0] headroom;
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  logic                       cordic_valid;

  always_comb begin
    headroom = SHIFT_W'(SUM_W - CORDIC_W);
    for (int bit_index = SUM_W - 2; bit_index >= CORDIC_W - 1; bit_index--) begin
      if ((sum_re[bit_index] != sum_re[SUM_W-1]) || (sum_im[bit_index] != sum_im[SUM_W-1])) begin
        if (SHIFT_W'(SUM_W - 2 - bit_index) < headroom) begin
          headroom = SHIFT_W'(SUM_W - 2 - bit_index);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cordic_valid <= 1'b0;
    end else if (enable) begin
      cordic_valid <= state == CFO_NORMALIZE;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && state == CFO_NORMALIZE) begin
      cordic_x <= CORDIC_W'((sum_re <<< headroom) >>> (SUM_W - CORDIC_W));
      cordic_y <= CORDIC_W'((sum_im <<< headroom) >>> (SUM_W - CORDIC_W));
    end
  end

  // Angle of the lag product
  logic        [ CORDIC_W:0] unused_magnitude;
  logic signed [ANGLE_W-1:0] angle;

  kd_cordic_vector #(
      .IN_W   (CORDIC_W),
      .ANGLE_W(ANGLE_W)
  ) u_angle (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (cordic_valid),
      .x        (cordic_x),
      .y        (cordic_y),
      .out_valid(angle_valid),
      .angle    (angle),
      .magnitude(unused_magnitude)
  );

  // Remove the coarse part and divide by the lag
  logic signed [CFO_W-1:0] residual;
  logic signed [CFO_W-1:0] coarse_lag;
  logic signed [SCALED_W-1:0] scaled;
  logic signed [CFO_W-1:0] fine;

  assign coarse_lag = coarse_q * $signed(lag);
  assign residual = {angle, (CFO_W - ANGLE_W)'(0)} - coarse_lag;
  assign scaled = SCALED_W'(residual) * $signed({1'b0, ONE_FIFTH});
  assign fine = narrow ? (residual >>> LAG_1MHZ_LOG2) :
      CFO_W'(scaled >>> (ONE_FIFTH_SHIFT + int'(size_q) - 2));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      done <= 1'b0;
      cfo  <= '0;
    end else if (enable) begin
      done <= state == CFO_ANGLE && angle_valid;
      if (state == CFO_ANGLE && angle_valid) begin
        cfo <= coarse_q + fine;
      end
    end
  end

  assign busy = state != CFO_IDLE;

endmodule
