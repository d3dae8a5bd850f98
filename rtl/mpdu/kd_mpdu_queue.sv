// Decoder select and start queue

module kd_mpdu_queue
  import kd_pkg::*;
  import kd_mpdu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // Viterbi beats
    input logic                         vit_valid,
    input logic [MAX_BITS_PER_BEAT-1:0] vit_data,
    input logic [     BEAT_COUNT_W-1:0] vit_count,
    input logic                         vit_sig_mode,
    input logic                         vit_last,

    // LDPC beats
    input logic                         ldpc_valid,
    input logic [MAX_BITS_PER_BEAT-1:0] ldpc_data,
    input logic [     BEAT_COUNT_W-1:0] ldpc_count,
    input logic                         ldpc_sig_mode,
    input logic                         ldpc_last,

    // Beats to the descrambler, a PPDU's first one only once the framer is free
    input  logic                         in_ppdu,
    input  logic                         start_ready,
    output logic                         beat_valid,
    output logic [MAX_BITS_PER_BEAT-1:0] beat_data,
    output logic [     BEAT_COUNT_W-1:0] beat_count,
    output logic                         beat_last,
    output logic                         empty,
    output logic                         lost
);

  localparam int unsigned QUEUE_W = MAX_BITS_PER_BEAT + BEAT_COUNT_W + 1;

  logic vit_beat;
  logic ldpc_beat;
  logic arrive;
  logic [QUEUE_W-1:0] arrive_entry;
  logic [QUEUE_W-1:0] head_entry;
  logic [QUEUE_W-1:0] queued_entry;
  logic head_valid;
  logic take;
  logic push;
  logic full;
  logic [$clog2(START_QUEUE_DEPTH + 1)-1:0] count;

  // Take the decoder that is sending; only one of them runs in a PPDU
  assign vit_beat = vit_valid && !vit_sig_mode;
  assign ldpc_beat = ldpc_valid && !ldpc_sig_mode;
  assign arrive = enable && !flush && (vit_beat || ldpc_beat);
  assign arrive_entry = ldpc_beat ? {ldpc_last, ldpc_count, ldpc_data}
      : {vit_last, vit_count, vit_data};

  // Pass a beat straight through when nothing waits ahead of it
  assign head_valid = !empty || arrive;
  assign head_entry = empty ? arrive_entry : queued_entry;
  assign take = enable && !flush && head_valid && (in_ppdu || start_ready);
  assign push = arrive && !(empty && take);
  assign lost = push && full;

  kd_fifo #(
      .DEPTH(START_QUEUE_DEPTH),
      .WIDTH(QUEUE_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(enable && flush),
      .push(push),
      .push_data(arrive_entry),
      .full(full),
      .pop(take && !empty),
      .pop_data(queued_entry),
      .empty(empty),
      .count(count)
  );

  assign beat_valid = take;
  assign {beat_last, beat_count, beat_data} = head_entry;

  logic unused_count;
  assign unused_count = ^count;

endmodule
