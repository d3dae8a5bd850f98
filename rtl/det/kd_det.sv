// STF detector

module kd_det
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned RING_LOG2 = 10,
    parameter bit STF_1MHZ_ANTIPERIODIC = 1'b0
) (
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    // Only the receive enable, the width and the detector fields are used here.
    // verilator lint_off UNUSEDSIGNAL
    input kd_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    kd_sample_if.dst samples,
    kd_agc_if.det agc,
    kd_ring_rd_if.reader ring,
    kd_det_if.det report
);

  localparam int unsigned WORD_ADDR_W = RING_LOG2 - 2;
  localparam int unsigned WORD_NUMBER_W = INDEX_W - 2;
  localparam int unsigned TAPS = 4;
  localparam int unsigned LANES = 4;
  localparam int unsigned SAMPLE_W = 2 * ADC_W;
  localparam int unsigned WORD_W = LANES * SAMPLE_W;
  localparam int unsigned LAG_LOG2_W = 3;
  localparam int unsigned MAX_LAG = 16 << MAX_BW;
  localparam int unsigned CHAIN_BITS = (CHAINS > 1) ? $clog2(CHAINS) : 0;
  localparam int unsigned CORR_W = 2 * ADC_W + 2 + CHAIN_BITS + $clog2(9 * MAX_LAG);
  localparam int unsigned POWER_SUM_W = 2 * ADC_W + 1 + CHAIN_BITS + $clog2(9 * MAX_LAG);
  localparam int unsigned EARLY_W = 2 * ADC_W + 1 + $clog2(MAX_LAG) + 2;
  localparam int unsigned FETCHED_W = $clog2(13 * MAX_LAG / 4 + 1);
  localparam int unsigned GAIN_STEP_W = 10;
  localparam int unsigned RISE_W = 13;
  localparam int unsigned HISTORY_BLOCKS = 13;
  localparam int unsigned RING_WORDS = 1 << WORD_ADDR_W;
  // One word with all four taps takes ten cycles, one more when a ring write takes the grant
  localparam int unsigned WORD_CYCLES_MAX = 11;
  // Blocks skipped after the gain loop's start begins. They cover its steps up to the eighth
  // window and still leave ready ahead of the end of an STF that starts 100 us (140 us at 1 MHz)
  // after the start, as the gain loop's start bounds promise.
  localparam int unsigned START_HOLD_BLOCKS_1MHZ = 3;
  localparam int unsigned START_HOLD_BLOCKS = 7;

  // Deepest rebuild whose oldest tap read still finds its word in the ring. The oldest read is
  // tap 3 when the subtraction starts, 13 blocks in, and by then the writer has moved on by the
  // words that arrived during the catch-up.
  function automatic int unsigned rebuild_blocks(int unsigned lag_log2_value);
    int unsigned block_words;
    int unsigned arrival_cycles;
    int unsigned catch_up_words;
    int unsigned depth;
    block_words = 1 << (lag_log2_value - 2);
    arrival_cycles = 1 << (10 - lag_log2_value);
    catch_up_words = (HISTORY_BLOCKS * block_words * WORD_CYCLES_MAX + arrival_cycles - 1)
        / arrival_cycles;
    depth = HISTORY_BLOCKS;
    while (depth > 0 &&
           (depth + 1) * block_words + catch_up_words > RING_WORDS - 3 + 3 * block_words) begin
      depth--;
    end
    return depth;
  endfunction

  localparam int unsigned REBUILD_BLOCKS_2MHZ = rebuild_blocks(4);
  localparam int unsigned REBUILD_BLOCKS_4MHZ = rebuild_blocks(5);
  localparam int unsigned REBUILD_BLOCKS_8MHZ = rebuild_blocks(6);

  // Span the whole overlap of the STF with itself, nine periods at 2 to 8 MHz and 19 periods of the
  // 20-period STF at 1 MHz
  localparam int unsigned WINDOW_WORDS_1MHZ = 19 * 2;
  localparam int unsigned WINDOW_WORDS_2MHZ = 9 * 4;
  localparam int unsigned WINDOW_WORDS_4MHZ = 9 * 8;
  localparam int unsigned WINDOW_WORDS_8MHZ = 9 * 16;

  typedef enum logic {
    DET_START = 1'b0,
    DET_RUN   = 1'b1
  } det_state_e;

  typedef enum logic [1:0] {
    FETCH_IDLE   = 2'd0,
    FETCH_ACTIVE = 2'd1,
    FETCH_FULL   = 2'd2
  } fetch_state_e;

  // Control
  logic                             enable_seen;
  logic                             restart;
  logic                             agc_enable_seen;
  logic                             gain_start;
  logic                             start_pending;
  logic         [WORD_NUMBER_W-1:0] hold_words;
  det_state_e                       state;
  kd_bw_e                           bw_limited;
  kd_bw_e                           bw_held;
  logic                             history_known;
  logic         [   LAG_LOG2_W-1:0] lag_log2;
  logic         [   LAG_LOG2_W-1:0] block_log2;
  logic         [WORD_NUMBER_W-1:0] window_words;
  logic                             long_window;
  logic         [WORD_NUMBER_W-1:0] rebuild_words;
  logic         [WORD_NUMBER_W-1:0] block_words_mask;
  logic         [WORD_NUMBER_W-1:0] tap_offset       [  TAPS];
  logic         [    FETCHED_W-1:0] add_after;
  logic         [    FETCHED_W-1:0] subtract_after;
  logic                             half_turn;

  // Word bookkeeping
  logic         [WORD_NUMBER_W-1:0] arrival_word;
  logic         [WORD_NUMBER_W-1:0] arrival_complete;
  logic         [WORD_NUMBER_W-1:0] newest_word;
  logic         [WORD_NUMBER_W-1:0] start_word;
  logic         [WORD_NUMBER_W-1:0] words_ahead;
  logic                             word_available;

  // Fetch
  fetch_state_e                     fetch_state;
  logic         [WORD_NUMBER_W-1:0] fetch_word;
  logic         [    FETCHED_W-1:0] fetched;
  logic         [         TAPS-1:0] tap_pending;
  logic                             fetch_add;
  logic                             fetch_subtract;
  logic                             fetch_may_start;
  logic         [              1:0] request_tap;
  logic                             return1_valid;
  logic         [              1:0] return1_tap;
  logic                             return2_valid;
  logic         [              1:0] return2_tap;
  logic         [       WORD_W-1:0] tap_word         [  TAPS] [CHAINS];

  // Lane processing
  logic                             lane_active;
  logic         [              1:0] lane;
  logic         [WORD_NUMBER_W-1:0] lane_word;
  logic                             lane_add;
  logic                             lane_subtract;
  logic         [     SAMPLE_W-1:0] lane_sample      [  TAPS] [CHAINS];
  logic                             lane_block_start;
  logic                             lane_block_end;

  // The product index is used inside the sums only
  // verilator lint_off UNUSEDSIGNAL
  logic         [      INDEX_W-1:0] product_index;
  // verilator lint_on UNUSEDSIGNAL
  logic                             sum_valid;
  logic         [      INDEX_W-1:0] sum_index;
  logic                             sum_complete;
  logic signed  [       CORR_W-1:0] corr_re;
  logic signed  [       CORR_W-1:0] corr_im;
  logic         [  POWER_SUM_W-1:0] power;
  logic         [      EARLY_W-1:0] early_power      [CHAINS];
  logic                             early_valid;
  logic signed  [  GAIN_STEP_W-1:0] gain_step        [CHAINS];
  logic signed  [       RISE_W-1:0] early_reference;
  logic                             qualify_complete;
  logic                             peak_busy;
  logic                             peak_detect;

  // Limit the width to the build
  assign bw_limited = width_in_build(cfg.bw, MAX_BW) ? cfg.bw : MAX_BW;

  // Watch the enable on the free-running clock, because this flag must see the enable rise.
  // It, the history flag, the ready flag and the report pulse are the only registers that update
  // while disabled.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_seen <= 1'b0;
    end else begin
      enable_seen <= unit.enable;
    end
  end

  // Watch for the gain loop's start, which runs after reset and whenever the loop is switched on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      agc_enable_seen <= 1'b0;
    end else begin
      agc_enable_seen <= cfg.agc_enable;
    end
  end

  assign gain_start = cfg.agc_enable && !agc_enable_seen;

  assign restart = unit.enable
      && (!enable_seen || unit.flush || (bw_limited != bw_held) || gain_start);

  // Derive the lag geometry from the held width
  always_comb begin
    case (bw_held)
      BW_1MHZ: begin
        lag_log2 = LAG_LOG2_W'(3);
        block_log2 = LAG_LOG2_W'(4);
        window_words = WORD_NUMBER_W'(WINDOW_WORDS_1MHZ);
        rebuild_words = WORD_NUMBER_W'(REBUILD_BLOCKS_2MHZ) << 2;
        hold_words = WORD_NUMBER_W'(START_HOLD_BLOCKS_1MHZ) << 2;
      end
      BW_2MHZ: begin
        lag_log2 = LAG_LOG2_W'(4);
        block_log2 = LAG_LOG2_W'(4);
        window_words = WORD_NUMBER_W'(WINDOW_WORDS_2MHZ);
        rebuild_words = WORD_NUMBER_W'(REBUILD_BLOCKS_2MHZ) << 2;
        hold_words = WORD_NUMBER_W'(START_HOLD_BLOCKS) << 2;
      end
      BW_4MHZ: begin
        lag_log2 = LAG_LOG2_W'(5);
        block_log2 = LAG_LOG2_W'(5);
        window_words = WORD_NUMBER_W'(WINDOW_WORDS_4MHZ);
        rebuild_words = WORD_NUMBER_W'(REBUILD_BLOCKS_4MHZ) << 3;
        hold_words = WORD_NUMBER_W'(START_HOLD_BLOCKS) << 3;
      end
      default: begin
        lag_log2 = LAG_LOG2_W'(6);
        block_log2 = LAG_LOG2_W'(6);
        window_words = WORD_NUMBER_W'(WINDOW_WORDS_8MHZ);
        rebuild_words = WORD_NUMBER_W'(REBUILD_BLOCKS_8MHZ) << 4;
        hold_words = WORD_NUMBER_W'(START_HOLD_BLOCKS) << 4;
      end
    endcase
  end

  // Take pi from the coarse CFO when the 1 MHz STF changes sign at the lag
  assign half_turn = STF_1MHZ_ANTIPERIODIC && (bw_held == BW_1MHZ);
  assign long_window = (bw_held == BW_1MHZ);

  // Make the blocks of the power history one period long, two at 1 MHz, so that the early blocks
  // keep their place in time. The window starts four blocks into a rebuild.
  assign block_words_mask = (WORD_NUMBER_W'(1) << (block_log2 - 2)) - 1'b1;
  assign tap_offset[0] = '0;
  assign tap_offset[1] = WORD_NUMBER_W'(1) << (lag_log2 - 2);
  assign tap_offset[2] = window_words;
  assign tap_offset[3] = window_words + tap_offset[1];
  assign add_after = FETCHED_W'(1) << block_log2;
  assign subtract_after = add_after + FETCHED_W'(window_words);

  // Find the newest complete word
  assign arrival_word = samples.index[INDEX_W-1:2];
  assign arrival_complete = (samples.index[1:0] == 2'd3) ? arrival_word : arrival_word - 1'b1;

  // Rebuild from as far back as the ring allows, else from the next block. While the gain loop
  // runs its start, its steps would read as a power rise to a tone, so the first rebuild after
  // the start begins waits until the last start step has taken effect.
  always_comb begin
    if (history_known) begin
      start_word = (arrival_complete & ~block_words_mask) - rebuild_words;
    end else if (start_pending && cfg.agc_enable) begin
      start_word = (arrival_word | block_words_mask) + 1'b1 + hold_words;
    end else begin
      start_word = (arrival_word | block_words_mask) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || gain_start) begin
      start_pending <= 1'b1;
    end else if (unit.enable && !restart && (state == DET_START) && samples.valid
                 && !history_known && cfg.agc_enable) begin
      start_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= DET_START;
      bw_held <= BW_2MHZ;
      newest_word <= '0;
    end else if (unit.enable) begin
      if (restart) begin
        state   <= DET_START;
        bw_held <= bw_limited;
      end else if (samples.valid) begin
        state <= DET_RUN;
        newest_word <= arrival_complete;
      end
    end
  end

  // Trust the ring history only while the receiver stays on. The ring takes no sample while
  // the receiver is off, so this flag runs on the free clock and drops in any such cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_known <= 1'b0;
    end else if (!cfg.rx_enable || gain_start) begin
      history_known <= 1'b0;
    end else if (unit.enable) begin
      if (restart) begin
        if (bw_limited != bw_held) begin
          history_known <= 1'b0;
        end
      end else if (sum_valid && sum_complete) begin
        history_known <= 1'b1;
      end
    end
  end

  assign words_ahead = newest_word - fetch_word;
  assign word_available = (state == DET_RUN) && !words_ahead[WORD_NUMBER_W-1];

  // Fetch the taps of the next word. Refilling may start at lane 2, because read data
  // arrive two cycles after a grant and lane 3 is read by then.
  assign fetch_may_start = !lane_active || lane[1];

  always_comb begin
    request_tap = 2'd0;
    for (int tap = TAPS - 1; tap >= 0; tap--) begin
      if (tap_pending[tap]) begin
        request_tap = 2'(tap);
      end
    end
  end

  assign ring.request = unit.enable && !restart && (fetch_state == FETCH_ACTIVE)
      && (tap_pending != '0);
  assign ring.word_address = WORD_ADDR_W'(fetch_word - tap_offset[request_tap]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_state <= FETCH_IDLE;
      tap_pending <= '0;
      fetched <= '0;
      fetch_word <= '0;
      fetch_add <= 1'b0;
      fetch_subtract <= 1'b0;
      return1_valid <= 1'b0;
      return2_valid <= 1'b0;
    end else if (unit.enable) begin
      if (restart || (state == DET_START)) begin
        fetch_state <= FETCH_IDLE;
        tap_pending <= '0;
        fetched <= '0;
        fetch_word <= start_word;
        return1_valid <= 1'b0;
        return2_valid <= 1'b0;
      end else begin
        return1_valid <= ring.grant;
        return2_valid <= return1_valid;
        case (fetch_state)
          FETCH_IDLE: begin
            if (word_available && fetch_may_start) begin
              fetch_state <= FETCH_ACTIVE;
              fetch_add <= fetched >= add_after;
              fetch_subtract <= fetched >= subtract_after;
              tap_pending <= {{2{fetched >= subtract_after}}, fetched >= add_after, 1'b1};
            end
          end
          FETCH_ACTIVE: begin
            if (ring.grant) begin
              tap_pending[request_tap] <= 1'b0;
            end
            if ((tap_pending == '0) && !return1_valid) begin
              fetch_state <= FETCH_FULL;
            end
          end
          default: begin
            if (!lane_active) begin
              fetch_state <= FETCH_IDLE;
              fetch_word  <= fetch_word + 1'b1;
              if (fetched < subtract_after) begin
                fetched <= fetched + 1'b1;
              end
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && ring.grant) begin
      return1_tap <= request_tap;
    end
    if (unit.enable) begin
      return2_tap <= return1_tap;
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && return2_valid && ring.read_valid) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        tap_word[return2_tap][chain] <= ring.read_data[chain];
      end
    end
  end

  // Step through the four lanes of a fetched word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_active <= 1'b0;
      lane <= '0;
    end else if (unit.enable) begin
      if (restart || (state == DET_START)) begin
        lane_active <= 1'b0;
        lane <= '0;
      end else if (lane_active) begin
        lane <= lane + 1'b1;
        lane_active <= (lane != 2'd3);
      end else if (fetch_state == FETCH_FULL) begin
        lane_active <= 1'b1;
        lane <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && !lane_active && (fetch_state == FETCH_FULL)) begin
      lane_word <= fetch_word;
      lane_add <= fetch_add;
      lane_subtract <= fetch_subtract;
    end
  end

  for (genvar tap = 0; tap < TAPS; tap++) begin : g_lane_tap
    for (genvar chain = 0; chain < CHAINS; chain++) begin : g_lane_chain
      assign lane_sample[tap][chain] = tap_word[tap][chain][SAMPLE_W*lane+:SAMPLE_W];
    end
  end

  assign lane_block_start = (lane == 2'd0) && ((lane_word & block_words_mask) == '0);
  assign lane_block_end   = (lane == 2'd3) && ((lane_word & block_words_mask) == block_words_mask);

  // Sum the correlation and the power
  kd_det_sums #(
      .CHAINS(CHAINS),
      .CORR_W(CORR_W),
      .POWER_SUM_W(POWER_SUM_W),
      .EARLY_W(EARLY_W)
  ) u_sums (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .restart(restart),
      .lane_valid(lane_active),
      .lane_index({lane_word, lane}),
      .lane_add(lane_add),
      .lane_subtract(lane_subtract),
      .lane_block_start(lane_block_start),
      .lane_block_end(lane_block_end),
      .lane_sample(lane_sample),
      .product_index(product_index),
      .sum_valid(sum_valid),
      .sum_index(sum_index),
      .sum_complete(sum_complete),
      .corr_re(corr_re),
      .corr_im(corr_im),
      .power(power),
      .early_power(early_power),
      .early_valid(early_valid)
  );

  // Take the gain change of each chain between the early blocks and the window, queried in the
  // lane stage so that it meets the early power in the product stage
  kd_det_gain #(
      .CHAINS(CHAINS),
      .STEP_W(GAIN_STEP_W)
  ) u_gain (
      .clk(clk),
      .rst_n(rst_n),
      .block_log2(block_log2),
      .long_window(long_window),
      .sample_valid(samples.valid),
      .sample_index_bits(samples.index[11:4]),
      .sample_gain_low(agc.sample_gain_low),
      .sample_gain_high(agc.sample_gain_high),
      .query_enable(unit.enable),
      .query_index_bits(lane_word[9:2]),
      .gain_step(gain_step)
  );

  // Refer the early power of the chains to the gain of the window
  kd_det_rise #(
      .CHAINS (CHAINS),
      .EARLY_W(EARLY_W),
      .STEP_W (GAIN_STEP_W),
      .RISE_W (RISE_W)
  ) u_rise (
      .clk(clk),
      .enable(unit.enable),
      .block_log2(block_log2),
      .early_power(early_power),
      .gain_step(gain_step),
      .early_reference(early_reference)
  );

  // Qualify only against a complete power history
  assign qualify_complete = sum_complete && early_valid;

  // Qualify peaks and report
  kd_det_peak #(
      .CORR_W(CORR_W),
      .POWER_SUM_W(POWER_SUM_W),
      .RISE_W(RISE_W)
  ) u_peak (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .restart(restart),
      .lag_log2(lag_log2),
      .half_turn(half_turn),
      .long_window(long_window),
      .threshold(cfg.det_threshold),
      .rise_db(cfg.det_rise_db),
      .sum_valid(sum_valid),
      .sum_index(sum_index),
      .sum_complete(qualify_complete),
      .corr_re(corr_re),
      .corr_im(corr_im),
      .power(power),
      .early_reference(early_reference),
      .detect(peak_detect),
      .stf_end(report.stf_end),
      .coarse_cfo(report.coarse_cfo),
      .metric(report.metric),
      .busy(peak_busy)
  );

  assign report.detect = peak_detect;

  // Raise ready once the window and the power history are complete. Like the enable flag,
  // this flop runs on the free clock, so that it reads low from the first cycle of every entry
  // to listen.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report.ready <= 1'b0;
    end else if (!unit.enable || restart) begin
      report.ready <= 1'b0;
    end else if (sum_valid && sum_complete) begin
      report.ready <= 1'b1;
    end
  end

  assign unit.idle = (fetch_state != FETCH_ACTIVE) && !lane_active && !peak_busy;

endmodule
