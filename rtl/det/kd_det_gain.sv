// Gain steps between the early blocks and the window

module kd_det_gain
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned STEP_W = 8,
    localparam int unsigned LAG_LOG2_W = 3,
    localparam int unsigned BLOCK_BITS_W = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [  LAG_LOG2_W-1:0] block_log2,
    input  logic                           sample_valid,
    input  logic        [BLOCK_BITS_W-1:0] sample_index_bits,
    input  logic        [      GAIN_W-1:0] sample_gain_low  [CHAINS],
    input  logic        [      GAIN_W-1:0] sample_gain_high [CHAINS],
    input  logic        [BLOCK_BITS_W-1:0] query_index_bits,
    output logic signed [      STEP_W-1:0] gain_step
);

  localparam int unsigned BLOCK_NUMBER_W = 6;
  localparam int unsigned AGE_W = 5;
  localparam logic [AGE_W-1:0] AGE_OLD = '1;
  localparam int unsigned POSITION_W = BLOCK_NUMBER_W + 1;
  // A query more blocks than this behind the newest sample fails the rise check, so that every
  // block a query reaches is younger than AGE_OLD
  localparam int unsigned LAG_LIMIT = 15;
  // Steps this close to the latest one belong to the same run, such as the attack and the
  // acquisition steps of one STF
  localparam int unsigned ADJACENT_BLOCKS = 2;
  // Block ages, counted back from the block of the queried sample
  localparam int signed EARLY_NEWEST = 11;
  localparam int signed EARLY_OLDEST = 13;
  localparam int signed WINDOW_OLDEST = 10;

  typedef logic signed [POSITION_W-1:0] position_t;

  // The index history of each chain is kept as up to three runs of steps. Blocks newer than the
  // newest run carry the steady index, blocks between two runs the index from before the newer
  // one, and blocks in a run, or at and before the oldest run, any index of its range.
  logic        [BLOCK_NUMBER_W-1:0] arrival_block;
  logic        [BLOCK_NUMBER_W-1:0] sample_block;
  logic                             new_block;
  logic        [         AGE_W-1:0] run_start_age;
  logic        [         AGE_W-1:0] run_end_age;
  logic        [         AGE_W-1:0] old_start_age;
  logic        [         AGE_W-1:0] old_end_age;
  logic        [         AGE_W-1:0] oldest_end_age;
  logic        [         AGE_W-1:0] run_start_aged;
  logic        [         AGE_W-1:0] run_end_aged;
  logic        [         AGE_W-1:0] old_start_aged;
  logic        [         AGE_W-1:0] old_end_aged;
  logic        [         AGE_W-1:0] oldest_end_aged;
  logic                             run_expired;
  logic                             old_expired;
  logic                             oldest_expired;
  logic                             run_adjacent;
  logic                             sample_step;
  logic                             step_down;
  logic                             run_down;
  logic                             run_fresh;
  logic        [        CHAINS-1:0] chain_step;
  logic        [        CHAINS-1:0] chain_down;
  logic        [        GAIN_W-1:0] steady           [CHAINS];
  logic        [        GAIN_W-1:0] prior            [CHAINS];
  logic        [        GAIN_W-1:0] run_low          [CHAINS];
  logic        [        GAIN_W-1:0] run_high         [CHAINS];
  logic        [        GAIN_W-1:0] old_prior        [CHAINS];
  logic        [        GAIN_W-1:0] old_low          [CHAINS];
  logic        [        GAIN_W-1:0] old_high         [CHAINS];
  logic        [        GAIN_W-1:0] oldest_low       [CHAINS];
  logic        [        GAIN_W-1:0] oldest_high      [CHAINS];
  logic        [        GAIN_W-1:0] run_base_low     [CHAINS];
  logic        [        GAIN_W-1:0] run_base_high    [CHAINS];

  // Query
  logic        [BLOCK_NUMBER_W-1:0] query_block;
  logic        [BLOCK_NUMBER_W-1:0] lag;
  logic                             lag_far;
  position_t                        oldest_end;
  position_t                        old_start;
  position_t                        old_end;
  position_t                        run_start;
  position_t                        run_end;
  logic                             early_oldest;
  logic                             early_old_prior;
  logic                             early_old;
  logic                             early_prior;
  logic                             early_run;
  logic                             early_steady;
  logic                             window_oldest;
  logic                             window_old_prior;
  logic                             window_old;
  logic                             window_prior;
  logic                             window_run;
  logic                             window_steady;
  logic        [        GAIN_W-1:0] early_low        [CHAINS];
  logic        [        GAIN_W-1:0] window_high      [CHAINS];
  logic signed [        STEP_W-1:0] chain_gain_step  [CHAINS];
  logic signed [        STEP_W-1:0] largest_step;

  // Take the block number from bits 4 to 11 of a sample index
  function automatic logic [BLOCK_NUMBER_W-1:0] block_number(logic [BLOCK_BITS_W-1:0] index_bits,
                                                             logic [LAG_LOG2_W-1:0] log2);
    case (log2)
      LAG_LOG2_W'(4): return index_bits[0+:BLOCK_NUMBER_W];
      LAG_LOG2_W'(5): return index_bits[1+:BLOCK_NUMBER_W];
      default: return index_bits[2+:BLOCK_NUMBER_W];
    endcase
  endfunction

  function automatic logic [AGE_W-1:0] older(logic [AGE_W-1:0] age, logic step);
    return (step && (age != AGE_OLD)) ? age + 1'b1 : age;
  endfunction

  function automatic position_t position(logic [AGE_W-1:0] age,
                                         logic [BLOCK_NUMBER_W-1:0] distance);
    return position_t'({2'b00, age}) - position_t'({1'b0, distance});
  endfunction

  // Age the runs at each new block of arriving samples
  assign sample_block = block_number(sample_index_bits, block_log2);
  assign new_block = sample_valid && (sample_block != arrival_block);
  assign run_start_aged = older(run_start_age, new_block);
  assign run_end_aged = older(run_end_age, new_block);
  assign old_start_aged = older(old_start_age, new_block);
  assign old_end_aged = older(old_end_age, new_block);
  assign oldest_end_aged = older(oldest_end_age, new_block);
  assign run_expired = run_end_aged == AGE_OLD;
  assign old_expired = old_end_aged == AGE_OLD;
  assign oldest_expired = oldest_end_aged == AGE_OLD;
  assign run_adjacent = run_end_aged <= AGE_W'(ADJACENT_BLOCKS);

  // Find samples whose index is not the steady one
  always_comb begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      chain_down[chain] = sample_gain_low[chain] < steady[chain];
      chain_step[chain] = (sample_gain_low[chain] != steady[chain])
          || (sample_gain_high[chain] != steady[chain]);
    end
  end

  assign sample_step = sample_valid && (chain_step != '0);
  assign step_down   = chain_down != '0;

  // Start a new run at a step down unless the newest run began with one. The steps of an attack
  // then never share a run with a step up just before the STF, which would put the attacked
  // index into the early blocks of that STF. The steady index follows the low end of the range,
  // so a step up never reads as a step down when its range closes.
  assign run_fresh   = run_expired || !run_adjacent || (step_down && !run_down);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_block <= '0;
    end else if (sample_valid) begin
      arrival_block <= sample_block;
    end
  end

  // Extend the newest run, or start a new one, make the previous one the older run and merge the
  // older one into the oldest. The listen loop can step three times within the reach of a return
  // after a PPDU, and an STF's attack adds a fourth run, so the older run is kept apart. After
  // reset every index is possible up to the first sample.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_start_age <= AGE_OLD;
      run_end_age <= '0;
      old_start_age <= AGE_OLD;
      old_end_age <= AGE_OLD;
      oldest_end_age <= AGE_OLD;
      run_down <= 1'b0;
    end else if (sample_step) begin
      if (run_fresh) begin
        run_down <= step_down;
      end
      run_start_age <= run_fresh ? '0 : run_start_aged;
      run_end_age   <= '0;
      if (run_fresh && !run_expired) begin
        old_start_age  <= run_start_aged;
        old_end_age    <= run_end_aged;
        oldest_end_age <= old_expired ? oldest_end_aged : old_end_aged;
      end else begin
        old_start_age  <= old_start_aged;
        old_end_age    <= old_end_aged;
        oldest_end_age <= oldest_end_aged;
      end
    end else begin
      run_start_age  <= run_start_aged;
      run_end_age    <= run_end_aged;
      old_start_age  <= old_start_aged;
      old_end_age    <= old_end_aged;
      oldest_end_age <= oldest_end_aged;
    end
  end

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    assign run_base_low[chain]  = run_fresh ? steady[chain] : run_low[chain];
    assign run_base_high[chain] = run_fresh ? steady[chain] : run_high[chain];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        steady[chain] <= '0;
        prior[chain] <= '0;
        run_low[chain] <= '0;
        run_high[chain] <= '1;
        old_prior[chain] <= '0;
        old_low[chain] <= '0;
        old_high[chain] <= '1;
        oldest_low[chain] <= '0;
        oldest_high[chain] <= '1;
      end else if (sample_valid) begin
        steady[chain] <= sample_gain_low[chain];
        if (sample_step) begin
          if (run_fresh) begin
            prior[chain] <= steady[chain];
          end
          run_low[chain] <= (sample_gain_low[chain] < run_base_low[chain])
              ? sample_gain_low[chain] : run_base_low[chain];
          run_high[chain] <= (sample_gain_high[chain] > run_base_high[chain])
              ? sample_gain_high[chain] : run_base_high[chain];
          if (run_fresh && !run_expired) begin
            old_prior[chain] <= prior[chain];
            old_low[chain]   <= run_low[chain];
            old_high[chain]  <= run_high[chain];
            if (!old_expired) begin
              oldest_low[chain] <= (oldest_expired || (old_low[chain] < oldest_low[chain]))
                  ? old_low[chain] : oldest_low[chain];
              oldest_high[chain] <= (oldest_expired || (old_high[chain] > oldest_high[chain]))
                  ? old_high[chain] : oldest_high[chain];
            end
          end
        end
      end
    end
  end

  // Place the runs relative to the queried block
  assign query_block = block_number(query_index_bits, block_log2);
  assign lag = arrival_block - query_block;
  assign lag_far = lag > BLOCK_NUMBER_W'(LAG_LIMIT);
  assign oldest_end = position(oldest_end_age, lag);
  assign old_start = position(old_start_age, lag);
  assign old_end = position(old_end_age, lag);
  assign run_start = position(run_start_age, lag);
  assign run_end = position(run_end_age, lag);

  // Find the parts of the history that the early blocks and the window reach
  assign early_oldest = oldest_end <= position_t'(EARLY_OLDEST);
  assign early_old_prior = (old_start < position_t'(EARLY_OLDEST))
      && (oldest_end > position_t'(EARLY_NEWEST));
  assign early_old = (old_end <= position_t'(EARLY_OLDEST))
      && (old_start >= position_t'(EARLY_NEWEST));
  assign early_prior = (run_start < position_t'(EARLY_OLDEST))
      && (old_end > position_t'(EARLY_NEWEST));
  assign early_run = (run_end <= position_t'(EARLY_OLDEST))
      && (run_start >= position_t'(EARLY_NEWEST));
  assign early_steady = run_end > position_t'(EARLY_NEWEST);
  assign window_oldest = oldest_end <= position_t'(WINDOW_OLDEST);
  assign window_old_prior = (old_start < position_t'(WINDOW_OLDEST))
      && (oldest_end > position_t'(0));
  assign window_old = (old_end <= position_t'(WINDOW_OLDEST)) && (old_start >= position_t'(0));
  assign window_prior = (run_start < position_t'(WINDOW_OLDEST)) && (old_end > position_t'(0));
  assign window_run = (run_end <= position_t'(WINDOW_OLDEST)) && (run_start >= position_t'(0));
  assign window_steady = run_end > position_t'(0);

  // Take the lowest index of the early blocks and the highest of the window over every part
  // that they reach
  always_comb begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      early_low[chain] = '1;
      if (early_oldest && (oldest_low[chain] < early_low[chain])) begin
        early_low[chain] = oldest_low[chain];
      end
      if (early_old_prior && (old_prior[chain] < early_low[chain])) begin
        early_low[chain] = old_prior[chain];
      end
      if (early_old && (old_low[chain] < early_low[chain])) begin
        early_low[chain] = old_low[chain];
      end
      if (early_prior && (prior[chain] < early_low[chain])) begin
        early_low[chain] = prior[chain];
      end
      if (early_run && (run_low[chain] < early_low[chain])) begin
        early_low[chain] = run_low[chain];
      end
      if (early_steady && (steady[chain] < early_low[chain])) begin
        early_low[chain] = steady[chain];
      end

      window_high[chain] = '0;
      if (window_oldest && (oldest_high[chain] > window_high[chain])) begin
        window_high[chain] = oldest_high[chain];
      end
      if (window_old_prior && (old_prior[chain] > window_high[chain])) begin
        window_high[chain] = old_prior[chain];
      end
      if (window_old && (old_high[chain] > window_high[chain])) begin
        window_high[chain] = old_high[chain];
      end
      if (window_prior && (prior[chain] > window_high[chain])) begin
        window_high[chain] = prior[chain];
      end
      if (window_run && (run_high[chain] > window_high[chain])) begin
        window_high[chain] = run_high[chain];
      end
      if (window_steady && (steady[chain] > window_high[chain])) begin
        window_high[chain] = steady[chain];
      end
      chain_gain_step[chain] = STEP_W'(window_high[chain]) - STEP_W'(early_low[chain]);
    end
  end

  // Report the largest step of any chain, and the largest possible one when the history cannot
  // reach back to the queried block
  always_comb begin
    largest_step = chain_gain_step[0];
    for (int chain = 1; chain < CHAINS; chain++) begin
      if (chain_gain_step[chain] > largest_step) begin
        largest_step = chain_gain_step[chain];
      end
    end
    if (lag_far) begin
      largest_step = {1'b0, {(STEP_W - 1) {1'b1}}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_step <= '0;
    end else begin
      gain_step <= largest_step;
    end
  end

endmodule
