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
      output symbol_power_db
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
endinterface
