// Long training sequence lookup

module kd_chest_ltf
  import kd_pkg::*;
(
    input  logic [      3:0] size_log2,
    input  logic [BIN_W-1:0] bin,
    output logic             used,
    output logic             negative,
    output logic             pair_used,
    output logic             segment_start
);

  // Element signs, 1 marks a -1, first element in the MSB
  localparam logic [25:0] LEFT = 26'b00110010100000011001010000;
  localparam logic [25:0] RIGHT = 26'b01100101011111001101010000;
  localparam logic [10:0] MIDDLE_80 = 11'b11100101001;

  // S1G 1 MHz LTF for k = -13..13, padded to a power of two
  localparam int unsigned EDGE_1MHZ = 13;
  localparam logic [31:0] SEQUENCE_1MHZ = {5'b0, 13'b0101101001000, 1'b0, 13'b1110111010001};

  // HT-LTF for k = -28..28, padded to a power of two
  localparam int unsigned EDGE_2MHZ = 28;
  localparam logic [63:0] SEQUENCE_2MHZ = {7'b0, 2'b00, LEFT, 1'b0, RIGHT, 2'b11};

  // VHT40 LTF for k = -58..58, padded to a power of two
  localparam int unsigned EDGE_4MHZ = 58;
  localparam logic [127:0] SEQUENCE_4MHZ = {
    11'b0, LEFT, 1'b0, RIGHT, 4'b1110, 3'b000, 4'b1001, LEFT, 1'b0, RIGHT
  };

  // VHT80 LTF for k = -122..122, padded to a power of two
  localparam int unsigned EDGE_8MHZ = 122;
  localparam logic [116:0] HALF_80 = {LEFT, 1'b0, RIGHT, MIDDLE_80, LEFT, 1'b0, RIGHT};
  localparam logic [255:0] SEQUENCE_8MHZ = {11'b0, HALF_80, 4'b0101, 3'b000, 4'b0110, HALF_80};

  // Signed subcarrier of a bin
  function automatic logic signed [BIN_W:0] subcarrier_of(logic [3:0] log2,
                                                          logic [BIN_W-1:0] index);
    logic signed [BIN_W:0] value;
    value = $signed({1'b0, index});
    if (log2 != 4'd0 && index >= BIN_W'(1 << (log2 - 4'd1))) begin
      value = $signed({1'b0, index}) - $signed((BIN_W + 1)'(1) << log2);
    end
    return value;
  endfunction

  // Used tones of each width
  function automatic logic tone_used(logic [3:0] log2, logic [BIN_W-1:0] index);
    logic signed [BIN_W:0] value;
    logic [BIN_W:0] magnitude;
    value = subcarrier_of(log2, index);
    magnitude = value[BIN_W] ? (BIN_W + 1)'(-value) : (BIN_W + 1)'(value);
    case (log2)
      4'd5: return (magnitude <= (BIN_W + 1)'(EDGE_1MHZ)) && (magnitude != '0);
      4'd6: return (magnitude <= (BIN_W + 1)'(EDGE_2MHZ)) && (magnitude != '0);
      4'd7: return (magnitude <= (BIN_W + 1)'(EDGE_4MHZ)) && (magnitude > (BIN_W + 1)'(1));
      4'd8: return (magnitude <= (BIN_W + 1)'(EDGE_8MHZ)) && (magnitude > (BIN_W + 1)'(1));
      default: return 1'b0;
    endcase
  endfunction

  logic signed [  BIN_W:0] subcarrier;
  logic        [BIN_W-1:0] position;

  // Select the sequence element of the width
  assign subcarrier = subcarrier_of(size_log2, bin);
  assign used = tone_used(size_log2, bin);
  assign pair_used = used && tone_used(size_log2, bin ^ BIN_W'(1));

  // Mark the first tone of each tone rotation, -1 from -64 up at 8 MHz and j from 0 up at 4 MHz
  always_comb begin
    case (size_log2)
      4'd7: segment_start = (subcarrier == '0);
      4'd8: segment_start = (subcarrier == -(BIN_W + 1)'(64));
      default: segment_start = 1'b0;
    endcase
  end

  always_comb begin
    negative = 1'b0;
    position = '0;
    case (size_log2)
      4'd5: begin
        position = BIN_W'((BIN_W + 1)'(EDGE_1MHZ) - subcarrier);
        negative = used && SEQUENCE_1MHZ[position[4:0]];
      end
      4'd6: begin
        position = BIN_W'((BIN_W + 1)'(EDGE_2MHZ) - subcarrier);
        negative = used && SEQUENCE_2MHZ[position[5:0]];
      end
      4'd7: begin
        position = BIN_W'((BIN_W + 1)'(EDGE_4MHZ) - subcarrier);
        negative = used && SEQUENCE_4MHZ[position[6:0]];
      end
      4'd8: begin
        position = BIN_W'((BIN_W + 1)'(EDGE_8MHZ) - subcarrier);
        negative = used && SEQUENCE_8MHZ[position[7:0]];
      end
      default: begin
        negative = 1'b0;
      end
    endcase
  end

endmodule
