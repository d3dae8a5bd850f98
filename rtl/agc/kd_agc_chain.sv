// Gain loop of one chain

module kd_agc_chain
  import kd_pkg::*;
#(
    localparam int unsigned QDB_W = 11
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     enable,
    input  logic                     flush,
    input  kd_bw_e                   bw,
    input  logic                     agc_enable,
    input  logic        [GAIN_W-1:0] manual_gain,
    input  logic        [       6:0] target_db,
    input  logic                     freeze,
    input  logic                     data_phase,
    input  logic                     sample_valid,
    input  logic signed [ ADC_W-1:0] sample_re,
    input  logic signed [ ADC_W-1:0] sample_im,
    output logic        [GAIN_W-1:0] gain,
    output logic        [      15:0] saturation_count,
    output logic                     settled,
    output logic                     block_valid,
    output logic signed [ QDB_W-1:0] block_power,
    output logic                     symbol_valid,
    output logic signed [ QDB_W-1:0] symbol_power,
    output logic                     detect_valid,
    output logic signed [ QDB_W-1:0] detect_power,
    output logic        [GAIN_W-1:0] sample_gain_low,
    output logic        [GAIN_W-1:0] sample_gain_high
);

  // Loop constants
  localparam logic [GAIN_W-1:0] GAIN_RESET = GAIN_W'(64);
  localparam logic [GAIN_W-1:0] GAIN_UNITY = GAIN_W'(64);
  localparam int signed DEAD_BAND_QDB = 12;
  localparam int signed LEVEL_BAND_QDB = 10;
  localparam int signed LISTEN_HEADROOM_QDB = 80;
  localparam int signed BACKOFF_HEADROOM_QDB = 64;
  localparam int signed DECAY_LIMIT_DB = 3;
  localparam int unsigned ACQUIRE_WINDOWS = 4;
  localparam int unsigned ACQUIRE_W = 3;
  localparam int signed CLIP_EXTRA_DB = 6;
  localparam int unsigned SETTLE_RESET = 16;
  localparam int unsigned BACKOFF_W = 8;
  localparam int signed START_HEADROOM_QDB = 72;
  localparam int unsigned START_WINDOWS = 12;
  localparam int unsigned START_COARSE = 4;
  localparam int unsigned START_MEAN_LOG2 = 2;
  localparam int unsigned START_W = $clog2(START_WINDOWS + 1);
  localparam int signed LISTEN_QUIET_QDB = 52;
  localparam int signed RESTORE_QDB = 40;
  localparam int signed FAR_QDB = 80;

  localparam int unsigned SQUARE_W = 2 * ADC_W;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned COUNT_W = 9;
  localparam int unsigned DB_W = 10;
  localparam int unsigned STEP_W = QDB_W;
  localparam int unsigned MEAN_W = STEP_W + START_MEAN_LOG2;
  localparam int unsigned SPAN_W = 5;

  localparam logic signed [ADC_W-1:0] CODE_MAX = {1'b0, {(ADC_W - 1) {1'b1}}};
  localparam logic signed [ADC_W-1:0] CODE_MIN = {1'b1, {(ADC_W - 1) {1'b0}}};

  logic signed [ SQUARE_W-1:0] re_square;
  logic signed [ SQUARE_W-1:0] im_square;
  logic        [ SQUARE_W-1:0] sample_power;
  logic                        sample_clipped;

  logic        [  COUNT_W-1:0] window_last;
  logic        [  COUNT_W-1:0] settle_samples;
  logic        [  COUNT_W-1:0] symbol_last;
  logic        [     DB_W-1:0] window_qdb;
  logic        [     DB_W-1:0] symbol_qdb;

  logic        [  COUNT_W-1:0] window_count;
  logic        [  COUNT_W-1:0] settle_count;
  logic        [    SUM_W-1:0] window_sum;
  logic                        window_clipped;
  logic                        decide;
  logic        [    SUM_W-1:0] decide_sum;
  logic                        decide_clipped;

  logic        [  COUNT_W-1:0] half_last;
  logic        [  COUNT_W-1:0] half_count;
  logic        [    SUM_W-1:0] half_sum;
  logic        [    SUM_W-1:0] previous_half;
  logic                        halves_done;
  logic        [    SUM_W-1:0] halves_sum;
  logic        [     DB_W-1:0] halves_qdb;

  logic        [  COUNT_W-1:0] symbol_count;
  logic        [    SUM_W-1:0] symbol_sum;
  logic                        symbol_done;
  logic        [    SUM_W-1:0] symbol_done_sum;

  logic        [     DB_W-1:0] decide_qdb;
  logic        [     DB_W-1:0] symbol_done_qdb;
  logic signed [    QDB_W-1:0] measured_qdb;
  logic signed [    QDB_W-1:0] gain_offset_qdb;
  logic signed [    QDB_W-1:0] error_qdb;
  logic signed [   STEP_W-1:0] decay_qdb;
  logic        [ACQUIRE_W-1:0] acquire_count;
  logic        [   GAIN_W-1:0] acquire_ceiling;
  logic signed [   STEP_W-1:0] acquire_step;
  logic signed [   STEP_W-1:0] acquire_room;
  logic signed [   STEP_W-1:0] decay_db;
  logic        [BACKOFF_W-1:0] backoff_count;
  logic                        backoff_high;
  logic                        backoff_due;
  logic        [  START_W-1:0] start_count;
  logic                        start_active;
  logic                        start_coarse;
  logic                        start_mean_due;
  logic signed [   STEP_W-1:0] start_error_qdb;
  logic signed [   MEAN_W-1:0] start_sum;
  logic signed [   MEAN_W-1:0] start_total;
  logic signed [   STEP_W-1:0] start_mean_db;
  logic signed [   STEP_W-1:0] step_db;
  logic signed [   STEP_W-1:0] gain_sum;
  logic        [   GAIN_W-1:0] next_gain;
  logic        [   GAIN_W-1:0] listen_gain;
  logic signed [   STEP_W-1:0] listen_room;
  logic signed [   STEP_W-1:0] decay_step;
  logic signed [   STEP_W-1:0] far_step;
  logic signed [   STEP_W-1:0] near_step;
  logic                        freeze_q;
  logic                        data_seen;
  logic                        restore;
  logic                        judge;
  logic                        restored;
  logic                        steer_due;

  logic                        gain_change;
  logic                        span_active;
  logic        [   SPAN_W-1:0] span_count;
  logic        [   GAIN_W-1:0] span_low;
  logic        [   GAIN_W-1:0] span_high;
  logic        [   GAIN_W-1:0] span_from_low;
  logic        [   GAIN_W-1:0] span_from_high;

  // Select the window per width
  always_comb begin
    case (bw)
      BW_1MHZ: begin
        window_last = COUNT_W'(3);
        settle_samples = COUNT_W'(2);
        symbol_last = COUNT_W'(39);
        window_qdb = DB_W'(24);
        symbol_qdb = DB_W'(64);
      end
      BW_2MHZ: begin
        window_last = COUNT_W'(7);
        settle_samples = COUNT_W'(4);
        symbol_last = COUNT_W'(79);
        window_qdb = DB_W'(36);
        symbol_qdb = DB_W'(76);
      end
      BW_4MHZ: begin
        window_last = COUNT_W'(15);
        settle_samples = COUNT_W'(8);
        symbol_last = COUNT_W'(159);
        window_qdb = DB_W'(48);
        symbol_qdb = DB_W'(88);
      end
      default: begin
        window_last = COUNT_W'(31);
        settle_samples = COUNT_W'(16);
        symbol_last = COUNT_W'(319);
        window_qdb = DB_W'(60);
        symbol_qdb = DB_W'(100);
      end
    endcase
  end

  // Measure each sample
  assign re_square = sample_re * sample_re;
  assign im_square = sample_im * sample_im;
  assign sample_power = SQUARE_W'(re_square) + SQUARE_W'(im_square);
  assign sample_clipped = (sample_re == CODE_MAX) || (sample_re == CODE_MIN)
      || (sample_im == CODE_MAX) || (sample_im == CODE_MIN);

  // Count saturated samples
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      saturation_count <= '0;
    end else if (enable && sample_valid && sample_clipped && (saturation_count != '1)) begin
      saturation_count <= saturation_count + 1'b1;
    end
  end

  // Accumulate the power window after the gain has settled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_count <= '0;
      settle_count <= COUNT_W'(SETTLE_RESET);
      window_sum <= '0;
      window_clipped <= 1'b0;
      decide <= 1'b0;
    end else if (enable) begin
      decide <= 1'b0;
      if (flush) begin
        window_count <= '0;
        settle_count <= '0;
        window_sum <= '0;
        window_clipped <= 1'b0;
      end else if (restore) begin
        window_count <= '0;
        settle_count <= settle_samples;
        window_sum <= '0;
        window_clipped <= 1'b0;
      end else if (decide && (next_gain != gain)) begin
        settle_count <= settle_samples;
      end else if (sample_valid) begin
        if (settle_count != '0) begin
          settle_count <= settle_count - 1'b1;
        end else if (window_count == window_last) begin
          window_count <= '0;
          window_sum <= '0;
          window_clipped <= 1'b0;
          decide <= 1'b1;
        end else begin
          window_count <= window_count + 1'b1;
          window_sum <= window_sum + SUM_W'(sample_power);
          window_clipped <= window_clipped || sample_clipped;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && !flush && !restore && sample_valid && (settle_count == '0)
        && (window_count == window_last)) begin
      decide_sum <= window_sum + SUM_W'(sample_power);
      decide_clipped <= window_clipped || sample_clipped;
    end
  end

  // Sum half windows for energy detect. Two halves make one window, which moves on every half, so
  // that the end of a signal clears energy detect within three halves of its last sample.
  assign half_last = window_last >> 1;

  // Restart the halves while disabled, as on a flush, so that energy detect never reports
  // samples from before the receiver was stopped.
  always_ff @(posedge clk) begin
    if (!rst_n || !enable || flush) begin
      half_count <= '0;
      half_sum <= '0;
      previous_half <= '0;
      halves_done <= 1'b0;
    end else begin
      halves_done <= 1'b0;
      if (sample_valid) begin
        if (half_count == half_last) begin
          half_count <= '0;
          half_sum <= '0;
          previous_half <= half_sum + SUM_W'(sample_power);
          halves_done <= 1'b1;
        end else begin
          half_count <= half_count + 1'b1;
          half_sum   <= half_sum + SUM_W'(sample_power);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && !flush && sample_valid && (half_count == half_last)) begin
      halves_sum <= previous_half + half_sum + SUM_W'(sample_power);
    end
  end

  // Accumulate one symbol of power
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_count <= '0;
      symbol_sum   <= '0;
      symbol_done  <= 1'b0;
    end else if (enable) begin
      symbol_done <= 1'b0;
      if (flush || !data_phase) begin
        symbol_count <= '0;
        symbol_sum   <= '0;
      end else if (sample_valid) begin
        if (symbol_count == symbol_last) begin
          symbol_count <= '0;
          symbol_sum   <= '0;
          symbol_done  <= 1'b1;
        end else begin
          symbol_count <= symbol_count + 1'b1;
          symbol_sum   <= symbol_sum + SUM_W'(sample_power);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && data_phase && sample_valid && (symbol_count == symbol_last)) begin
      symbol_done_sum <= symbol_sum + SUM_W'(sample_power);
    end
  end

  // Convert to decibels
  kd_power_db #(
      .VALUE_W(SUM_W),
      .DB_W(DB_W)
  ) u_window_db (
      .value(decide_sum),
      .quarter_db(decide_qdb)
  );

  kd_power_db #(
      .VALUE_W(SUM_W),
      .DB_W(DB_W)
  ) u_detect_db (
      .value(halves_sum),
      .quarter_db(halves_qdb)
  );

  kd_power_db #(
      .VALUE_W(SUM_W),
      .DB_W(DB_W)
  ) u_symbol_db (
      .value(symbol_done_sum),
      .quarter_db(symbol_done_qdb)
  );

  assign measured_qdb = QDB_W'(decide_qdb) - QDB_W'(window_qdb);
  assign gain_offset_qdb = (QDB_W'(gain) - QDB_W'(GAIN_UNITY)) <<< 2;
  assign error_qdb = QDB_W'({target_db, 2'b00}) - measured_qdb;

  // Attack fully, and back off further on clipping. For four windows after an attack the loop
  // decays by half the error toward the target, to undo the clipping back-off within the STF.
  // Otherwise it decays at most 3 dB per window and stops 20 dB below the target, because a loop
  // that raised the noise to the target would let no STF rise above it, and the detector needs
  // that rise. The signal band is 2.5 dB, not 3 dB, because the power measurement can read
  // 0.3 dB off and the settled level must stay within 3 dB of the target.
  assign decay_qdb = error_qdb - STEP_W'(LISTEN_HEADROOM_QDB);
  assign decay_db = (decay_qdb + STEP_W'(7)) >>> 3;

  // Return at once to the listen index when a window lies more than 10 dB below the listen
  // band, as after a PPDU that was attacked while the loop listened, and to the middle of the
  // band when it lies more than 20 dB below it. A climb of 3 dB per window would read as a power
  // rise in the detector for the next 13 STF periods, and a tone would pass it. Noise alone dips
  // 20 dB below its mean far too rarely to move the loop.
  assign listen_room = STEP_W'(listen_gain) - STEP_W'(gain);
  assign far_step = (error_qdb - STEP_W'(START_HEADROOM_QDB) + STEP_W'(2)) >>> 2;
  assign near_step = ((decay_qdb > STEP_W'(RESTORE_QDB)) && (listen_room > STEP_W'(DECAY_LIMIT_DB)))
      ? ((listen_room > far_step) ? far_step : listen_room)
      : ((decay_db > STEP_W'(DECAY_LIMIT_DB)) ? STEP_W'(DECAY_LIMIT_DB) : decay_db);
  assign decay_step = ((decay_qdb > STEP_W'(FAR_QDB)) && (far_step > near_step)) ? far_step
      : near_step;

  // Acquisition never raises the index above the one held before the attack. That index was
  // too high for the signal, and if the signal has gone (an attack on the last samples of a
  // PPDU) an unlimited raise would lift the noise to the target, where the next STF shows no
  // power rise.
  assign acquire_step = (error_qdb + STEP_W'(7)) >>> 3;
  assign acquire_room = STEP_W'(acquire_ceiling) - STEP_W'(gain);

  // Back off 1 dB when most listen windows lie within 16 dB of the target. The decay raises the
  // gain on any window that dips below the listen band, and on noise such dips keep coming at an
  // ever lower rate, so without a way down the noise would creep toward the target over a long
  // listen. The count goes up on a loud window and down on any other, so it fills after at least
  // 255 windows and only while loud windows are the majority.
  assign backoff_high = !decide_clipped && (error_qdb >= -STEP_W'(LEVEL_BAND_QDB))
      && (error_qdb < STEP_W'(BACKOFF_HEADROOM_QDB));
  assign backoff_due = (acquire_count == '0) && backoff_high && (backoff_count == '1);

  // Steer the noise to the middle of the listen band after reset and when the loop is switched
  // on. Full steps come first, then two steps on the mean of four windows, because one window of
  // noise reads its power with a spread of about 1.6 dB.
  assign start_active = start_count != '0;
  assign start_coarse = start_count > START_W'(START_WINDOWS - START_COARSE);
  assign start_mean_due = start_count[START_MEAN_LOG2-1:0] == START_MEAN_LOG2'(1);
  assign start_error_qdb = error_qdb - STEP_W'(START_HEADROOM_QDB);
  assign start_total = start_sum + MEAN_W'(start_error_qdb);
  assign start_mean_db = STEP_W'((start_total + MEAN_W'(8)) >>> (START_MEAN_LOG2 + 2));

  always_ff @(posedge clk) begin
    if (!rst_n || !agc_enable) begin
      start_count <= START_W'(START_WINDOWS);
      start_sum   <= '0;
    end else if (enable && judge && !freeze && start_active) begin
      start_count <= start_count - 1'b1;
      if (decide_clipped || start_coarse || start_mean_due) begin
        start_sum <= '0;
      end else begin
        start_sum <= start_total;
      end
    end
  end

  always_comb begin
    if (start_active) begin
      if (decide_clipped) begin
        step_db = (start_error_qdb > 0) ? STEP_W'(-CLIP_EXTRA_DB)
            : ((start_error_qdb + STEP_W'(2)) >>> 2) - STEP_W'(CLIP_EXTRA_DB);
      end else if (start_coarse) begin
        step_db = (start_error_qdb + STEP_W'(2)) >>> 2;
      end else if (start_mean_due) begin
        step_db = STEP_W'(start_mean_db);
      end else begin
        step_db = '0;
      end
    end else if (decide_clipped) begin
      step_db = (error_qdb > 0) ? STEP_W'(-CLIP_EXTRA_DB)
          : ((error_qdb + STEP_W'(2)) >>> 2) - STEP_W'(CLIP_EXTRA_DB);
    end else if (steer_due) begin
      step_db = far_step;
    end else if (error_qdb < -STEP_W'(LEVEL_BAND_QDB)) begin
      step_db = (error_qdb + STEP_W'(2)) >>> 2;
    end else if ((acquire_count != '0) && (error_qdb > STEP_W'(LEVEL_BAND_QDB))) begin
      step_db = (acquire_step > acquire_room) ? acquire_room : acquire_step;
    end else if (decay_qdb > STEP_W'(DEAD_BAND_QDB)) begin
      step_db = decay_step;
    end else if (backoff_due) begin
      step_db = -STEP_W'(1);
    end else begin
      step_db = '0;
    end
  end

  // Count the windows since the last attack and keep the index it started from
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acquire_count   <= '0;
      acquire_ceiling <= GAIN_RESET;
    end else if (enable) begin
      if (flush || restore) begin
        acquire_count <= '0;
      end else if (judge && agc_enable && !freeze && (step_db < 0) && !backoff_due
                   && !start_active && !steer_due) begin
        acquire_count   <= ACQUIRE_W'(ACQUIRE_WINDOWS);
        acquire_ceiling <= gain;
      end else if (judge && (acquire_count != '0)) begin
        acquire_count <= acquire_count - 1'b1;
      end
    end
  end

  // Count loud listen windows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backoff_count <= '0;
    end else if (enable) begin
      if (flush || freeze || restore || !agc_enable || (acquire_count != '0) || start_active) begin
        backoff_count <= '0;
      end else if (judge) begin
        if (next_gain != gain) begin
          backoff_count <= '0;
        end else if (backoff_high) begin
          backoff_count <= backoff_count + 1'b1;
        end else if (backoff_count != '0) begin
          backoff_count <= backoff_count - 1'b1;
        end
      end
    end
  end

  assign gain_sum = STEP_W'(gain) + step_db;

  always_comb begin
    if (!agc_enable) begin
      next_gain = manual_gain;
    end else if (restore) begin
      next_gain = listen_gain;
    end else if (!judge || freeze) begin
      next_gain = gain;
    end else if (gain_sum < 0) begin
      next_gain = '0;
    end else if (gain_sum > STEP_W'({GAIN_W{1'b1}})) begin
      next_gain = '1;
    end else begin
      next_gain = GAIN_W'(gain_sum);
    end
  end

  // Keep the index of the latest window that lay in or below the listen band
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listen_gain <= GAIN_RESET;
    end else if (enable) begin
      if (!agc_enable) begin
        listen_gain <= manual_gain;
      end else if (judge && !freeze && !decide_clipped
                   && (error_qdb >= STEP_W'(LISTEN_QUIET_QDB))) begin
        listen_gain <= next_gain;
      end
    end
  end

  // Restore the listen index when freeze falls at the end of a data phase. The PPDU has ended,
  // so the index returns in one step while the detector's early blocks still hold the PPDU.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freeze_q  <= 1'b0;
      data_seen <= 1'b0;
    end else if (enable) begin
      freeze_q  <= freeze;
      data_seen <= freeze && (data_seen || data_phase);
    end
  end

  assign restore = enable && agc_enable && !flush && freeze_q && !freeze && data_seen
      && !start_active && (listen_gain > gain);

  // Drop a window decision that meets a restore, because its window ended at the old index
  assign judge = decide && !restore;

  // Steer the first window after a restore to the middle of the listen band when it lies above
  // the band without a clipped sample, because the noise can have risen during the PPDU, and a
  // level within 2.5 dB of the target would otherwise stay there. Like a start step, this step
  // starts no acquisition.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restored <= 1'b0;
    end else if (enable) begin
      if (restore) begin
        restored <= 1'b1;
      end else if (flush || freeze || judge) begin
        restored <= 1'b0;
      end
    end
  end

  assign steer_due = restored && (error_qdb < STEP_W'(LISTEN_QUIET_QDB));

  // Update the gain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain <= GAIN_RESET;
      settled <= 1'b0;
    end else if (enable) begin
      gain <= next_gain;
      if (!agc_enable) begin
        settled <= 1'b1;
      end else if (flush || restore) begin
        settled <= 1'b0;
      end else if (judge && !freeze) begin
        settled <= (next_gain == gain) && !start_active;
      end
    end
  end

  // Report the index range of each sample. A new index reaches the ADC within the L/4 samples
  // that the loop skips after a change, so those samples may carry the old or the new index, or
  // any index of the changes made meanwhile. The range runs on the free clock, because the
  // detector reads samples while this unit is disabled. The samples after reset may carry any
  // index.
  assign gain_change = enable && (next_gain != gain);
  assign span_active = span_count != '0;
  assign span_from_low = span_active ? span_low : gain;
  assign span_from_high = span_active ? span_high : gain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_count <= SPAN_W'(SETTLE_RESET);
      span_low   <= '0;
      span_high  <= '1;
    end else if (gain_change) begin
      span_count <= SPAN_W'(settle_samples);
      span_low   <= (next_gain < span_from_low) ? next_gain : span_from_low;
      span_high  <= (next_gain > span_from_high) ? next_gain : span_from_high;
    end else if (sample_valid && span_active) begin
      span_count <= span_count - 1'b1;
    end
  end

  assign sample_gain_low  = span_from_low;
  assign sample_gain_high = span_from_high;

  // Report antenna-referred power
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_valid  <= 1'b0;
      symbol_valid <= 1'b0;
      detect_valid <= 1'b0;
    end else if (enable) begin
      block_valid  <= decide;
      symbol_valid <= symbol_done;
      detect_valid <= halves_done;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && halves_done) begin
      detect_power <= QDB_W'(halves_qdb) - QDB_W'(window_qdb) - gain_offset_qdb;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && decide) begin
      block_power <= measured_qdb - gain_offset_qdb;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && symbol_done) begin
      symbol_power <= QDB_W'(symbol_done_qdb) - QDB_W'(symbol_qdb) - gain_offset_qdb;
    end
  end

endmodule
