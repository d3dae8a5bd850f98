// Correlation and power sums of the detector

module kd_det_sums
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned CORR_W = 37,
    parameter int unsigned POWER_SUM_W = 35,
    parameter int unsigned EARLY_W = 33,
    localparam int unsigned TAPS = 4,
    localparam int unsigned SAMPLE_W = 2 * ADC_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          enable,
    input  logic                          restart,
    input  logic                          lane_valid,
    input  logic        [    INDEX_W-1:0] lane_index,
    input  logic                          lane_add,
    input  logic                          lane_subtract,
    input  logic                          lane_block_start,
    input  logic                          lane_block_end,
    input  logic        [   SAMPLE_W-1:0] lane_sample     [  TAPS][CHAINS],
    output logic        [    INDEX_W-1:0] product_index,
    output logic                          sum_valid,
    output logic        [    INDEX_W-1:0] sum_index,
    output logic                          sum_complete,
    output logic signed [     CORR_W-1:0] corr_re,
    output logic signed [     CORR_W-1:0] corr_im,
    output logic        [POWER_SUM_W-1:0] power,
    output logic        [    EARLY_W-1:0] early_power     [CHAINS],
    output logic                          early_valid
);

  localparam int unsigned CHAIN_BITS = (CHAINS > 1) ? $clog2(CHAINS) : 0;
  localparam int unsigned PRODUCT_W = 2 * ADC_W + 2 + CHAIN_BITS;
  localparam int unsigned ENERGY_W = 2 * ADC_W + 1 + CHAIN_BITS;
  localparam int unsigned CHAIN_ENERGY_W = 2 * ADC_W + 1;
  localparam int unsigned BLOCK_W = EARLY_W - 2;
  localparam int unsigned HISTORY = 13;
  localparam int unsigned FILLED_W = $clog2(HISTORY + 1);
  localparam int unsigned TAP_NOW = 0;
  localparam int unsigned TAP_LAG = 1;
  localparam int unsigned TAP_OLD = 2;
  localparam int unsigned TAP_OLD_LAG = 3;

  logic signed [     PRODUCT_W-1:0] add_re;
  logic signed [     PRODUCT_W-1:0] add_im;
  logic signed [     PRODUCT_W-1:0] drop_re;
  logic signed [     PRODUCT_W-1:0] drop_im;
  logic        [      ENERGY_W-1:0] add_energy;
  logic        [      ENERGY_W-1:0] drop_energy;

  logic                             product_valid;
  logic                             product_add;
  logic                             product_subtract;
  logic                             product_block_start;
  logic                             product_block_end;
  logic signed [     PRODUCT_W-1:0] product_add_re;
  logic signed [     PRODUCT_W-1:0] product_add_im;
  logic signed [     PRODUCT_W-1:0] product_drop_re;
  logic signed [     PRODUCT_W-1:0] product_drop_im;
  logic        [      ENERGY_W-1:0] product_add_energy;
  logic        [      ENERGY_W-1:0] product_drop_energy;
  logic        [CHAIN_ENERGY_W-1:0] chain_energy        [CHAINS];
  logic        [CHAIN_ENERGY_W-1:0] product_chain_energy[CHAINS];

  logic        [       BLOCK_W-1:0] block_sum           [CHAINS];
  logic        [       BLOCK_W-1:0] block_history       [CHAINS] [HISTORY];
  logic        [      FILLED_W-1:0] blocks_filled;
  logic                             history_full;

  // Multiply the taps of one lane
  always_comb begin
    add_re = '0;
    add_im = '0;
    drop_re = '0;
    drop_im = '0;
    add_energy = '0;
    drop_energy = '0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      add_re += cross_re(lane_sample[TAP_NOW][chain], lane_sample[TAP_LAG][chain]);
      add_im += cross_im(lane_sample[TAP_NOW][chain], lane_sample[TAP_LAG][chain]);
      drop_re += cross_re(lane_sample[TAP_OLD][chain], lane_sample[TAP_OLD_LAG][chain]);
      drop_im += cross_im(lane_sample[TAP_OLD][chain], lane_sample[TAP_OLD_LAG][chain]);
      chain_energy[chain] = CHAIN_ENERGY_W'(energy(lane_sample[TAP_NOW][chain]));
      add_energy += ENERGY_W'(chain_energy[chain]);
      drop_energy += energy(lane_sample[TAP_OLD][chain]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else if (enable) begin
      product_valid <= lane_valid && !restart;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && lane_valid) begin
      product_index <= lane_index;
      product_add <= lane_add;
      product_subtract <= lane_subtract;
      product_block_start <= lane_block_start;
      product_block_end <= lane_block_end;
      product_add_re <= add_re;
      product_add_im <= add_im;
      product_drop_re <= drop_re;
      product_drop_im <= drop_im;
      product_add_energy <= add_energy;
      product_drop_energy <= drop_energy;
      product_chain_energy <= chain_energy;
    end
  end

  // Slide the correlation window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
      sum_complete <= 1'b0;
      corr_re <= '0;
      corr_im <= '0;
      power <= '0;
    end else if (enable) begin
      if (restart) begin
        sum_valid <= 1'b0;
        sum_complete <= 1'b0;
        corr_re <= '0;
        corr_im <= '0;
        power <= '0;
      end else begin
        sum_valid <= product_valid;
        if (product_valid) begin
          sum_complete <= product_subtract;
          if (product_add && product_subtract) begin
            corr_re <= corr_re + CORR_W'(product_add_re) - CORR_W'(product_drop_re);
            corr_im <= corr_im + CORR_W'(product_add_im) - CORR_W'(product_drop_im);
            power   <= power + POWER_SUM_W'(product_add_energy) - POWER_SUM_W'(product_drop_energy);
          end else if (product_add) begin
            corr_re <= corr_re + CORR_W'(product_add_re);
            corr_im <= corr_im + CORR_W'(product_add_im);
            power   <= power + POWER_SUM_W'(product_add_energy);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && product_valid) begin
      sum_index <= product_index;
    end
  end

  // Keep block powers per chain for the rise check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        block_sum[chain] <= '0;
      end
    end else if (enable) begin
      if (restart) begin
        for (int chain = 0; chain < CHAINS; chain++) begin
          block_sum[chain] <= '0;
        end
      end else if (product_valid) begin
        for (int chain = 0; chain < CHAINS; chain++) begin
          block_sum[chain] <= product_block_end ? '0
              : block_sum[chain] + BLOCK_W'(product_chain_energy[chain]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && product_valid && product_block_end && !restart) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        block_history[chain][0] <= block_sum[chain] + BLOCK_W'(product_chain_energy[chain]);
        for (int block = 1; block < HISTORY; block++) begin
          block_history[chain][block] <= block_history[chain][block-1];
        end
      end
    end
  end

  // Count the blocks written since the restart
  assign history_full = (blocks_filled == FILLED_W'(HISTORY));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks_filled <= '0;
    end else if (enable) begin
      if (restart) begin
        blocks_filled <= '0;
      end else if (product_valid && product_block_end && !history_full) begin
        blocks_filled <= blocks_filled + 1'b1;
      end
    end
  end

  // Sum the three oldest blocks in the lane stage of each block's first sample, one stage ahead
  // of the samples that use them. The history is written in the product stage of the block's
  // last sample, and the lanes always leave a cycle between two words, so it is complete by then.
  always_ff @(posedge clk) begin
    if (enable && lane_valid && lane_block_start && !restart) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        early_power[chain] <= EARLY_W'(block_history[chain][HISTORY-1])
            + EARLY_W'(block_history[chain][HISTORY-2]) + EARLY_W'(block_history[chain][HISTORY-3]);
      end
    end
  end

  // Mark the sum valid once every history entry has been written since the restart. The history
  // is not reset, and an entry left from before would fake a power rise.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_valid <= 1'b0;
    end else if (enable) begin
      if (restart) begin
        early_valid <= 1'b0;
      end else if (product_valid && product_block_start) begin
        early_valid <= history_full;
      end
    end
  end

  // Multiply a by conj(b), both packed {im, re}
  function automatic logic signed [PRODUCT_W-1:0] cross_re(logic [SAMPLE_W-1:0] a,
                                                           logic [SAMPLE_W-1:0] b);
    logic signed [ADC_W-1:0] a_re;
    logic signed [ADC_W-1:0] a_im;
    logic signed [ADC_W-1:0] b_re;
    logic signed [ADC_W-1:0] b_im;
    logic signed [PRODUCT_W-1:0] real_part;
    logic signed [PRODUCT_W-1:0] imag_part;
    {a_im, a_re} = a;
    {b_im, b_re} = b;
    real_part = a_re * b_re;
    imag_part = a_im * b_im;
    return real_part + imag_part;
  endfunction

  function automatic logic signed [PRODUCT_W-1:0] cross_im(logic [SAMPLE_W-1:0] a,
                                                           logic [SAMPLE_W-1:0] b);
    logic signed [ADC_W-1:0] a_re;
    logic signed [ADC_W-1:0] a_im;
    logic signed [ADC_W-1:0] b_re;
    logic signed [ADC_W-1:0] b_im;
    logic signed [PRODUCT_W-1:0] first;
    logic signed [PRODUCT_W-1:0] second;
    {a_im, a_re} = a;
    {b_im, b_re} = b;
    first = a_im * b_re;
    second = a_re * b_im;
    return first - second;
  endfunction

  function automatic logic [ENERGY_W-1:0] energy(logic [SAMPLE_W-1:0] a);
    logic signed [ ADC_W-1:0] a_re;
    logic signed [ ADC_W-1:0] a_im;
    logic signed [ENERGY_W:0] real_square;
    logic signed [ENERGY_W:0] imag_square;
    {a_im, a_re} = a;
    real_square  = a_re * a_re;
    imag_square  = a_im * a_im;
    return ENERGY_W'(real_square + imag_square);
  endfunction

endmodule
