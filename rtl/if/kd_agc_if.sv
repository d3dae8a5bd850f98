// Gain loop status and control

interface kd_agc_if #(
    parameter int unsigned CHAINS = 2
);
  import kd_pkg::*;

  // from kd_ctl
  logic                      freeze;
  logic                      data_phase;

  // from kd_agc
  logic                      energy_busy;
  logic                      settled;
  logic        [GAIN_W-1:0]  gain[CHAINS];
  logic signed [RSSI_W-1:0]  rssi;
  logic        [15:0]        saturation_count[CHAINS];
  logic        [POWER_W-1:0] noise_floor_db;
  logic                      symbol_power_valid;
  logic        [POWER_W-1:0] symbol_power_db;

  // Lowest and highest index that can apply to the sample on the sample bus in this cycle
  logic        [ GAIN_W-1:0] sample_gain_low[CHAINS];
  logic        [ GAIN_W-1:0] sample_gain_high[CHAINS];

  modport agc(
      input freeze,
      input data_phase,
      output energy_busy,
      output settled,
      output gain,
      output rssi,
      output saturation_count,
      output noise_floor_db,
      output symbol_power_valid,
      output symbol_power_db,
      output sample_gain_low,
      output sample_gain_high
  );
  modport ctl(
      output freeze,
      output data_phase,
      input energy_busy,
      input settled,
      input gain,
      input rssi,
      input saturation_count,
      input noise_floor_db,
      input symbol_power_valid,
      input symbol_power_db
  );
  modport det(
      input sample_gain_low,
      input sample_gain_high
  );
endinterface
