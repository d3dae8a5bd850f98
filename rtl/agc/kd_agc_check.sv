// Gain loop assertions

module kd_agc_check
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS  = 2,
    parameter int unsigned FLOOR_W = 17
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      enable,
    input logic                      agc_enable,
    input logic        [ GAIN_W-1:0] manual_gain,
    input kd_bw_e                    bw,
    input logic                      freeze,
    input logic                      data_phase,
    input logic                      sample_valid,
    input logic        [ GAIN_W-1:0] gain              [CHAINS],
    input logic                      energy_busy,
    input logic                      symbol_power_valid,
    input logic        [POWER_W-1:0] noise_floor_db,
    input logic signed [FLOOR_W-1:0] floor_average,
    input logic                      floor_full
);

  localparam int unsigned COUNT_W = 10;
  localparam logic signed [FLOOR_W-1:0] FLOOR_RISE_LIMIT = FLOOR_W'(12);

  logic [COUNT_W-1:0] loop_samples;
  logic               previous_agc_enable;

  always_ff @(posedge clk) begin
    previous_agc_enable <= agc_enable;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Expect at least one settling time and one window between loop steps
  always_comb begin
    case (bw)
      BW_1MHZ: loop_samples = COUNT_W'(6);
      BW_2MHZ: loop_samples = COUNT_W'(12);
      BW_4MHZ: loop_samples = COUNT_W'(24);
      default: loop_samples = COUNT_W'(48);
    endcase
  end

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    logic [COUNT_W-1:0] since_step;
    logic [ GAIN_W-1:0] chain_gain;
    logic [ GAIN_W-1:0] previous_gain;

    assign chain_gain = gain[chain];

    always_ff @(posedge clk) begin
      previous_gain <= chain_gain;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !agc_enable) begin
        since_step <= '1;
      end else if (enable && (chain_gain != previous_gain)) begin
        since_step <= '0;
      end else if (enable && sample_valid && (since_step != '1)) begin
        since_step <= since_step + 1'b1;
      end
    end

    a_gain_known :
    assert property (!$isunknown(chain_gain));

    a_manual_gain :
    assert property (enable && !agc_enable |=> chain_gain == $past(manual_gain));

    a_frozen :
    assert property (enable && agc_enable && freeze |=> chain_gain == previous_gain);

    a_held_when_disabled :
    assert property (!enable |=> chain_gain == previous_gain);

    a_step_spacing :
    assert property (previous_agc_enable && (chain_gain != previous_gain)
                     |-> since_step >= loop_samples);
  end

  // Keep energy detect off while disabled
  a_energy_off :
  assert property (!enable |=> !energy_busy);

  // Allow symbol powers only in the data phase
  a_symbol_in_data :
  assert property (symbol_power_valid |-> data_phase);

  // Hold the noise floor while frozen
  a_floor_frozen :
  assert property (!enable || freeze |=> $stable(noise_floor_db));

  // Limit the rise of the settled average. An accepted window lies at most 3 dB above the
  // average and has a weight of 1/64, and a louder window adds one LSB, so no window raises
  // the average by more than 3/64 dB (12 LSBs of 1/256 dB).
  a_floor_rise :
  assert property (floor_full |=> floor_average - $past(floor_average) <= FLOOR_RISE_LIMIT);

endmodule
