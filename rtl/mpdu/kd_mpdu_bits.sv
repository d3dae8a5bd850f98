// Descrambler

module kd_mpdu_bits
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // Data beats from the start queue
    input logic                         beat_valid,
    input logic [MAX_BITS_PER_BEAT-1:0] beat_data,
    input logic [     BEAT_COUNT_W-1:0] beat_count,
    input logic                         beat_last,

    // Descrambled PSDU bits of the beat, first bit in bit 0
    output logic                         active,
    output logic                         psdu_valid,
    output logic                         psdu_first,
    output logic [MAX_BITS_PER_BEAT-1:0] psdu_data,
    output logic [     BEAT_COUNT_W-1:0] psdu_count,
    output logic                         psdu_last
);

  localparam int unsigned SEED_BITS = 7;
  localparam int unsigned POSITION_W = $clog2(SERVICE_BITS + 1);

  logic [SEED_BITS-1:0] history;
  logic [POSITION_W-1:0] position;
  logic [MAX_BITS_PER_BEAT-1:0] clear_bits;
  logic [SEED_BITS-1:0] history_next;
  logic [POSITION_W-1:0] position_next;
  logic [POSITION_W-1:0] service_skip;

  // Descramble the beat, carrying the scrambler state from the previous one
  always_comb begin
    logic [SEED_BITS-1:0] sequence_bits;
    logic [POSITION_W-1:0] index;
    logic scrambler_bit;
    sequence_bits = active ? history : '0;
    index = active ? position : '0;
    scrambler_bit = 1'b0;
    service_skip = '0;
    clear_bits = '0;
    for (int k = 0; k < MAX_BITS_PER_BEAT; k++) begin
      if (k < int'(beat_count)) begin
        // The first seven SERVICE bits are zero before scrambling, so they are the seed
        scrambler_bit = (index < POSITION_W'(SEED_BITS)) ? beat_data[k]
            : sequence_bits[6] ^ sequence_bits[3];
        sequence_bits = {sequence_bits[5:0], scrambler_bit};
        clear_bits[k] = beat_data[k] ^ scrambler_bit;
        if (index < POSITION_W'(SERVICE_BITS)) begin
          index = index + 1'b1;
          service_skip = service_skip + 1'b1;
        end
      end
    end
    history_next  = sequence_bits;
    position_next = index;
  end

  // Drop the SERVICE bits
  assign psdu_valid = enable && !flush && beat_valid;
  assign psdu_first = !active;
  assign psdu_data  = clear_bits >> service_skip;
  assign psdu_count = beat_count - BEAT_COUNT_W'(service_skip);
  assign psdu_last  = beat_last;

  // Keep the scrambler state between beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active   <= 1'b0;
      history  <= '0;
      position <= '0;
    end else if (enable) begin
      if (flush) begin
        active <= 1'b0;
      end else if (beat_valid) begin
        active   <= !beat_last;
        history  <= history_next;
        position <= position_next;
      end
    end
  end

endmodule
