// Viterbi decoder assertions

module kd_vit_check
  import kd_pkg::*;
#(
    parameter int unsigned LAYERS = 2,
    parameter int unsigned WORD_W = 17,
    parameter int unsigned RING_WORDS = 24,
    localparam int unsigned RING_ADDR_W = $clog2(RING_WORDS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Code input
    input logic       in_valid,
    input logic       in_ready,
    input logic [2:0] in_count,

    // Bit output
    input logic       out_valid,
    input logic [BEAT_COUNT_W-1:0] out_count,
    input logic       out_sig_mode,
    input logic       out_last,

    // Stream and survivor memory
    input logic                   starting,
    input logic                   accept,
    input logic                   stream_sig,
    input logic [DATA_BITS_W-1:0] ctx_data_bits,
    input logic                   survivor_write,
    input logic [     WORD_W-1:0] words_written,
    input logic                   survivor_read,
    input logic [     WORD_W-1:0] read_word,
    input logic [     WORD_W-1:0] job_base,
    input logic [     WORD_W-1:0] decoded_words,
    input logic [     WORD_W-1:0] out_words,

    // Group holding register
    input logic                   clear,
    input logic                   narrow_sig,
    input logic                   hold_group,
    input logic                   group_upper,
    input logic [RING_ADDR_W-1:0] write_address,
    input logic [RING_ADDR_W-1:0] read_address
);

  localparam int unsigned STEPS = 2 * LAYERS;
  localparam int unsigned BUFFER_WORDS = 16;
  localparam int unsigned COUNT_W = DATA_BITS_W + 1;

  logic [    COUNT_W-1:0] stream_bits;
  logic [    COUNT_W-1:0] expected_bits;
  logic                   hold_pending;
  logic [RING_ADDR_W-1:0] hold_address;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Count the bits of the stream being delivered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_bits   <= '0;
      expected_bits <= '0;
    end else if (flush) begin
      stream_bits <= '0;
    end else begin
      if (accept && starting) begin
        stream_bits   <= '0;
        expected_bits <= stream_sig ? COUNT_W'(SIG_BITS) : COUNT_W'(ctx_data_bits);
      end else if (accept && narrow_sig) begin
        expected_bits <= COUNT_W'(SIG_1M_BITS);
      end
      if (out_valid) begin
        stream_bits <= out_last ? '0 : stream_bits + COUNT_W'(out_count);
      end
    end
  end

  // Follow the group waiting in the holding register
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hold_pending <= 1'b0;
    end else if (hold_group) begin
      hold_pending <= 1'b1;
      hold_address <= write_address;
    end else if (survivor_write) begin
      hold_pending <= 1'b0;
    end
  end

  // Handshakes
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready);

  a_no_output_in_reset :
  assert property (@(posedge clk) !rst_n |-> !out_valid);

  a_input_count :
  assert property (in_valid |-> (in_count != '0) && (int'(in_count) <= STEPS));

  // Output beats carry eight bits except the last
  a_full_beats :
  assert property (out_valid && !out_last |-> out_count == BEAT_COUNT_W'(8));

  a_beat_nonempty :
  assert property (out_valid |-> out_count != '0 && out_count <= BEAT_COUNT_W'(8));

  // Bit count per stream
  a_stream_bits :
  assert property (disable iff (!rst_n || flush)
                   out_valid && out_last |-> stream_bits + COUNT_W'(out_count) == expected_bits);

  a_sig_stream_bits :
  assert property (disable iff (!rst_n || flush)
                   out_valid && out_last && out_sig_mode |->
                   expected_bits inside {COUNT_W'(SIG_BITS), COUNT_W'(SIG_1M_BITS)});

  // Survivor words are read after they are written and before they are reused
  a_read_after_write :
  assert property (survivor_read |-> (words_written - read_word) != '0 &&
                   (words_written - read_word) <= WORD_W'(RING_WORDS));

  a_write_keeps_needed :
  assert property (survivor_write |-> (words_written - job_base) < WORD_W'(RING_WORDS));

  // Only the station build holds groups. A held group is written with the next group of its own
  // word, and the traceback never reads a bank word that waits for its lower half.
  a_hold_station_only :
  assert property (hold_group |-> LAYERS == 1);

  a_hold_free :
  assert property (hold_group |-> !hold_pending);

  a_upper_after_hold :
  assert property (survivor_write && !hold_group && group_upper && LAYERS == 1 |->
                   hold_pending && (write_address == hold_address));

  a_held_word_unread :
  assert property (hold_pending && survivor_read |-> read_address != hold_address);

  // Decoded bits are kept until they leave
  a_bit_buffer_room :
  assert property ((words_written - out_words) <= WORD_W'(BUFFER_WORDS));

  a_output_behind_decoder :
  assert property ((decoded_words - out_words) <= WORD_W'(BUFFER_WORDS));

endmodule
