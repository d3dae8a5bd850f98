// ADC and RF gain model

module tb_adc
  import kd_pkg::*;
  import kd_tb_pkg::*;
#(
    parameter int CHAIN = 0
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              strobe,
    input  int                antenna_re,
    input  int                antenna_im,
    input  logic [GAIN_W-1:0] gain_index,
    output logic              adc_valid,
    output logic [ ADC_W-1:0] adc_i,
    output logic [ ADC_W-1:0] adc_q
);

  real factor[128];
  logic [GAIN_W-1:0] gain_history[GAIN_DELAY_CYCLES];
  logic [GAIN_W-1:0] gain_applied;
  int unsigned unknown_gain_cycles;

  initial begin
    for (int index = 0; index < 128; index++) begin
      factor[index] = $pow(10.0, (index - 64) / 20.0) / 16.0;
    end
    for (int stage = 0; stage < GAIN_DELAY_CYCLES; stage++) gain_history[stage] = 7'd64;
    adc_valid = 1'b0;
    adc_i = '0;
    adc_q = '0;
  end

  // Round half to even, then clip to 12 bits
  function automatic logic [ADC_W-1:0] to_code(int value, logic [GAIN_W-1:0] gain);
    real scaled;
    real lower;
    longint rounded;
    scaled  = value * factor[gain];
    lower   = $floor(scaled);
    rounded = longint'(lower);
    if (scaled - lower > 0.5) rounded++;
    else if (scaled - lower == 0.5 && rounded % 2 != 0) rounded++;
    if (rounded > 2047) rounded = 2047;
    if (rounded < -2048) rounded = -2048;
    return ADC_W'(rounded);
  endfunction

  // Delay the gain index by 1 us
  always @(posedge clk) begin
    for (int stage = GAIN_DELAY_CYCLES - 1; stage > 0; stage--) begin
      gain_history[stage] <= gain_history[stage-1];
    end
    if ($isunknown(gain_index)) begin
      gain_history[0] <= 7'd64;
      if (rst_n === 1'b1) unknown_gain_cycles <= unknown_gain_cycles + 1;
    end else begin
      gain_history[0] <= gain_index;
    end
  end

  assign gain_applied = gain_history[GAIN_DELAY_CYCLES-1];

  // Drive one sample per strobe
  always @(posedge clk) begin
    adc_valid <= strobe;
    if (strobe) begin
      adc_i <= to_code(antenna_re, gain_applied);
      adc_q <= to_code(antenna_im, gain_applied);
    end
  end

  // Report the gain index once the run is over
  function automatic void final_check();
    check(unknown_gain_cycles == 32'(corrupt("gain_known")), "gain_known", $sformatf(
          "gain%0d_index unknown for %0d cycles out of reset", CHAIN, unknown_gain_cycles));
  endfunction

endmodule
