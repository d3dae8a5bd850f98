// Early power at the gain of the window

module kd_det_rise #(
    parameter int unsigned CHAINS  = 2,
    parameter int unsigned EARLY_W = 32,
    parameter int unsigned STEP_W  = 10,
    parameter int unsigned RISE_W  = 13
) (
    input  logic                      clk,
    input  logic                      enable,
    input  logic        [EARLY_W-1:0] early_power    [CHAINS],
    input  logic signed [ STEP_W-1:0] gain_step      [CHAINS],
    output logic signed [ RISE_W-1:0] early_reference
);

  localparam int unsigned DB_W = 10;
  localparam int unsigned DIFFERENCE_W = 6;

  typedef logic signed [RISE_W-1:0] rise_t;

  logic  [DB_W-1:0] early_qdb[CHAINS];
  rise_t            referred [CHAINS];
  rise_t            term     [CHAINS];
  rise_t            combined [CHAINS];

  // Quarter decibels of 1 + 10^(-d/40), rounded up. The sum of the chains then never reads low.
  function automatic logic [3:0] log_add_qdb(logic [DIFFERENCE_W-1:0] difference);
    case (difference) inside
      [6'd0 : 6'd0]: return 4'd13;
      [6'd1 : 6'd2]: return 4'd12;
      [6'd3 : 6'd4]: return 4'd11;
      [6'd5 : 6'd6]: return 4'd10;
      [6'd7 : 6'd9]: return 4'd9;
      [6'd10 : 6'd12]: return 4'd8;
      [6'd13 : 6'd15]: return 4'd7;
      [6'd16 : 6'd19]: return 4'd6;
      [6'd20 : 6'd23]: return 4'd5;
      [6'd24 : 6'd28]: return 4'd4;
      [6'd29 : 6'd36]: return 4'd3;
      [6'd37 : 6'd49]: return 4'd2;
      default: return 4'd1;
    endcase
  endfunction

  function automatic rise_t log_add(rise_t first, rise_t second);
    rise_t larger;
    rise_t difference;
    larger = (first > second) ? first : second;
    difference = (first > second) ? first - second : second - first;
    if (difference >= rise_t'(64)) begin
      return larger + rise_t'(1);
    end
    return larger + rise_t'(log_add_qdb(DIFFERENCE_W'(difference)));
  endfunction

  // Refer each chain's early power to the gain of the window, in the product stage
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    kd_power_db #(
        .VALUE_W(EARLY_W),
        .DB_W(DB_W)
    ) u_early_db (
        .value(early_power[chain]),
        .quarter_db(early_qdb[chain])
    );

    assign referred[chain] = rise_t'(early_qdb[chain]) + rise_t'(gain_step[chain]);

    // Floor each term at 0 qdb, the reading of a window of zeros. Below the last bit of the ADC
    // the power no longer follows the gain, so a step down to the floor must not read as a rise.
    always_ff @(posedge clk) begin
      if (enable) begin
        term[chain] <= referred[chain][RISE_W-1] ? '0 : referred[chain];
      end
    end
  end

  // Add the chains in the sum stage
  assign combined[0] = term[0];
  for (genvar chain = 1; chain < CHAINS; chain++) begin : g_add
    assign combined[chain] = log_add(combined[chain-1], term[chain]);
  end

  assign early_reference = combined[CHAINS-1];

endmodule
