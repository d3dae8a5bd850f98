// Power to quarter decibels

module kd_power_db #(
    parameter int unsigned VALUE_W = 32,
    parameter int unsigned DB_W = 10
) (
    input  logic [VALUE_W-1:0] value,
    output logic [   DB_W-1:0] quarter_db
);

  localparam int unsigned MSB_W = $clog2(VALUE_W);
  localparam int unsigned FRACTION_W = 5;
  localparam int unsigned PAD_W = VALUE_W + FRACTION_W;
  localparam int unsigned PRODUCT_W = MSB_W + 13;

  // Quarter decibels of 1 + (f + 0.5) / 32
  function automatic logic [3:0] fraction_db(logic [FRACTION_W-1:0] fraction);
    logic [3:0] result;
    case (fraction)
      5'd0: result = 4'd0;
      5'd1, 5'd2: result = 4'd1;
      5'd3, 5'd4: result = 4'd2;
      5'd5, 5'd6: result = 4'd3;
      5'd7, 5'd8: result = 4'd4;
      5'd9, 5'd10, 5'd11: result = 4'd5;
      5'd12, 5'd13, 5'd14: result = 4'd6;
      5'd15, 5'd16: result = 4'd7;
      5'd17, 5'd18, 5'd19: result = 4'd8;
      5'd20, 5'd21, 5'd22: result = 4'd9;
      5'd23, 5'd24, 5'd25, 5'd26: result = 4'd10;
      5'd27, 5'd28, 5'd29: result = 4'd11;
      default: result = 4'd12;
    endcase
    return result;
  endfunction

  logic [     MSB_W-1:0] msb;
  logic [     PAD_W-1:0] padded;
  logic [FRACTION_W-1:0] fraction;
  logic [      DB_W-1:0] octave_db;

  // Find the leading one
  always_comb begin
    msb = '0;
    for (int bit_index = 0; bit_index < VALUE_W; bit_index++) begin
      if (value[bit_index]) begin
        msb = MSB_W'(bit_index);
      end
    end
  end

  // Take the bits below it
  assign padded = {value, FRACTION_W'(0)};
  assign fraction = FRACTION_W'(padded >> msb);

  // Scale the octave by 12.043 quarter decibels
  assign octave_db = DB_W'((PRODUCT_W'(msb) * PRODUCT_W'(3083) + PRODUCT_W'(128)) >> 8);

  assign quarter_db = (value == '0) ? '0 : octave_db + DB_W'(fraction_db(fraction));

endmodule
