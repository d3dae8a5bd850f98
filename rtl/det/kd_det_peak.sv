// Peak qualification and detection report

module kd_det_peak
  import kd_pkg::*;
#(
    parameter int unsigned CORR_W = 37,
    parameter int unsigned POWER_SUM_W = 35,
    parameter int unsigned RISE_W = 13,
    localparam int unsigned LAG_LOG2_W = 3
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          enable,
    input  logic                          restart,
    input  logic        [ LAG_LOG2_W-1:0] lag_log2,
    input  logic                          half_turn,
    input  logic                          long_window,
    input  logic        [            7:0] threshold,
    input  logic        [            7:0] rise_db,
    input  logic                          sum_valid,
    input  logic        [    INDEX_W-1:0] sum_index,
    input  logic                          sum_complete,
    input  logic signed [     CORR_W-1:0] corr_re,
    input  logic signed [     CORR_W-1:0] corr_im,
    input  logic        [POWER_SUM_W-1:0] power,
    input  logic signed [     RISE_W-1:0] early_reference,
    output logic                          detect,
    output logic        [    INDEX_W-1:0] stf_end,
    output logic signed [      CFO_W-1:0] coarse_cfo,
    output logic        [           15:0] metric,
    output logic                          busy
);

  // Window lengths are 9 L for the correlation and 3 L for the early power, so the
  // rise check adds 10 log10(3) dB, in quarter decibels.
  localparam int unsigned RISE_OFFSET_QDB = 19;
  // At 1 MHz the window of 19 periods against three blocks of two periods adds 5.0 dB
  localparam int unsigned RISE_OFFSET_1MHZ_QDB = 20;

  localparam int unsigned MAG_W = CORR_W;
  localparam int unsigned SCALED_W = MAG_W + 8;
  localparam int unsigned DB_W = 10;
  localparam int unsigned CORDIC_W = 16;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned SHIFT_W = $clog2(MAG_W);
  localparam int unsigned QUOTIENT_W = 10;
  localparam int unsigned DIVIDEND_W = SCALED_W + 1;
  localparam int unsigned COUNT_W = $clog2(QUOTIENT_W + 1);
  // Blocks from the start of a search after which its early blocks lie wholly inside it
  localparam int unsigned LONG_SEARCH_BLOCKS = 16;
  localparam int unsigned WINDOW_PERIODS = 9;
  localparam int unsigned WINDOW_1MHZ_SAMPLES = 152;

  typedef enum logic [2:0] {
    PEAK_SEARCH  = 3'd0,
    PEAK_TRACK   = 3'd1,
    PEAK_REPORT  = 3'd2,
    PEAK_BLOCKED = 3'd3,
    PEAK_FLOOR   = 3'd4
  } peak_state_e;

  // Qualification stage
  logic        [      MAG_W-1:0] abs_re;
  logic        [      MAG_W-1:0] abs_im;
  logic        [      MAG_W-1:0] larger;
  logic        [      MAG_W-1:0] smaller;
  logic        [      MAG_W-1:0] blended;
  logic        [      MAG_W-1:0] magnitude;
  logic        [   SCALED_W-1:0] scaled_magnitude;
  logic        [   SCALED_W-1:0] threshold_power;
  logic        [       DB_W-1:0] power_qdb;
  logic        [POWER_SUM_W-1:0] least_power;
  logic signed [     RISE_W-1:0] rise_needed;
  logic                          correlated;
  logic                          risen;

  logic                          check_valid;
  logic                          check_correlated;
  logic                          check_risen;
  logic        [      MAG_W-1:0] check_magnitude;
  logic        [    INDEX_W-1:0] check_index;
  logic signed [     CORR_W-1:0] check_re;
  logic signed [     CORR_W-1:0] check_im;
  logic        [POWER_SUM_W-1:0] check_power;
  logic        [       DB_W-1:0] check_power_qdb;
  logic signed [     RISE_W-1:0] check_rise_needed;

  // Peak tracking
  peak_state_e                   state;
  logic        [      MAG_W-1:0] peak_magnitude;
  logic        [    INDEX_W-1:0] peak_index;
  logic signed [     CORR_W-1:0] peak_re;
  logic signed [     CORR_W-1:0] peak_im;
  logic        [POWER_SUM_W-1:0] peak_power;
  logic        [       DB_W-1:0] peak_power_qdb;
  logic                          peak_risen;
  logic        [    INDEX_W-1:0] since_peak;
  logic        [    INDEX_W-1:0] hold_samples;
  logic                          hold_over;
  logic                          rise_seen;
  logic                          report_start;
  logic                          peak_restart;
  logic        [    INDEX_W-1:0] search_start;
  logic        [    INDEX_W-1:0] since_start;
  logic        [    INDEX_W-1:0] long_samples;
  logic                          search_long;
  logic                          long_now;
  logic        [    INDEX_W-1:0] window_samples;
  logic                          peak_left_window;
  logic                          above_floor;
  logic                          floor_passed;
  logic                          below_floor;
  logic        [    INDEX_W-1:0] early_bias;

  // Report
  logic        [      MAG_W-1:0] peak_abs_re;
  logic        [      MAG_W-1:0] peak_abs_im;
  logic        [      MAG_W-1:0] peak_span;
  logic        [    SHIFT_W-1:0] peak_msb;
  logic        [    SHIFT_W-1:0] normalize_shift;
  logic signed [   CORDIC_W-1:0] shifted_re;
  logic signed [   CORDIC_W-1:0] shifted_im;
  logic                          cordic_start;
  logic                          cordic_valid;
  logic signed [    ANGLE_W-1:0] cordic_angle;
  logic                          angle_done;
  logic signed [    ANGLE_W-1:0] angle_held;
  logic signed [    ANGLE_W-1:0] angle_periodic;
  logic        [ DIVIDEND_W-1:0] remainder;
  logic        [ DIVIDEND_W-1:0] divisor;
  logic        [ QUOTIENT_W-1:0] quotient;
  logic        [    COUNT_W-1:0] divide_count;
  logic                          divide_done;
  logic                          overflow;

  // Approximate the magnitude as max(hi, 7/8 hi + 1/2 lo)
  assign abs_re = corr_re[CORR_W-1] ? MAG_W'(-corr_re) : MAG_W'(corr_re);
  assign abs_im = corr_im[CORR_W-1] ? MAG_W'(-corr_im) : MAG_W'(corr_im);
  assign larger = (abs_re > abs_im) ? abs_re : abs_im;
  assign smaller = (abs_re > abs_im) ? abs_im : abs_re;
  assign blended = larger - (larger >> 3) + (smaller >> 1);
  assign magnitude = (blended > larger) ? blended : larger;

  // Compare the normalized metric with the threshold
  assign scaled_magnitude = {magnitude, 8'd0};
  assign threshold_power = SCALED_W'(threshold) * SCALED_W'(power);

  // Compare the window power with the early power
  kd_power_db #(
      .VALUE_W(POWER_SUM_W),
      .DB_W(DB_W)
  ) u_power_db (
      .value(power),
      .quarter_db(power_qdb)
  );

  // The early power comes referred to the gain of the window, so a gain change never reads as a
  // rise
  assign rise_needed = early_reference + RISE_W'({rise_db, 2'b00})
      + RISE_W'(long_window ? RISE_OFFSET_1MHZ_QDB : RISE_OFFSET_QDB);
  // Require the least power, 8 LSB^2 per 16 samples of a block. A window of zeros has C = P = 0
  // and would pass the comparison, and so would a window of a few sparse codes.
  assign least_power = long_window ? POWER_SUM_W'(8) : POWER_SUM_W'(1) << (lag_log2 - 1);
  assign correlated = sum_complete && (power >= least_power)
      && (scaled_magnitude >= threshold_power);
  assign risen = $signed(RISE_W'(power_qdb)) >= rise_needed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      check_correlated <= 1'b0;
      check_risen <= 1'b0;
    end else if (enable) begin
      check_valid <= sum_valid && !restart;
      check_correlated <= sum_valid && correlated;
      check_risen <= sum_valid && correlated && risen;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && sum_valid) begin
      check_magnitude <= magnitude;
      check_index <= sum_index;
      check_re <= corr_re;
      check_im <= corr_im;
      check_power <= power;
      check_power_qdb <= power_qdb;
      check_rise_needed <= rise_needed;
    end
  end

  // Track the peak until L samples have passed it
  assign hold_samples = INDEX_W'(1) << lag_log2;
  // Report L/4 early at 1 MHz, where the six STF tones let the OFDM that follows lift the
  // correlation for a few samples past the end of the STF
  assign early_bias = long_window ? INDEX_W'(2) : INDEX_W'(1) << (lag_log2 - 3);
  assign since_peak = check_index - peak_index;
  assign hold_over = (since_peak >= hold_samples) && !since_peak[INDEX_W-1];

  // The rise may pass only after the peak, when the early blocks still hold the end of a PPDU
  // that closely precedes the STF. The peak is kept, and its report waits while the correlation
  // holds, so that a late rise does not move the peak past the end of the STF.
  assign peak_risen = $signed(RISE_W'(peak_power_qdb)) >= check_rise_needed;
  assign report_start = check_valid && hold_over && (rise_seen || (check_risen && peak_risen))
      && !peak_restart;

  // A tone that passes the correlation test keeps a search going for as long as it lasts. Drop
  // the search at its first rise if that comes once the early blocks lie wholly inside the
  // search, or if the kept peak has left the window or its own power does not pass the rise,
  // because the rise then belongs to a signal that started after the peak. The first samples of
  // a signal over the tone still pass the correlation on the tone alone, so the next peak must
  // have twice the kept |C|.
  assign long_samples = (INDEX_W'(LONG_SEARCH_BLOCKS) << lag_log2) << long_window;
  assign since_start = check_index - search_start;
  assign long_now = search_long || ((since_start >= long_samples) && !since_start[INDEX_W-1]);
  assign window_samples = long_window ? INDEX_W'(WINDOW_1MHZ_SAMPLES)
      : INDEX_W'(WINDOW_PERIODS) << lag_log2;
  assign peak_left_window = (since_peak >= window_samples) && !since_peak[INDEX_W-1];
  assign peak_restart = check_valid && !rise_seen && check_risen
      && (long_now || (hold_over && (!peak_risen || peak_left_window)));
  assign above_floor = {1'b0, check_magnitude} > {peak_magnitude, 1'b0};
  assign floor_passed = check_valid && check_risen && above_floor;

  // Keep the floor after a search that ends without a report, until |C| falls below half of it.
  // A tone near the noise breaks its correlation now and then, and each new search would
  // otherwise give its power fluctuations another chance to pass the rise check.
  assign below_floor = check_valid && ({check_magnitude, 1'b0} < {1'b0, peak_magnitude});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rise_seen <= 1'b0;
    end else if (enable) begin
      if (restart || (state != PEAK_TRACK)) begin
        rise_seen <= check_valid && check_risen;
      end else if (check_valid && check_risen) begin
        rise_seen <= 1'b1;
      end
    end
  end

  // Age the search from its first sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_long <= 1'b0;
    end else if (enable) begin
      if (restart || (state != PEAK_TRACK)) begin
        search_long <= 1'b0;
      end else if (check_valid && long_now) begin
        search_long <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && check_valid && (state != PEAK_TRACK)) begin
      search_start <= check_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PEAK_SEARCH;
    end else if (enable) begin
      if (restart) begin
        state <= PEAK_SEARCH;
      end else begin
        case (state)
          PEAK_SEARCH: begin
            if (check_valid && check_correlated) begin
              state <= PEAK_TRACK;
            end
          end
          PEAK_TRACK: begin
            if (report_start) begin
              state <= PEAK_REPORT;
            end else if (peak_restart) begin
              state <= PEAK_FLOOR;
            end else if (check_valid && hold_over && !check_correlated) begin
              state <= PEAK_FLOOR;
            end
          end
          PEAK_FLOOR: begin
            if (floor_passed) begin
              state <= PEAK_TRACK;
            end else if (below_floor) begin
              state <= PEAK_SEARCH;
            end
          end
          PEAK_REPORT: begin
            if (detect) begin
              state <= PEAK_BLOCKED;
            end
          end
          default: begin
            if (check_valid && !check_correlated) begin
              state <= PEAK_SEARCH;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && check_valid && check_correlated
        && ((state == PEAK_SEARCH) || ((state == PEAK_TRACK) && (check_magnitude > peak_magnitude)
        && !report_start && !peak_restart) || ((state == PEAK_FLOOR) && floor_passed))) begin
      peak_magnitude <= check_magnitude;
      peak_index <= check_index;
      peak_re <= check_re;
      peak_im <= check_im;
      peak_power <= check_power;
      peak_power_qdb <= check_power_qdb;
    end
  end

  // Scale the peak into the arctangent input range
  assign peak_abs_re = peak_re[CORR_W-1] ? MAG_W'(-peak_re) : MAG_W'(peak_re);
  assign peak_abs_im = peak_im[CORR_W-1] ? MAG_W'(-peak_im) : MAG_W'(peak_im);
  assign peak_span   = peak_abs_re | peak_abs_im;

  always_comb begin
    peak_msb = '0;
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (peak_span[bit_index]) begin
        peak_msb = SHIFT_W'(bit_index);
      end
    end
  end

  assign normalize_shift = (peak_msb > SHIFT_W'(CORDIC_W - 2)) ? peak_msb - SHIFT_W'(CORDIC_W - 2)
      : '0;
  assign shifted_re = CORDIC_W'(peak_re >>> normalize_shift);
  assign shifted_im = CORDIC_W'(peak_im >>> normalize_shift);
  assign cordic_start = enable && (state == PEAK_TRACK) && report_start && !restart;

  kd_cordic_vector #(
      .IN_W(CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .STAGES(14)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .in_valid(cordic_start),
      .x(shifted_re),
      .y(shifted_im),
      .out_valid(cordic_valid),
      .angle(cordic_angle),
      // The metric comes from the tracked magnitude, so this output is left open.
      // verilator lint_off PINCONNECTEMPTY
      .magnitude()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      angle_done <= 1'b0;
    end else if (enable) begin
      if (restart || cordic_start) begin
        angle_done <= 1'b0;
      end else if (cordic_valid && (state == PEAK_REPORT)) begin
        angle_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && cordic_valid) begin
      angle_held <= cordic_angle;
    end
  end

  // Add half a turn for an STF that changes sign at the lag, so that the angle is the CFO's
  assign angle_periodic = half_turn ? angle_held + ANGLE_W'(1 << (ANGLE_W - 1)) : angle_held;

  // Divide the peak by its window power, one quotient bit per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divide_count <= '0;
      divide_done  <= 1'b0;
    end else if (enable) begin
      if (restart) begin
        divide_count <= '0;
        divide_done  <= 1'b0;
      end else if (cordic_start) begin
        divide_count <= COUNT_W'(QUOTIENT_W);
        divide_done  <= 1'b0;
      end else if (divide_count != '0) begin
        divide_count <= divide_count - 1'b1;
        divide_done  <= (divide_count == COUNT_W'(1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      if (cordic_start) begin
        remainder <= DIVIDEND_W'({peak_magnitude, 8'd0});
        divisor   <= DIVIDEND_W'(peak_power) << (QUOTIENT_W - 1);
        quotient  <= '0;
        overflow  <= DIVIDEND_W'({peak_magnitude, 8'd0}) >= (DIVIDEND_W'(peak_power) << QUOTIENT_W);
      end else if (divide_count != '0) begin
        if (remainder >= divisor) begin
          remainder <= remainder - divisor;
          quotient  <= {quotient[QUOTIENT_W-2:0], 1'b1};
        end else begin
          quotient <= {quotient[QUOTIENT_W-2:0], 1'b0};
        end
        divisor <= divisor >> 1;
      end
    end
  end

  // Report once the angle and the metric are ready. The pulse flop runs on the free clock so
  // that a report never outlasts its cycle when the enable drops.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detect <= 1'b0;
    end else begin
      detect <= enable && !restart && !detect && (state == PEAK_REPORT) && angle_done
          && divide_done;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && !restart && !detect && (state == PEAK_REPORT) && angle_done && divide_done) begin
      // Report L/8 early, because the LTF1 windows tolerate an early error far better
      stf_end <= peak_index + INDEX_W'(1) - early_bias;
      coarse_cfo <= (CFO_W'(angle_periodic) <<< 8) >>> lag_log2;
      metric <= overflow ? 16'({QUOTIENT_W{1'b1}}) : 16'(quotient);
    end
  end

  assign busy = (state == PEAK_REPORT);

endmodule
