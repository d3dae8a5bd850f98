// Output buffer word and MPDU checks

package kd_mpdu_pkg;
  import kd_pkg::*;

  localparam int unsigned BYTES_PER_WORD = AXIS_DATA_W / 8;
  localparam int unsigned WORD_BITS = AXIS_DATA_W;
  localparam int unsigned WORD_BYTES_W = $clog2(BYTES_PER_WORD + 1);
  localparam int unsigned ALIGN_HOLD_BITS = WORD_BITS - 1;
  localparam int unsigned ALIGN_SPAN_BITS = ALIGN_HOLD_BITS + MAX_BITS_PER_BEAT;
  localparam int unsigned ALIGN_COUNT_W = $clog2(ALIGN_SPAN_BITS + 1);
  localparam int unsigned ALIGN_HOLD_COUNT_W = $clog2(ALIGN_HOLD_BITS + 1);
  localparam int unsigned BUFFER_WORDS = OUT_BUFFER_BYTES / BYTES_PER_WORD;
  localparam int unsigned READ_FIFO_DEPTH = 4;
  localparam int unsigned START_QUEUE_DEPTH = 8;
  localparam int unsigned MPDU_LENGTH_W = 14;
  localparam int unsigned FCS_BYTES = 4;
  localparam logic [31:0] FCS_RESIDUE = 32'hDEBB20E3;
  localparam logic [31:0] FCS_POLYNOMIAL = 32'hEDB88320;
  localparam logic [7:0] DELIMITER_SIGNATURE = 8'h4E;
  localparam logic [7:0] DELIMITER_POLYNOMIAL = 8'h07;

  // One buffer word with its status
  typedef struct packed {
    logic [TUSER_W-1:0]     tuser;
    logic                   last;
    logic [AXIS_KEEP_W-1:0] keep;
    logic [AXIS_DATA_W-1:0] data;
  } kd_mpdu_beat_t;

  localparam int unsigned BEAT_W = $bits(kd_mpdu_beat_t);

  // CRC-32 of one byte, reflected, least significant bit first
  function automatic logic [31:0] fcs_byte(logic [31:0] register, logic [7:0] data);
    logic [31:0] value;
    value = register;
    for (int i = 0; i < 8; i++) begin
      value = (value[0] ^ data[i]) ? ((value >> 1) ^ FCS_POLYNOMIAL) : (value >> 1);
    end
    return value;
  endfunction

  // CRC-32 of the first count bytes of a word, byte 0 first
  function automatic logic [31:0] fcs_word(logic [31:0] register, logic [AXIS_DATA_W-1:0] data,
                                           logic [WORD_BYTES_W-1:0] count);
    logic [31:0] value;
    value = register;
    for (int i = 0; i < int'(BYTES_PER_WORD); i++) begin
      if (i < int'(count)) begin
        value = fcs_byte(value, data[8*i+:8]);
      end
    end
    return value;
  endfunction

  // Delimiter CRC-8 over the first sixteen bits, c7 first in air
  function automatic logic [7:0] delimiter_crc(logic [15:0] air_bits);
    logic [7:0] register;
    logic [7:0] result;
    logic [7:0] field;
    register = 8'hFF;
    for (int i = 0; i < 16; i++) begin
      register = (air_bits[i] ^ register[7]) ? ({register[6:0], 1'b0} ^ DELIMITER_POLYNOMIAL)
          : {register[6:0], 1'b0};
    end
    result = ~register;
    for (int i = 0; i < 8; i++) begin
      field[i] = result[7-i];
    end
    return field;
  endfunction

endpackage
