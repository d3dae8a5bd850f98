// MPDU unit assertions

module kd_mpdu_check
  import kd_pkg::*;
  import kd_mpdu_pkg::*;
#(
    parameter int unsigned WORDS = BUFFER_WORDS,
    parameter int unsigned FIFO_DEPTH = READ_FIFO_DEPTH,
    localparam int unsigned POINTER_W = $clog2(WORDS) + 1,
    localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,
    input logic idle,

    input logic                   tvalid,
    input logic                   tready,
    input logic [AXIS_DATA_W-1:0] tdata,
    input logic [AXIS_KEEP_W-1:0] tkeep,
    input logic                   tlast,
    input logic [    TUSER_W-1:0] tuser,

    input logic                    ppdu_start,
    input logic                    framer_active,
    input logic                    write_valid,
    input logic                    write_last,
    input logic [     TUSER_W-1:0] write_user,
    input logic                    rollback,
    input logic [   POINTER_W-1:0] write_pointer,
    input logic [   POINTER_W-1:0] commit_pointer,
    input logic [   POINTER_W-1:0] read_pointer,
    input logic                    fifo_push,
    input logic                    fifo_full,
    input logic [FIFO_COUNT_W-1:0] fifo_count,

    input logic                  event_valid,
    input kd_event_e             event_code,
    input logic      [TAG_W-1:0] event_tag,
    input logic      [TAG_W-1:0] ppdu_tag,

    input logic                          vit_data_valid,
    input logic                          ldpc_data_valid,
    input logic                          start_ready,
    input logic                          queue_lost,
    input logic                          psdu_valid,
    input logic                          psdu_first,
    input logic [      BEAT_COUNT_W-1:0] beat_count,
    input logic [      BEAT_COUNT_W-1:0] psdu_count,
    input logic                          word_valid,
    input logic [      WORD_BYTES_W-1:0] word_bytes,
    input logic                          stream_end,
    input logic [ALIGN_HOLD_COUNT_W-1:0] align_hold_count,
    input logic                          align_busy,
    input logic                          read_issue
);

  localparam int unsigned PACKET_ID_W = TAG_W + SUBFRAME_W;
  localparam int unsigned STARTED_LOG2 = $clog2(WORDS) + 1;
  localparam int unsigned STARTED_DEPTH = 1 << STARTED_LOG2;

  logic in_packet;
  logic [PACKET_ID_W-1:0] packet_id;
  logic event_seen;
  logic open_in_buffer;
  logic [POINTER_W-1:0] occupancy;
  logic [POINTER_W-1:0] committed;
  logic [POINTER_W-1:0] held_words;

  assign occupancy  = write_pointer - read_pointer;
  assign held_words = occupancy + POINTER_W'(fifo_push) + POINTER_W'(fifo_count);
  assign committed  = commit_pointer - read_pointer;

  // Stream stability under backpressure
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ));

  a_axis_reset :
  assert property (@(posedge clk) !rst_n |=> !tvalid);

  // Status only on the last beat, and no last beat with a hole in tkeep
  a_status_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && !tlast |-> !tuser[TUSER_FCS_OK] && !tuser[TUSER_TRUNCATED] && tkeep == '1);

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && tlast |-> tkeep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});

  // Every beat of a packet belongs to one MPDU, so tlast closes each MPDU once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (tvalid && tready) begin
      in_packet <= !tlast;
      packet_id <= tuser[PACKET_ID_W-1:0];
    end
  end

  a_one_mpdu_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && in_packet |-> tuser[PACKET_ID_W-1:0] == packet_id);

  // Buffer never over-full, pointers in order
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= POINTER_W'(WORDS));

  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n) committed <= occupancy);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid |-> occupancy < POINTER_W'(WORDS));

  // Memory, returning read and read FIFO together stay within the buffer size
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_words <= POINTER_W'(WORDS));

  a_held_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid |-> held_words < POINTER_W'(WORDS));

  // Only the truncated last beat of the overflowing MPDU takes the spare word
  a_spare_word_truncates :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && held_words == POINTER_W'(WORDS - 1) |-> write_last && write_user[TUSER_TRUNCATED]);

  // MPDUs as the framer writes them, each PPDU numbered in order of its start
  logic mpdu_open;
  logic any_mpdu;
  logic ppdu_since_mpdu;
  logic [PACKET_ID_W-1:0] mpdu_id;
  logic [PACKET_ID_W-1:0] write_id;
  logic mpdu_start;
  int unsigned ppdu_number;

  assign write_id   = write_user[PACKET_ID_W-1:0];
  assign mpdu_start = write_valid && !mpdu_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mpdu_open <= 1'b0;
      any_mpdu <= 1'b0;
      ppdu_since_mpdu <= 1'b0;
      ppdu_number <= 0;
    end else begin
      if (ppdu_start && enable && !flush) begin
        ppdu_since_mpdu <= 1'b1;
        ppdu_number <= ppdu_number + 1;
      end else if (mpdu_start) begin
        ppdu_since_mpdu <= 1'b0;
      end
      if (rollback) begin
        mpdu_open <= 1'b0;
      end else if (write_valid) begin
        mpdu_open <= !write_last;
        if (!mpdu_open) begin
          any_mpdu <= 1'b1;
          mpdu_id  <= write_id;
        end
      end
    end
  end

  a_subframe_rising :
  assert property (@(posedge clk) disable iff (!rst_n)
    mpdu_start && any_mpdu && !ppdu_since_mpdu |->
      write_id[PACKET_ID_W-1:TAG_W] > mpdu_id[PACKET_ID_W-1:TAG_W]
      && write_id[TAG_W-1:0] == mpdu_id[TAG_W-1:0]);

  a_new_ppdu_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    mpdu_start && ppdu_since_mpdu |-> write_id[TAG_W-1:0] == ppdu_tag);

  a_mpdu_one_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && mpdu_open |-> write_id == mpdu_id);

  a_write_status_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && !write_last |-> !write_user[TUSER_FCS_OK] && !write_user[TUSER_TRUNCATED]);

  a_mpdu_closed_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle && !write_valid |-> !mpdu_open);

  // Started MPDUs in order, taken off as their packets start at the port. A filtered MPDU
  // is rolled back before it can leave.
  logic [PACKET_ID_W-1:0] started_id[STARTED_DEPTH];
  int unsigned started_ppdu[STARTED_DEPTH];
  logic [STARTED_LOG2-1:0] started_head;
  logic [STARTED_LOG2-1:0] started_tail;
  logic started_any;
  logic packet_start;
  logic packet_known;
  logic left_any;
  logic [SUBFRAME_W-1:0] left_subframe;
  int unsigned left_ppdu;

  assign started_any  = started_head != started_tail;
  assign packet_start = tvalid && !in_packet;
  assign packet_known = started_any && started_id[started_head] == tuser[PACKET_ID_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_head <= '0;
      started_tail <= '0;
      left_any <= 1'b0;
    end else begin
      if (rollback && mpdu_open) begin
        started_tail <= started_tail - 1'b1;
      end else if (mpdu_start) begin
        started_id[started_tail] <= write_id;
        started_ppdu[started_tail] <= ppdu_number;
        started_tail <= started_tail + 1'b1;
      end
      if (packet_start && tready && started_any) begin
        started_head <= started_head + 1'b1;
        left_any <= 1'b1;
        left_subframe <= started_id[started_head][PACKET_ID_W-1:TAG_W];
        left_ppdu <= started_ppdu[started_head];
      end
    end
  end

  a_beat_of_started_mpdu :
  assert property (@(posedge clk) disable iff (!rst_n) packet_start |-> packet_known);

  a_port_sequence_rising :
  assert property (@(posedge clk) disable iff (!rst_n)
    packet_start && packet_known && left_any |-> started_ppdu[started_head] >= left_ppdu);

  a_port_subframe_rising :
  assert property (@(posedge clk) disable iff (!rst_n)
    packet_start && packet_known && left_any && started_ppdu[started_head] == left_ppdu
    |-> tuser[PACKET_ID_W-1:TAG_W] > left_subframe);

  a_rollback_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rollback |-> !write_valid);

  a_fifo_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full);

  // Reads take committed words only, never the word written in the same cycle
  localparam int unsigned WORD_ADDRESS_W = POINTER_W - 1;

  logic [WORDS-1:0] word_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_written <= '0;
    end else begin
      if (read_issue) begin
        word_written[read_pointer[WORD_ADDRESS_W-1:0]] <= 1'b0;
      end
      if (write_valid) begin
        word_written[write_pointer[WORD_ADDRESS_W-1:0]] <= 1'b1;
      end
    end
  end

  a_read_committed :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> committed != '0);

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_issue |-> word_written[read_pointer[WORD_ADDRESS_W-1:0]]);

  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_issue && write_valid |->
      read_pointer[WORD_ADDRESS_W-1:0] != write_pointer[WORD_ADDRESS_W-1:0]);

  a_read_pointer_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && read_pointer != $past(
      read_pointer
  ) |-> $past(
      read_issue
  ) && read_pointer == $past(
      read_pointer
  ) + 1'b1);

  a_fifo_push_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> fifo_push == $past(
      read_issue
  ));

  // Mark every beat with its position in its MPDU, beside the buffer memory and read FIFO
  localparam int unsigned POSITION_W = MPDU_LENGTH_W;
  localparam int unsigned ADDRESS_W = POINTER_W - 1;
  localparam int unsigned MARK_POINTER_W = $clog2(FIFO_DEPTH);

  typedef struct packed {
    logic last;
    logic [POSITION_W-1:0] position;
  } beat_mark_t;

  logic [POSITION_W-1:0] write_position;
  logic [POSITION_W-1:0] port_position;
  beat_mark_t mark_memory[WORDS];
  beat_mark_t mark_fifo[FIFO_DEPTH];
  logic [MARK_POINTER_W-1:0] mark_push;
  logic [MARK_POINTER_W-1:0] mark_pop;
  logic [ADDRESS_W-1:0] returned_address;

  always_ff @(posedge clk) begin
    if (!rst_n || rollback) begin
      write_position <= '0;
    end else if (write_valid) begin
      write_position <= write_last ? '0 : write_position + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      mark_memory[write_pointer[ADDRESS_W-1:0]] <= '{last: write_last, position: write_position};
    end
  end

  // The word that enters the read FIFO was read one cycle earlier, before the read pointer moved
  assign returned_address = read_pointer[ADDRESS_W-1:0] - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_push <= '0;
      mark_pop  <= '0;
    end else begin
      if (fifo_push && !fifo_full) begin
        mark_fifo[mark_push] <= mark_memory[returned_address];
        mark_push <= (mark_push == MARK_POINTER_W'(FIFO_DEPTH - 1)) ? '0 : mark_push + 1'b1;
      end
      if (tvalid && tready) begin
        mark_pop <= (mark_pop == MARK_POINTER_W'(FIFO_DEPTH - 1)) ? '0 : mark_pop + 1'b1;
      end
    end
  end

  // Count the beats of the packet at the port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_position <= '0;
    end else if (tvalid && tready) begin
      port_position <= tlast ? '0 : port_position + 1'b1;
    end
  end

  // Beats leave in their MPDU's order, none twice or skipped, the last with tlast
  a_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid |-> mark_fifo[mark_pop].position == port_position && mark_fifo[mark_pop].last == tlast);

  // At most one terminal event per PPDU
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_seen <= 1'b0;
    end else if (ppdu_start && enable && !flush) begin
      event_seen <= 1'b0;
    end else if (event_valid) begin
      event_seen <= 1'b1;
    end
  end

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid |-> !event_seen);

  a_event_tag :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid |-> event_tag == ppdu_tag);

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    event_valid |-> event_code inside {EV_RA_FILTER, EV_OVERFLOW, EV_DONE});

  // Nothing is written after the end of a PPDU, and no MPDU is left open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_in_buffer <= 1'b0;
    end else if (rollback) begin
      open_in_buffer <= 1'b0;
    end else if (write_valid) begin
      open_in_buffer <= !write_last;
    end
  end

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    event_valid && event_code == EV_DONE |-> !write_valid && !open_in_buffer);

  a_closed_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle && !write_valid |-> !open_in_buffer);

  a_new_ppdu_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ppdu_start |-> !framer_active);

  // One decoder at a time, and beats of 1 to 32 bits
  a_one_decoder :
  assert property (@(posedge clk) disable iff (!rst_n) !(vit_data_valid && ldpc_data_valid));

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    psdu_valid |-> beat_count != '0 && beat_count <= BEAT_COUNT_W'(MAX_BITS_PER_BEAT));

  // Realigner: every PSDU bit taken in leaves in a word or is held, and only the bits after the
  // last whole byte are dropped at the end
  longint unsigned bits_in;
  longint unsigned bits_out;
  longint unsigned word_bits;
  longint unsigned bits_left;

  assign word_bits = word_valid ? longint'(word_bytes) * 8 : 0;
  assign bits_left = bits_in - bits_out - word_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bits_in  <= 0;
      bits_out <= 0;
    end else if (enable) begin
      if (flush) begin
        bits_out <= bits_in;
      end else begin
        if (psdu_valid) begin
          bits_in <= bits_in + longint'(psdu_count);
        end
        if (stream_end) begin
          bits_out <= bits_in;
        end else if (word_valid) begin
          bits_out <= bits_out + word_bits;
        end
      end
    end
  end

  a_align_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
    !stream_end |-> bits_in == bits_out + word_bits + longint'(align_hold_count));

  a_align_end_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_end |-> bits_in >= bits_out + word_bits && bits_left < 8 && align_hold_count == '0);

  a_align_full_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_valid && !stream_end |-> word_bytes == WORD_BYTES_W'(BYTES_PER_WORD));

  a_align_word_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_valid |-> word_bytes != '0 && word_bytes <= WORD_BYTES_W'(BYTES_PER_WORD));

  a_align_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ppdu_start |-> !word_valid && !stream_end);

  a_align_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !align_busy |-> align_hold_count == '0);

  a_align_no_beat_in_tail :
  assert property (@(posedge clk) disable iff (!rst_n) psdu_valid && align_busy |-> !psdu_first);

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) enable && flush |-> ##[1:4] idle);

  // A PPDU's first beat leaves the start queue only once the realigner and framer are free,
  // and the queue never drops a beat
  a_first_beat_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) psdu_valid && psdu_first |-> start_ready);

  a_queue_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_lost);

endmodule
