// Gain settling check at the ADC ports

module tb_gain
  import kd_pkg::*;
  import kd_tb_pkg::*;
#(
    parameter int CHAINS = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              strobe,
    input int                line,
    input int                play,
    input logic              adc_valid[TB_CHAINS],
    input logic [ ADC_W-1:0] adc_i    [TB_CHAINS],
    input logic [ ADC_W-1:0] adc_q    [TB_CHAINS],
    input logic [GAIN_W-1:0] gain     [TB_CHAINS]
);

  localparam int PERIODS = 10;
  localparam int SETTLE_PERIODS = 4;
  localparam int PERIOD_CYCLES = 256;
  localparam real ATTACK_DB = 2.5;
  localparam real MEASURE_DB = 0.3;
  localparam real BAND_DB = 3.0;

  bit enabled;
  int target_db = 51;
  int checked;
  int attacked;

  // Line and play of the sample at the ADC ports in this cycle
  int strobed_line = -1;
  int strobed_play = -1;

  // STF being watched: its case PPDU, first line and the strobe cycles of its periods
  int stf_ppdu = -1;
  int stf_play = -1;
  int stf_first = -1;
  int period_lines;
  longint stf_cycle;
  longint settle_cycle;
  longint last_change[TB_CHAINS];
  logic [GAIN_W-1:0] gain_before[TB_CHAINS];
  logic [GAIN_W-1:0] gain_at_stf[TB_CHAINS];
  real powers[TB_CHAINS][$];
  bit clips[TB_CHAINS][$];

  // Read the target from the case's AGC_CFG write
  function automatic void configure();
    enabled = $test$plusargs("gain_settle");
    foreach (cfg_addr[i]) if (cfg_addr[i] == int'(REG_AGC_CFG)) target_db = cfg_data[i] & 32'h7F;
    period_lines = 16 << channel_width;
    if (enabled) note($sformatf("gain settling checked at the ADC ports, target %0d dB", target_db));
  endfunction

  // Find the case PPDU whose STF starts at a line of a play
  function automatic int stf_at(int at_line);
    foreach (case_ppdus[i]) if (case_ppdus[i].start_line == at_line) return i;
    return -1;
  endfunction

  // Keep the cycle of the latest gain change of each chain
  always @(posedge clk) begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      if (rst_n === 1'b1 && gain[chain] !== gain_before[chain]) last_change[chain] = cycle;
      gain_before[chain] = gain[chain];
    end
  end

  // Follow each sample to the ADC ports, which show it one cycle after its strobe, collect the
  // power of every STF sample, then judge the STF
  always @(posedge clk) begin
    if (enabled && rst_n === 1'b1 && adc_valid[0] === 1'b1 && strobed_line >= 0) begin
      if (stf_ppdu < 0 && stf_at(strobed_line) >= 0) begin
        stf_ppdu = stf_at(strobed_line);
        stf_play = strobed_play;
        stf_first = strobed_line;
        stf_cycle = cycle;
        settle_cycle = cycle + SETTLE_PERIODS * PERIOD_CYCLES;
        for (int chain = 0; chain < CHAINS; chain++) begin
          powers[chain].delete();
          clips[chain].delete();
          gain_at_stf[chain] = gain[chain];
        end
      end
      if (stf_ppdu >= 0 && strobed_play == stf_play) begin
        for (int chain = 0; chain < CHAINS; chain++) begin
          automatic real re = real'($signed(adc_i[chain]));
          automatic real im = real'($signed(adc_q[chain]));
          powers[chain].push_back(re * re + im * im);
          clips[chain].push_back(re == 2047.0 || re == -2048.0 || im == 2047.0 || im == -2048.0);
        end
        if (strobed_line == stf_first + PERIODS * period_lines - 1) begin
          for (int chain = 0; chain < CHAINS; chain++) judge(chain);
          stf_ppdu = -1;
        end
      end
    end
    if (strobe === 1'b1) begin
      strobed_line = line;
      strobed_play = play;
    end
  end

  function automatic real db(real power);
    return 10.0 * $log10(power > 0.0 ? power : 1.0e-3);
  endfunction

  // Mean power in dB of a run of samples of one chain
  function automatic real mean_db(int chain, int first, int count);
    real sum = 0.0;
    for (int k = first; k < first + count; k++) sum += powers[chain][k];
    return db(sum / count);
  endfunction

  // Judge one chain's STF. An STF whose every half-period window of its first period lies more
  // than 2.5 dB over the target is attacked, and so is one that the loop turned down while some
  // window lay over that level. An attacked STF must have its last gain change take effect by the
  // end of period 4 and its periods 5 to 10 within 3 dB of the target.
  function automatic void judge(int chain);
    real window_low = 1.0e9;
    real window_high = -1.0e9;
    real level;
    longint effect;
    bit clipped = 1'b0;
    bit turned_down;
    bit settled_in_time;
    bit in_band;
    string where = $sformatf("PPDU %0d of play %0d chain %0d", stf_ppdu, stf_play, chain);
    for (int first = 0; first < period_lines; first++) begin
      automatic real window = mean_db(chain, first, period_lines / 2);
      if (window < window_low) window_low = window;
      if (window > window_high) window_high = window;
    end
    for (int k = 0; k < period_lines + period_lines / 2; k++) begin
      if (clips[chain][k]) clipped = 1'b1;
    end
    level = mean_db(chain, SETTLE_PERIODS * period_lines, (PERIODS - SETTLE_PERIODS) * period_lines);
    effect = last_change[chain] + GAIN_DELAY_CYCLES;
    if (effect < stf_cycle) effect = stf_cycle;
    turned_down = gain[chain] < gain_at_stf[chain] && window_high > target_db + ATTACK_DB - MEASURE_DB;
    if (!clipped && !turned_down && window_low <= target_db + ATTACK_DB + MEASURE_DB) begin
      string kind = "not attacked";
      if (window_high > target_db + ATTACK_DB - MEASURE_DB) kind = "attack not certain, gain not lowered";
      note($sformatf("%s: STF not checked (%s), first-period windows %.2f to %.2f dB, level %.2f dB, last change effective %0d cycles in",
                     where, kind, window_low, window_high, level, effect - stf_cycle));
      return;
    end
    attacked++;
    settled_in_time = effect <= settle_cycle - (corrupt("gain_settle") ? SETTLE_PERIODS * PERIOD_CYCLES : 0);
    in_band = level >= target_db - BAND_DB && level <= target_db + BAND_DB;
    check(settled_in_time && in_band, "gain_settle",
          $sformatf("%s: last gain change effective %0d cycles into the STF (limit %0d), level over periods 5 to 10 %.2f dB (target %0d +/- %.0f dB)",
                    where, effect - stf_cycle, SETTLE_PERIODS * PERIOD_CYCLES, level, target_db, BAND_DB));
    note($sformatf("%s: STF attacked (first-period windows %.2f to %.2f dB%s), settled %0d cycles in, level %.2f dB, gain %0d to %0d",
                   where, window_low, window_high, clipped ? ", clipped" : "", effect - stf_cycle, level,
                   gain_at_stf[chain], gain[chain]));
  endfunction

  // A settling check that saw no attacked STF has not run
  function automatic void final_check();
    if (!enabled) return;
    check(attacked > 0, "gain_settle", "no attacked STF was seen");
    note($sformatf("gain settling: %0d attacked STF chains checked", attacked));
  endfunction

endmodule
