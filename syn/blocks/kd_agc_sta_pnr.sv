// Gain control layout block, station build
// Written by syn/gen_blocks.py from rtl/top/kd_rx_core.sv, not by hand

module kd_agc_sta_pnr
  import kd_pkg::*;
#(
    localparam int unsigned CHAINS = 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     unit_enable,
    input  logic                     unit_flush,
    input  logic [TAG_W-1:0]         unit_tag,
    output logic                     unit_idle,
    input  kd_cfg_t                  cfg,
    input  logic                     samples_valid,
    input  logic signed [ADC_W-1:0]  samples_re[CHAINS],
    input  logic signed [ADC_W-1:0]  samples_im[CHAINS],
    input  logic [INDEX_W-1:0]       samples_index,
    input  logic                     status_freeze,
    input  logic                     status_data_phase,
    output logic                     status_energy_busy,
    output logic                     status_settled,
    output logic [GAIN_W-1:0]        status_gain[CHAINS],
    output logic signed [RSSI_W-1:0] status_rssi,
    output logic [15:0]              status_saturation_count[CHAINS],
    output logic [POWER_W-1:0]       status_noise_floor_db,
    output logic                     status_symbol_power_valid,
    output logic [POWER_W-1:0]       status_symbol_power_db,
    output logic [ GAIN_W-1:0]       status_sample_gain_low[CHAINS],
    output logic [ GAIN_W-1:0]       status_sample_gain_high[CHAINS]
);

  kd_unit_if unit ();
  kd_sample_if #(.CHAINS(CHAINS)) samples ();
  kd_agc_if #(.CHAINS(CHAINS)) status ();

  // Flatten the interfaces onto the block pins
  assign unit.enable = unit_enable;
  assign unit.flush = unit_flush;
  assign unit.tag = unit_tag;
  assign unit_idle = unit.idle;

  assign samples.valid = samples_valid;
  assign samples.re = samples_re;
  assign samples.im = samples_im;
  assign samples.index = samples_index;

  assign status.freeze = status_freeze;
  assign status.data_phase = status_data_phase;
  assign status_energy_busy = status.energy_busy;
  assign status_settled = status.settled;
  assign status_gain = status.gain;
  assign status_rssi = status.rssi;
  assign status_saturation_count = status.saturation_count;
  assign status_noise_floor_db = status.noise_floor_db;
  assign status_symbol_power_valid = status.symbol_power_valid;
  assign status_symbol_power_db = status.symbol_power_db;
  assign status_sample_gain_low = status.sample_gain_low;
  assign status_sample_gain_high = status.sample_gain_high;

  kd_agc #(
      .CHAINS(CHAINS)
  ) u_agc (
      .clk(clk),
      .rst_n(rst_n),
      .unit(unit),
      .cfg(cfg),
      .samples(samples),
      .status(status)
  );

endmodule
