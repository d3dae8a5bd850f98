// Early power at the gain of the window

module kd_det_rise #(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned EARLY_W = 32,
    parameter int unsigned STEP_W = 10,
    parameter int unsigned RISE_W = 13,
    localparam int unsigned LAG_LOG2_W = 3
) (
    input  logic                         clk,
    input  logic                         enable,
    input  logic        [LAG_LOG2_W-1:0] block_log2,
    input  logic        [   EARLY_W-1:0] early_power    [CHAINS],
    input  logic signed [    STEP_W-1:0] gain_step      [CHAINS],
    output logic signed [    RISE_W-1:0] early_reference
);

  localparam int unsigned DB_W = 10;
  localparam int unsigned DIFFERENCE_W = 6;
  // Rounding noise of the three early blocks, 1/6 LSB^2 per sample, and the least early power
  // taken across a step, 1/4 LSB^2 per sample, in quarter decibels rounded up. These are 8, 16
  // and 32 LSB^2 and 12, 24 and 48 LSB^2 for blocks of 16, 32 and 64 samples.
  localparam int unsigned ROUNDING_16_QDB = 37;
  localparam int unsigned ROUNDING_32_QDB = 49;
  localparam int unsigned ROUNDING_64_QDB = 61;
  localparam int unsigned LEAST_16_QDB = 44;
  localparam int unsigned LEAST_32_QDB = 56;
  localparam int unsigned LEAST_64_QDB = 68;

  typedef logic signed [RISE_W-1:0] rise_t;

  logic  [DB_W-1:0] rounding_qdb;
  logic  [DB_W-1:0] least_qdb;
  logic  [DB_W-1:0] early_qdb    [CHAINS];
  logic  [DB_W-1:0] early_floored[CHAINS];
  rise_t            referred     [CHAINS];
  rise_t            stepped      [CHAINS];
  rise_t            term         [CHAINS];
  rise_t            combined     [CHAINS];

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

  // Select the constants by block length
  always_comb begin
    case (block_log2)
      LAG_LOG2_W'(4): begin
        rounding_qdb = DB_W'(ROUNDING_16_QDB);
        least_qdb = DB_W'(LEAST_16_QDB);
      end
      LAG_LOG2_W'(5): begin
        rounding_qdb = DB_W'(ROUNDING_32_QDB);
        least_qdb = DB_W'(LEAST_32_QDB);
      end
      default: begin
        rounding_qdb = DB_W'(ROUNDING_64_QDB);
        least_qdb = DB_W'(LEAST_64_QDB);
      end
    endcase
  end

  // Refer each chain's early power to the gain of the window, in the product stage
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    kd_power_db #(
        .VALUE_W(EARLY_W),
        .DB_W(DB_W)
    ) u_early_db (
        .value(early_power[chain]),
        .quarter_db(early_qdb[chain])
    );

    // Across a step, take the early power as at least the least power before referring it, and
    // add the window's rounding noise after. Near zero the ADC's output power does not follow the
    // gain, so a step down to silence, or up from it, must not read as a rise. Without a step the
    // early blocks and the window round alike, and the early power is taken as it is.
    assign early_floored[chain] = (early_qdb[chain] > least_qdb) ? early_qdb[chain] : least_qdb;
    assign referred[chain] = rise_t'(early_floored[chain]) + rise_t'(gain_step[chain]);
    assign stepped[chain] = log_add(referred[chain], rise_t'(rounding_qdb));

    always_ff @(posedge clk) begin
      if (enable) begin
        term[chain] <= (gain_step[chain] == '0) ? rise_t'(early_qdb[chain]) : stepped[chain];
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
