// LDPC information bit output

module kd_ldpc_output
  import kd_pkg::*;
  import kd_ldpc_core_pkg::*;
  import kd_ldpc_rom_pkg::*;
#(
    parameter int unsigned COLUMNS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // Decoded bank in turn
    input logic                          bank_ready,
    input logic         [LDPC_BIT_W-1:0] info_bits,
    input logic                          final_codeword,
    input kd_ldpc_len_e                  length,
    input kd_rate_e                      rate,
    input logic         [     TAG_W-1:0] tag,

    // Line read of the decoded bank
    output logic [LDPC_SLOT_W-1:0] drain_group,
    output logic [LDPC_LINE_W-1:0] drain_line,
    input  logic [ LDPC_Z_MAX-1:0] drain_hard,

    // Progress
    output logic drained,
    output logic ppdu_end,
    output logic beat_pending,

    kd_bit_if.src out
);

  localparam int unsigned WINDOW_W = 2 * LDPC_Z_MAX;
  localparam int unsigned SPAN_W = LDPC_LANE_W + 1;
  localparam int unsigned COLUMN_SLOTS = 2 ** LDPC_COLUMN_W;

  // Pointer to the next bit, and the hard decisions of its column once read
  logic [LDPC_COLUMN_W-1:0] column;
  logic [LDPC_LANE_W-1:0] lane;
  logic [LDPC_BIT_W-1:0] sent;
  logic held_valid;
  logic [LDPC_Z_MAX-1:0] held;
  logic out_valid;

  logic load;
  logic [LDPC_LANE_W-1:0] lift;
  logic [LDPC_Z_MAX-1:0] lane_mask;
  logic [LDPC_COLUMN_W-1:0] read_column;
  kd_ldpc_place_t place_row[COLUMN_SLOTS];
  kd_ldpc_place_t place;
  logic [LDPC_BIT_W-1:0] left;
  logic [SPAN_W-1:0] span;
  logic [BEAT_COUNT_W-1:0] count;
  logic codeword_end;
  logic [SPAN_W-1:0] lane_sum;
  logic [MAX_BITS_PER_BEAT-1:0] beat_bits;
  logic take_line;

  assign lift = LDPC_LANE_W'(ldpc_z(length));
  assign load = enable && !flush && bank_ready;

  // Mask the lanes past Z
  always_comb begin
    for (int bit_index = 0; bit_index < LDPC_Z_MAX; bit_index++) begin
      lane_mask[bit_index] = LDPC_LANE_W'(bit_index) < lift;
    end
  end

  // Read the column after the held one, or the pointer's own column when none is held
  assign read_column = held_valid ? column + 1'b1 : column;

  // Pad the code's places to every column index, because the column after the last one is read
  always_comb begin
    place_row = '{default: '0};
    for (int entry = 0; entry < LDPC_BLOCK_COLUMNS; entry++) begin
      if (COLUMNS == 4) begin
        place_row[entry] = LDPC_PLACE_4[{length, rate}][entry];
      end else begin
        place_row[entry] = LDPC_PLACE_2[{length, rate}][entry];
      end
    end
  end

  assign place = place_row[read_column];

  assign drain_group = place.group;
  assign drain_line = place.line;

  // Size the beat to 32 bits, the rest of the codeword, or what the window still holds
  always_comb begin
    left = info_bits - sent;
    if (held_valid) begin
      span = SPAN_W'(2) * SPAN_W'(lift) - SPAN_W'(lane);
    end else begin
      span = SPAN_W'(lift) - SPAN_W'(lane);
    end
    count = BEAT_COUNT_W'(MAX_BITS_PER_BEAT);
    if (left < LDPC_BIT_W'(count)) begin
      count = BEAT_COUNT_W'(left);
    end
    if (span < SPAN_W'(count)) begin
      count = BEAT_COUNT_W'(span);
    end
    codeword_end = left == LDPC_BIT_W'(count);
    lane_sum = SPAN_W'(lane) + SPAN_W'(count);
  end

  // Join the held column and the line read, without the lanes past Z, and align to the pointer
  always_comb begin
    logic [LDPC_Z_MAX-1:0] low;
    logic [WINDOW_W-1:0] high;
    logic [MAX_BITS_PER_BEAT-1:0] keep;
    high = '0;
    if (held_valid) begin
      low = held;
      case (length)
        LDPC_648:  high = WINDOW_W'(drain_hard & lane_mask) << 27;
        LDPC_1296: high = WINDOW_W'(drain_hard & lane_mask) << 54;
        default:   high = WINDOW_W'(drain_hard & lane_mask) << 81;
      endcase
    end else begin
      low = drain_hard & lane_mask;
    end
    for (int bit_index = 0; bit_index < MAX_BITS_PER_BEAT; bit_index++) begin
      keep[bit_index] = BEAT_COUNT_W'(bit_index) < count;
    end
    beat_bits = MAX_BITS_PER_BEAT'((WINDOW_W'(low) | high) >> lane) & keep;
  end

  // Advance the pointer and keep the column that holds the next bit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column <= '0;
      lane <= '0;
      sent <= '0;
      held_valid <= 1'b0;
    end else if (enable) begin
      if (flush) begin
        column <= '0;
        lane <= '0;
        sent <= '0;
        held_valid <= 1'b0;
      end else if (load) begin
        if (codeword_end) begin
          column <= '0;
          lane <= '0;
          sent <= '0;
          held_valid <= 1'b0;
        end else begin
          sent <= sent + LDPC_BIT_W'(count);
          if (lane_sum >= SPAN_W'(lift)) begin
            column <= column + 1'b1;
            lane   <= LDPC_LANE_W'(lane_sum - SPAN_W'(lift));
          end else begin
            lane <= LDPC_LANE_W'(lane_sum);
            held_valid <= 1'b1;
          end
        end
      end
    end
  end

  // Hold the line read once the pointer moves into its column
  assign take_line = !held_valid || (lane_sum >= SPAN_W'(lift));

  always_ff @(posedge clk) begin
    if (enable && load && take_line) begin
      held <= drain_hard & lane_mask;
    end
  end

  // Register the beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (enable) begin
      out_valid <= load;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && load) begin
      out.bits  <= beat_bits;
      out.count <= count;
      out.last  <= codeword_end && final_codeword;
      out.tag   <= tag;
    end
  end

  assign out.sig_mode = 1'b0;
  assign out.valid = rst_n && enable && out_valid;
  assign drained = load && codeword_end;
  assign ppdu_end = drained && final_codeword;
  assign beat_pending = out_valid;

endmodule
