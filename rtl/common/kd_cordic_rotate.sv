// Rotation CORDIC

module kd_cordic_rotate #(
    parameter int unsigned W = 16,
    parameter int unsigned ANGLE_W = 16,
    parameter int unsigned STAGES = 18
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      enable,
    input  logic                      in_valid,
    input  logic signed [      W-1:0] x,
    input  logic signed [      W-1:0] y,
    input  logic signed [ANGLE_W-1:0] angle,
    output logic                      out_valid,
    output logic signed [      W-1:0] x_out,
    output logic signed [      W-1:0] y_out
);

  // Internal precision
  localparam int unsigned FRACTION_BITS = 4;
  localparam int unsigned GROWTH_BITS = 2;
  localparam int unsigned XY_W = W + GROWTH_BITS + FRACTION_BITS;
  localparam int unsigned ANGLE_GUARD = 4;
  localparam int unsigned Z_W = ANGLE_W + ANGLE_GUARD;
  localparam int unsigned TABLE_W = 32;
  localparam int unsigned GAIN_FRACTION = W + 1;
  localparam int unsigned GAIN_W = GAIN_FRACTION + 1;
  localparam int unsigned PRODUCT_W = XY_W + GAIN_W + 1;

  // Arctangent of 2^-i with 2*pi = 2^32
  localparam logic [TABLE_W-1:0] ATAN_TABLE[32] = '{
      32'd536870912,
      32'd316933406,
      32'd167458907,
      32'd85004756,
      32'd42667331,
      32'd21354465,
      32'd10679838,
      32'd5340245,
      32'd2670163,
      32'd1335087,
      32'd667544,
      32'd333772,
      32'd166886,
      32'd83443,
      32'd41722,
      32'd20861,
      32'd10430,
      32'd5215,
      32'd2608,
      32'd1304,
      32'd652,
      32'd326,
      32'd163,
      32'd81,
      32'd41,
      32'd20,
      32'd10,
      32'd5,
      32'd3,
      32'd1,
      32'd1,
      32'd0
  };

  // Reciprocal CORDIC gain with 2^32 = 1.0
  localparam logic [TABLE_W-1:0] INVERSE_GAIN = 32'd2608131496;

  if (STAGES > 32 || Z_W > TABLE_W || GAIN_FRACTION > TABLE_W - 1) begin : g_bad_parameters
    $error("kd_cordic_rotate: STAGES, ANGLE_W or W out of range");
  end

  function automatic logic signed [Z_W-1:0] atan_step(logic [4:0] stage);
    logic [TABLE_W:0] rounded;
    rounded = {1'b0, ATAN_TABLE[stage]} + (TABLE_W + 1)'(1 << (TABLE_W - Z_W - 1));
    return Z_W'(rounded >> (TABLE_W - Z_W));
  endfunction

  localparam logic [GAIN_W-1:0] GAIN = GAIN_W'(({1'b0, INVERSE_GAIN} + (TABLE_W + 1)'(1 << (
      TABLE_W - GAIN_FRACTION - 1))) >> (TABLE_W - GAIN_FRACTION));

  logic                   stage_valid[STAGES+1];
  logic signed [XY_W-1:0] stage_x    [STAGES+1];
  logic signed [XY_W-1:0] stage_y    [STAGES+1];
  logic signed [ Z_W-1:0] stage_z    [STAGES+1];

  // Fold the angle into [-pi/2, pi/2) by a half turn
  logic                   half_turn;
  logic signed [     W:0] folded_x;
  logic signed [     W:0] folded_y;
  logic signed [ Z_W-1:0] folded_z;

  assign half_turn = angle[ANGLE_W-1] ^ angle[ANGLE_W-2];
  assign folded_x  = half_turn ? -(W + 1)'(x) : (W + 1)'(x);
  assign folded_y  = half_turn ? -(W + 1)'(y) : (W + 1)'(y);
  assign folded_z  = {angle[ANGLE_W-1] ^ half_turn, angle[ANGLE_W-2:0], ANGLE_GUARD'(0)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
    end else if (enable) begin
      stage_valid[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && in_valid) begin
      stage_x[0] <= XY_W'(folded_x) <<< FRACTION_BITS;
      stage_y[0] <= XY_W'(folded_y) <<< FRACTION_BITS;
      stage_z[0] <= folded_z;
    end
  end

  // Iterate towards zero residual angle
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam logic signed [Z_W-1:0] STEP = atan_step(5'(stage));

    logic signed [XY_W-1:0] shifted_x;
    logic signed [XY_W-1:0] shifted_y;
    logic                   turn_down;

    assign shifted_x = stage_x[stage] >>> stage;
    assign shifted_y = stage_y[stage] >>> stage;
    assign turn_down = stage_z[stage][Z_W-1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid[stage+1] <= 1'b0;
      end else if (enable) begin
        stage_valid[stage+1] <= stage_valid[stage];
      end
    end

    always_ff @(posedge clk) begin
      if (enable && stage_valid[stage]) begin
        if (turn_down) begin
          stage_x[stage+1] <= stage_x[stage] + shifted_y;
          stage_y[stage+1] <= stage_y[stage] - shifted_x;
          stage_z[stage+1] <= stage_z[stage] + STEP;
        end else begin
          stage_x[stage+1] <= stage_x[stage] - shifted_y;
          stage_y[stage+1] <= stage_y[stage] + shifted_x;
          stage_z[stage+1] <= stage_z[stage] - STEP;
        end
      end
    end
  end

  // Remove the gain, round and saturate
  logic signed [PRODUCT_W-1:0] product_x;
  logic signed [PRODUCT_W-1:0] product_y;
  logic signed [PRODUCT_W-1:0] rounded_x;
  logic signed [PRODUCT_W-1:0] rounded_y;
  logic signed [        W-1:0] saturated_x;
  logic signed [        W-1:0] saturated_y;

  function automatic logic signed [W-1:0] saturate(logic signed [PRODUCT_W-1:0] value);
    localparam logic signed [PRODUCT_W-1:0] LIMIT = PRODUCT_W'((1 << (W - 1)) - 1);
    if (value > LIMIT) return W'(LIMIT);
    if (value < -LIMIT - 1) return W'(-LIMIT - 1);
    return W'(value);
  endfunction

  localparam int unsigned DROP_BITS = GAIN_FRACTION + FRACTION_BITS;
  localparam logic signed [PRODUCT_W-1:0] HALF = PRODUCT_W'(1) <<< (DROP_BITS - 1);

  assign product_x   = PRODUCT_W'(stage_x[STAGES]) * $signed({1'b0, GAIN});
  assign product_y   = PRODUCT_W'(stage_y[STAGES]) * $signed({1'b0, GAIN});
  assign rounded_x   = (product_x + HALF) >>> DROP_BITS;
  assign rounded_y   = (product_y + HALF) >>> DROP_BITS;

  assign saturated_x = saturate(rounded_x);
  assign saturated_y = saturate(rounded_y);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (enable) begin
      out_valid <= stage_valid[STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (enable && stage_valid[STAGES]) begin
      x_out <= saturated_x;
      y_out <= saturated_y;
    end
  end

endmodule
