// Gain change between the early blocks and the window

module kd_det_gain
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned STEP_W = 10,
    localparam int unsigned LAG_LOG2_W = 3,
    localparam int unsigned BLOCK_BITS_W = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [  LAG_LOG2_W-1:0] block_log2,
    input  logic                           long_window,
    input  logic                           sample_valid,
    input  logic        [BLOCK_BITS_W-1:0] sample_index_bits,
    input  logic        [      GAIN_W-1:0] sample_gain_low  [CHAINS],
    input  logic        [      GAIN_W-1:0] sample_gain_high [CHAINS],
    input  logic                           query_enable,
    input  logic        [BLOCK_BITS_W-1:0] query_index_bits,
    output logic signed [      STEP_W-1:0] gain_step        [CHAINS]
);

  localparam int unsigned BLOCK_NUMBER_W = 6;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned QDB_W = GAIN_W + 2;
  // A query more blocks than this behind the newest sample fails the rise check
  localparam int unsigned LAG_LIMIT = 15;
  // Closed blocks kept per chain, back to the oldest early block of the newest one
  localparam int unsigned CLOSED_BLOCKS = 13;
  // The window reaches 9 blocks back, and 10 at 1 MHz
  localparam int unsigned WINDOW_CLOSED = 9;
  localparam int unsigned EARLY_OLDEST = 12;
  // Quarter decibels of 3/2 and 3, rounded up
  localparam int unsigned SECOND_SHARE_QDB = 8;
  localparam int unsigned THIRD_SHARE_QDB = 20;
  localparam logic [GAIN_W-1:0] GAIN_TOP = '1;
  localparam logic signed [STEP_W-1:0] STEP_WORST = STEP_W'({GAIN_TOP, 2'b00});

  typedef logic [QDB_W-1:0] qdb_t;
  typedef logic signed [STEP_W-1:0] step_t;

  logic  [BLOCK_NUMBER_W-1:0] arrival_block;
  logic  [BLOCK_NUMBER_W-1:0] sample_block;
  logic                       new_block;
  logic  [BLOCK_NUMBER_W-1:0] query_block;
  logic  [BLOCK_NUMBER_W-1:0] lag;

  // Open block, per chain
  logic  [        GAIN_W-1:0] open_high     [CHAINS];
  logic  [        GAIN_W-1:0] open_low      [CHAINS];
  logic  [        GAIN_W-1:0] open_top      [CHAINS];
  logic  [       COUNT_W-1:0] open_top_count[CHAINS];
  qdb_t                       open_early    [CHAINS];

  // Closed blocks and the gain change of each, newest first
  logic  [        GAIN_W-1:0] closed_high   [CHAINS] [CLOSED_BLOCKS];
  qdb_t                       closed_early  [CHAINS] [CLOSED_BLOCKS];
  step_t                      step_history  [CHAINS] [    LAG_LIMIT];
  step_t                      live_step     [CHAINS];
  step_t                      query_step    [CHAINS];

  // Take the block number from bits 4 to 11 of a sample index
  function automatic logic [BLOCK_NUMBER_W-1:0] block_number(logic [BLOCK_BITS_W-1:0] index_bits,
                                                             logic [LAG_LOG2_W-1:0] log2);
    case (log2)
      LAG_LOG2_W'(4): return index_bits[0+:BLOCK_NUMBER_W];
      LAG_LOG2_W'(5): return index_bits[1+:BLOCK_NUMBER_W];
      default: return index_bits[2+:BLOCK_NUMBER_W];
    endcase
  endfunction

  // Quarter decibels of k/16, rounded down
  function automatic logic signed [QDB_W:0] share_qdb(logic [4:0] sixteenths);
    case (sixteenths)
      5'd1: return -(QDB_W + 1)'(49);
      5'd2: return -(QDB_W + 1)'(37);
      5'd3: return -(QDB_W + 1)'(30);
      5'd4: return -(QDB_W + 1)'(25);
      5'd5: return -(QDB_W + 1)'(21);
      5'd6: return -(QDB_W + 1)'(18);
      5'd7: return -(QDB_W + 1)'(15);
      5'd8: return -(QDB_W + 1)'(13);
      5'd9: return -(QDB_W + 1)'(10);
      5'd10: return -(QDB_W + 1)'(9);
      5'd11: return -(QDB_W + 1)'(7);
      5'd12: return -(QDB_W + 1)'(5);
      5'd13: return -(QDB_W + 1)'(4);
      5'd14: return -(QDB_W + 1)'(3);
      5'd15: return -(QDB_W + 1)'(2);
      default: return '0;
    endcase
  endfunction

  // Bound the mean gain of a block from below, in quarter decibels. The samples at the highest
  // low end weigh by their share of the block, so a block that holds a step counts by its
  // samples.
  function automatic qdb_t early_bound(logic [GAIN_W-1:0] lowest, logic [GAIN_W-1:0] top,
                                       logic [COUNT_W-1:0] top_count, logic [LAG_LOG2_W-1:0] log2);
    logic [COUNT_W-1:0] scaled;
    logic [4:0] sixteenths;
    logic signed [QDB_W+1:0] weighted;
    logic signed [QDB_W+1:0] floor_qdb;
    scaled = top_count >> (log2 - LAG_LOG2_W'(4));
    sixteenths = (scaled > COUNT_W'(16)) ? 5'd16 : 5'(scaled);
    weighted = $signed({2'b00, top, 2'b00}) + (QDB_W + 2)'(share_qdb(sixteenths));
    floor_qdb = $signed({2'b00, lowest, 2'b00});
    if ((sixteenths != '0) && (weighted > floor_qdb)) begin
      return qdb_t'(weighted);
    end
    return qdb_t'(floor_qdb);
  endfunction

  // Detect the first sample of each block
  assign sample_block = block_number(sample_index_bits, block_log2);
  assign new_block = sample_valid && (sample_block != arrival_block);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_block <= '0;
    end else if (sample_valid) begin
      arrival_block <= sample_block;
    end
  end

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    logic [GAIN_W-1:0] window_high;
    qdb_t              early_lowest;
    qdb_t              early_highest;
    logic [ QDB_W+1:0] early_sum;
    logic [ QDB_W+1:0] early_middle;
    logic [ QDB_W+1:0] early_low;

    assign open_early[chain] = early_bound(
        open_low[chain], open_top[chain], open_top_count[chain], block_log2
    );

    // Follow the range of the open block. After reset it holds any index until its first
    // block closes, so nothing from before reset can lower the gain change.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_high[chain] <= GAIN_TOP;
        open_low[chain] <= '0;
        open_top[chain] <= '0;
        open_top_count[chain] <= '0;
      end else if (new_block) begin
        open_high[chain] <= sample_gain_high[chain];
        open_low[chain] <= sample_gain_low[chain];
        open_top[chain] <= sample_gain_low[chain];
        open_top_count[chain] <= COUNT_W'(1);
      end else if (sample_valid) begin
        if (sample_gain_high[chain] > open_high[chain]) begin
          open_high[chain] <= sample_gain_high[chain];
        end
        if (sample_gain_low[chain] < open_low[chain]) begin
          open_low[chain] <= sample_gain_low[chain];
        end
        if (sample_gain_low[chain] > open_top[chain]) begin
          open_top[chain] <= sample_gain_low[chain];
          open_top_count[chain] <= COUNT_W'(1);
        end else if ((sample_gain_low[chain] == open_top[chain])
                     && (open_top_count[chain] != '1)) begin
          open_top_count[chain] <= open_top_count[chain] + 1'b1;
        end
      end
    end

    // Take the highest index of the window blocks
    always_comb begin
      window_high = open_high[chain];
      for (int age = 0; age < WINDOW_CLOSED; age++) begin
        if (closed_high[chain][age] > window_high) begin
          window_high = closed_high[chain][age];
        end
      end
      if (long_window && (closed_high[chain][WINDOW_CLOSED] > window_high)) begin
        window_high = closed_high[chain][WINDOW_CLOSED];
      end
    end

    // Bound the mean gain of the three early blocks from below. With their bounds sorted, the
    // mean is at least the lowest, two thirds of the middle and a third of the highest.
    always_comb begin
      early_lowest  = closed_early[chain][EARLY_OLDEST];
      early_highest = closed_early[chain][EARLY_OLDEST];
      for (int age = EARLY_OLDEST - 2; age < EARLY_OLDEST; age++) begin
        if (closed_early[chain][age] < early_lowest) begin
          early_lowest = closed_early[chain][age];
        end
        if (closed_early[chain][age] > early_highest) begin
          early_highest = closed_early[chain][age];
        end
      end
      early_sum = (QDB_W + 2)'(closed_early[chain][EARLY_OLDEST])
          + (QDB_W + 2)'(closed_early[chain][EARLY_OLDEST-1])
          + (QDB_W + 2)'(closed_early[chain][EARLY_OLDEST-2]);
      early_middle = early_sum - (QDB_W + 2)'(early_lowest) - (QDB_W + 2)'(early_highest);
      early_low = (QDB_W + 2)'(early_lowest);
      if (early_middle > early_low + (QDB_W + 2)'(SECOND_SHARE_QDB)) begin
        early_low = early_middle - (QDB_W + 2)'(SECOND_SHARE_QDB);
      end
      if ((QDB_W + 2)'(early_highest) > early_low + (QDB_W + 2)'(THIRD_SHARE_QDB)) begin
        early_low = (QDB_W + 2)'(early_highest) - (QDB_W + 2)'(THIRD_SHARE_QDB);
      end
    end

    assign live_step[chain] = $signed(
        {1'b0, window_high, 2'b00}
    ) - $signed(
        {1'b0, qdb_t'(early_low)}
    );

    // Close the open block and keep the gain change of its samples
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int age = 0; age < CLOSED_BLOCKS; age++) begin
          closed_high[chain][age]  <= GAIN_TOP;
          closed_early[chain][age] <= '0;
        end
        for (int age = 0; age < LAG_LIMIT; age++) begin
          step_history[chain][age] <= STEP_WORST;
        end
      end else if (new_block) begin
        closed_high[chain][0]  <= open_high[chain];
        closed_early[chain][0] <= open_early[chain];
        for (int age = 1; age < CLOSED_BLOCKS; age++) begin
          closed_high[chain][age]  <= closed_high[chain][age-1];
          closed_early[chain][age] <= closed_early[chain][age-1];
        end
        step_history[chain][0] <= live_step[chain];
        for (int age = 1; age < LAG_LIMIT; age++) begin
          step_history[chain][age] <= step_history[chain][age-1];
        end
      end
    end

    // Answer from the open block, from the kept changes, or with the worst case past the limit.
    // The open block holds every sample up to the queried one, so its change stays a bound.
    always_comb begin
      query_step[chain] = STEP_WORST;
      if (lag == '0) begin
        query_step[chain] = live_step[chain];
      end
      for (int age = 0; age < LAG_LIMIT; age++) begin
        if (lag == BLOCK_NUMBER_W'(age + 1)) begin
          query_step[chain] = step_history[chain][age];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        gain_step[chain] <= STEP_WORST;
      end else if (query_enable) begin
        gain_step[chain] <= query_step[chain];
      end
    end
  end

  // Place the queried block behind the newest one
  assign query_block = block_number(query_index_bits, block_log2);
  assign lag = arrival_block - query_block;

endmodule
