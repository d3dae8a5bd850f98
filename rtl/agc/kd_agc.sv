// Gain control, energy detect and power reports

module kd_agc
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2
) (
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    // Only the gain, energy-detect and width fields are used here.
    // verilator lint_off UNUSEDSIGNAL
    input kd_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    kd_sample_if.dst samples,
    kd_agc_if.agc status
);

  localparam int unsigned QDB_W = 11;
  localparam int unsigned FLOOR_SHIFT = 6;
  localparam int unsigned FLOOR_W = QDB_W + FLOOR_SHIFT;
  localparam int unsigned SHIFT_W = $clog2(FLOOR_SHIFT + 1);
  localparam int unsigned SNAPSHOT_W = 5;
  localparam logic signed [QDB_W-1:0] QDB_FLOOR = {1'b1, {(QDB_W - 1) {1'b0}}};
  localparam int signed FLOOR_GATE_QDB = 12;
  localparam int signed FLOOR_RAISE = 1;
  localparam int signed FLOOR_DROP_QDB = 48;
  localparam int unsigned FLOOR_OPEN_WINDOWS = 4;

  logic                          chain_settled    [CHAINS];
  logic                          block_valid      [CHAINS];
  logic signed [      QDB_W-1:0] block_power      [CHAINS];
  logic                          symbol_valid     [CHAINS];
  logic signed [      QDB_W-1:0] symbol_power     [CHAINS];

  logic signed [      QDB_W-1:0] latest_power     [CHAINS];
  logic signed [      QDB_W-1:0] strongest_power;
  logic signed [      QDB_W-1:0] strongest_symbol;
  logic signed [      QDB_W-1:0] strongest_detect;
  logic                          floor_update;
  logic                          floor_settled;
  logic                          floor_quiet;
  logic                          floor_listen;
  logic                          floor_accept;
  logic                          floor_raise;
  logic                          floor_open;
  logic                          floor_drop;
  logic signed [      QDB_W-1:0] floor_live;
  logic signed [        QDB_W:0] floor_gate;
  logic signed [    FLOOR_W-1:0] floor_step;
  logic        [ SNAPSHOT_W-1:0] snapshot_count;
  logic        [            1:0] snapshots;
  logic signed [    FLOOR_W-1:0] snapshot_recent;
  logic signed [    FLOOR_W-1:0] snapshot_old;
  logic signed [    FLOOR_W-1:0] floor_reported;
  logic                          detect_valid     [CHAINS];
  logic signed [      QDB_W-1:0] detect_power     [CHAINS];
  logic signed [      QDB_W-1:0] latest_detect    [CHAINS];
  logic                          all_settled;
  logic                          freeze_q;
  logic        [FLOOR_SHIFT-1:0] floor_blocks;
  logic        [    SHIFT_W-1:0] floor_shift;
  logic signed [    FLOOR_W-1:0] floor_acc;
  logic signed [    FLOOR_W-1:0] floor_target;
  logic signed [      QDB_W-1:0] floor_qdb;
  logic                          symbol_report;

  // Run one loop per chain
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    kd_agc_chain u_chain (
        .clk(clk),
        .rst_n(rst_n),
        .enable(unit.enable),
        .flush(unit.flush),
        .bw(cfg.bw),
        .agc_enable(cfg.agc_enable),
        .manual_gain(cfg.manual_gain),
        .target_db(cfg.agc_target_db),
        .freeze(status.freeze),
        .data_phase(status.data_phase),
        .sample_valid(samples.valid),
        .sample_re(samples.re[chain]),
        .sample_im(samples.im[chain]),
        .gain(status.gain[chain]),
        .saturation_count(status.saturation_count[chain]),
        .settled(chain_settled[chain]),
        .block_valid(block_valid[chain]),
        .block_power(block_power[chain]),
        .symbol_valid(symbol_valid[chain]),
        .symbol_power(symbol_power[chain]),
        .detect_valid(detect_valid[chain]),
        .detect_power(detect_power[chain]),
        .sample_gain_low(status.sample_gain_low[chain]),
        .sample_gain_high(status.sample_gain_high[chain])
    );

    // Keep the latest window of each chain
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        latest_power[chain] <= QDB_FLOOR;
      end else if (unit.enable && block_valid[chain]) begin
        latest_power[chain] <= block_power[chain];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !unit.enable) begin
        latest_detect[chain] <= QDB_FLOOR;
      end else if (detect_valid[chain]) begin
        latest_detect[chain] <= detect_power[chain];
      end
    end
  end

  // Combine the chains
  always_comb begin
    strongest_power = latest_power[0];
    strongest_detect = latest_detect[0];
    strongest_symbol = symbol_power[0];
    all_settled = 1'b1;
    for (int chain = 0; chain < CHAINS; chain++) begin
      if (latest_power[chain] > strongest_power) begin
        strongest_power = latest_power[chain];
      end
      if (latest_detect[chain] > strongest_detect) begin
        strongest_detect = latest_detect[chain];
      end
      if (symbol_power[chain] > strongest_symbol) begin
        strongest_symbol = symbol_power[chain];
      end
      all_settled = all_settled && chain_settled[chain];
    end
  end

  assign status.settled = all_settled;

  // Compare with the energy-detect threshold. Energy detect is off while the unit is disabled,
  // because cca_busy must be low while the receiver is stopped.
  always_ff @(posedge clk) begin
    if (!rst_n || !unit.enable) begin
      status.energy_busy <= 1'b0;
    end else begin
      status.energy_busy <= strongest_detect > $signed({2'b00, cfg.ed_threshold_db, 2'b00});
    end
  end

  // Latch the signal strength at freeze
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freeze_q <= 1'b0;
      status.rssi <= '0;
    end else if (unit.enable) begin
      freeze_q <= status.freeze;
      if (status.freeze && !freeze_q) begin
        status.rssi <= quarter_to_signed_db(strongest_power);
      end
    end
  end

  // Average the noise floor while listening. The weight of a new window starts at one and
  // halves at every power of two down to 1/64, so the first windows set the level quickly.
  // The update waits one cycle for the latest window registers. It follows the windows of
  // chain 0 only, because the chains' windows drift apart after unequal gain steps and would
  // otherwise update the floor twice per window time.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_update  <= 1'b0;
      floor_settled <= 1'b0;
    end else if (unit.enable) begin
      floor_update  <= block_valid[0] && !status.freeze;
      floor_settled <= all_settled;
    end
  end

  assign floor_target = FLOOR_W'(strongest_power) <<< FLOOR_SHIFT;
  assign floor_step = FLOOR_W'(((FLOOR_W + 1)'(floor_target) - (FLOOR_W + 1)'(floor_acc))
      >>> floor_shift);

  always_comb begin
    floor_shift = '0;
    for (int bit_index = 0; bit_index < FLOOR_SHIFT; bit_index++) begin
      if (floor_blocks[bit_index]) begin
        floor_shift = SHIFT_W'(bit_index + 1);
      end
    end
    if (floor_blocks == '1) begin
      floor_shift = SHIFT_W'(FLOOR_SHIFT);
    end
  end

  // Take only windows that left every index unchanged, and gate loud windows from the fifth
  // window of an average on. A window that steps the gain lies outside the listen band, such as
  // one taken at a strong PPDU's low index, where ADC quantization reads high at the antenna.
  // A PPDU on the air or an STF would otherwise set the floor that the next PPDU's carrier-loss
  // test compares with. A window more than 3 dB above the average raises it by one LSB
  // (1/256 dB) instead, so a real rise of the noise is still followed.
  assign floor_live = QDB_W'(floor_acc >>> FLOOR_SHIFT);
  assign floor_gate = (QDB_W + 1)'(floor_live) + (QDB_W + 1)'(FLOOR_GATE_QDB);
  assign floor_open = floor_blocks < FLOOR_SHIFT'(FLOOR_OPEN_WINDOWS);
  assign floor_quiet = floor_open || ((QDB_W + 1)'(strongest_power) <= floor_gate);
  assign floor_listen = unit.enable && floor_update && !status.freeze;

  // Empty the average at any window more than 12 dB below it, which only a fall of the noise or
  // the end of a signal that set the average gives. The window is reported until the next
  // window that enters seeds the average at full weight.
  assign floor_drop = (QDB_W + 1)'(strongest_power) + (QDB_W + 1)'(FLOOR_DROP_QDB)
      < (QDB_W + 1)'(floor_live);
  assign floor_accept = floor_listen && floor_settled && floor_quiet;
  assign floor_raise = floor_listen && floor_settled && !floor_quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_blocks <= '0;
      floor_acc <= '0;
    end else if (floor_listen && floor_drop) begin
      floor_blocks <= '0;
      floor_acc <= floor_target;
    end else if (floor_accept) begin
      if (floor_blocks != '1) begin
        floor_blocks <= floor_blocks + 1'b1;
      end
      floor_acc <= floor_acc + floor_step;
    end else if (floor_raise) begin
      floor_acc <= floor_acc + FLOOR_W'(FLOOR_RAISE);
    end
  end

  // Report a snapshot 32 to 64 windows old, so that the windows of the STF that led to a
  // detection do not raise the floor, or the live average where it is lower, so that a fall is
  // followed at once. Until two snapshots exist the live average is reported.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_count <= '0;
      snapshots <= '0;
    end else if (floor_listen) begin
      snapshot_count <= snapshot_count + 1'b1;
      if (snapshot_count == '1) begin
        if (snapshots != 2'd2) begin
          snapshots <= snapshots + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (floor_listen && (snapshot_count == '1)) begin
      snapshot_recent <= floor_acc;
      snapshot_old <= snapshot_recent;
    end
  end

  assign floor_reported = ((snapshots == 2'd2) && (snapshot_old < floor_acc)) ? snapshot_old
      : floor_acc;
  assign floor_qdb = QDB_W'(floor_reported >>> FLOOR_SHIFT);
  assign status.noise_floor_db = quarter_to_unsigned_db(floor_qdb);

  // Report the symbol power. The report trails the symbol's last sample by three cycles, so it
  // is dropped once data_phase has fallen, to keep every report inside the data phase.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_report <= 1'b0;
      status.symbol_power_db <= '0;
    end else if (unit.enable) begin
      symbol_report <= symbol_valid[0] && status.data_phase;
      if (symbol_valid[0]) begin
        status.symbol_power_db <= quarter_to_unsigned_db(strongest_symbol);
      end
    end
  end

  assign status.symbol_power_valid = symbol_report && status.data_phase;

  assign unit.idle = 1'b1;

  // Round quarter decibels to whole decibels
  function automatic logic signed [RSSI_W-1:0] quarter_to_signed_db(logic signed [QDB_W-1:0] qdb);
    logic signed [ QDB_W-1:0] whole;
    logic signed [RSSI_W-1:0] result;
    whole = (qdb + QDB_W'(2)) >>> 2;
    if (whole > QDB_W'(127)) begin
      result = RSSI_W'(127);
    end else if (whole < -QDB_W'(128)) begin
      result = RSSI_W'(-128);
    end else begin
      result = RSSI_W'(whole);
    end
    return result;
  endfunction

  function automatic logic [POWER_W-1:0] quarter_to_unsigned_db(logic signed [QDB_W-1:0] qdb);
    logic signed [QDB_W-1:0] whole;
    logic [POWER_W-1:0] result;
    whole = (qdb + QDB_W'(2)) >>> 2;
    if (whole < 0) begin
      result = '0;
    end else if (whole > QDB_W'(255)) begin
      result = '1;
    end else begin
      result = POWER_W'(whole);
    end
    return result;
  endfunction

endmodule
