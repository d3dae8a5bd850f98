// Deinterleaver assertions

module kd_dint_check
  import kd_pkg::*;
#(
    parameter int unsigned STEPS = 4,
    parameter int unsigned DEPTH = 24,
    parameter int unsigned COLUMN_W = 5,
    parameter int unsigned FIFO_COUNT_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // Tone input
    input logic       in_valid,
    input logic       in_ready,
    input logic [3:0] in_count,
    input logic       in_symbol_last,
    input logic       in_sig_mode,

    // Code output
    input logic                     out_valid,
    input logic                     out_ready,
    input logic [              2:0] out_count,
    input logic                     out_sig_mode,
    input logic                     out_symbol_last,
    input logic [STEPS*2*LLR_W-1:0] out_payload,

    // Block buffer and queue
    input logic                    write_half_full,
    input logic [    COLUMN_W-1:0] write_column,
    input logic [    COLUMN_W-1:0] group_columns,
    input logic [FIFO_COUNT_W-1:0] queue_count,
    input logic                    beat_loaded,
    input logic                    beat_symbol_last
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // Handshakes
  a_no_accept_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !in_ready);

  // A flush may drop a stalled beat. The disable condition reads current values, and an attempt
  // that starts at the end of the flush cycle no longer sees the pulse, so exclude it here.
  a_out_stable :
  assert property (out_valid && !out_ready && !flush |=> !rst_n || !enable || (out_valid && $stable(
      out_payload
  ) && $stable(
      out_count
  ) && $stable(
      out_sig_mode
  ) && $stable(
      out_symbol_last
  )));

  // A flush drops the beat it finds
  a_flush_clears_out :
  assert property (disable iff (!rst_n) flush && enable |=> !out_valid);

  a_out_count :
  assert property (out_valid |-> out_count != '0 && int'(out_count) <= STEPS);

  a_tone_bits :
  assert property (in_valid |-> in_count inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8});

  // A half is written only while it is free
  a_write_free_half :
  assert property (in_valid && in_ready |-> !write_half_full);

  // A symbol ends on the last column of a group, except a combined 1 MHz symbol of 12 BPSK tones,
  // which closes a SIG group after 12 tones and a data group after 4
  a_symbol_ends_group :
  assert property (in_valid && in_ready && in_symbol_last && write_column != '0 |->
                   (write_column == group_columns - 1'b1) ||
                   ((in_count == 4'd1) && (write_column == (in_sig_mode ? COLUMN_W'(11) :
                                                            COLUMN_W'(3)))));

  // The queue never overflows and is empty after the last beat of a symbol
  a_queue_bound :
  assert property (int'(queue_count) <= DEPTH);

  a_symbol_drains_queue :
  assert property (beat_loaded && beat_symbol_last |=> queue_count == '0);

endmodule
