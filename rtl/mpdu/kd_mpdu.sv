// Descrambler, realigner, deaggregator and output buffer

module kd_mpdu
  import kd_pkg::*;
  import kd_mpdu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    input kd_cfg_t cfg,
    kd_sig_if.sink sig_result,
    kd_bit_if.dst bits,
    kd_bit_if.dst ldpc_bits,
    kd_axis_if.master axis,
    kd_event_if.src event_out
);

  logic bits_active;
  logic beat_valid;
  logic [MAX_BITS_PER_BEAT-1:0] beat_data;
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic beat_last;
  logic start_ready;
  logic queue_empty;
  logic queue_lost;
  logic psdu_valid;
  logic psdu_first;
  logic [MAX_BITS_PER_BEAT-1:0] psdu_data;
  logic [BEAT_COUNT_W-1:0] psdu_count;
  logic psdu_last;
  logic align_busy;
  logic ppdu_start;
  logic word_valid;
  logic [AXIS_DATA_W-1:0] word_data;
  logic [WORD_BYTES_W-1:0] word_bytes;
  logic stream_end;
  logic write_valid;
  kd_mpdu_beat_t write_beat;
  logic hold;
  logic rollback;
  logic room_word;
  logic room_close;
  logic buffer_pending;
  logic framer_idle;

  // Decoder select; a PPDU's first beat waits here until the previous PPDU is written
  kd_mpdu_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .vit_valid(bits.valid),
      .vit_data(bits.bits),
      .vit_count(bits.count),
      .vit_sig_mode(bits.sig_mode),
      .vit_last(bits.last),
      .ldpc_valid(ldpc_bits.valid),
      .ldpc_data(ldpc_bits.bits),
      .ldpc_count(ldpc_bits.count),
      .ldpc_sig_mode(ldpc_bits.sig_mode),
      .ldpc_last(ldpc_bits.last),
      .in_ppdu(bits_active),
      .start_ready(start_ready),
      .beat_valid(beat_valid),
      .beat_data(beat_data),
      .beat_count(beat_count),
      .beat_last(beat_last),
      .empty(queue_empty),
      .lost(queue_lost)
  );

  assign start_ready = framer_idle && !align_busy;

  // Descrambler
  kd_mpdu_bits u_bits (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .beat_valid(beat_valid),
      .beat_data(beat_data),
      .beat_count(beat_count),
      .beat_last(beat_last),
      .active(bits_active),
      .psdu_valid(psdu_valid),
      .psdu_first(psdu_first),
      .psdu_data(psdu_data),
      .psdu_count(psdu_count),
      .psdu_last(psdu_last)
  );

  // PSDU-aligned words
  kd_mpdu_align u_align (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .psdu_valid(psdu_valid),
      .psdu_first(psdu_first),
      .psdu_data(psdu_data),
      .psdu_count(psdu_count),
      .psdu_last(psdu_last),
      .busy(align_busy),
      .ppdu_start(ppdu_start),
      .word_valid(word_valid),
      .word_data(word_data),
      .word_bytes(word_bytes),
      .stream_end(stream_end)
  );

  // Framing, checks and buffer writes
  kd_mpdu_deagg u_deagg (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .ppdu_start(ppdu_start),
      .tag(unit.tag),
      .aggregation(sig_result.ctx.aggregation),
      .length(sig_result.ctx.length),
      .ra_filter_enable(cfg.ra_filter_enable),
      .mac_address(cfg.mac_address),
      .psdu_valid(word_valid),
      .psdu_word(word_data),
      .psdu_bytes(word_bytes),
      .stream_end(stream_end),
      .room_word(room_word),
      .room_close(room_close),
      .write_valid(write_valid),
      .write_beat(write_beat),
      .hold(hold),
      .rollback(rollback),
      .event_valid(event_out.valid),
      .event_code(event_out.event_code),
      .event_tag(event_out.tag),
      .idle(framer_idle)
  );

  // Buffer and stream master; the read side keeps draining while the unit is disabled
  kd_mpdu_buffer u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .write_valid(write_valid),
      .write_beat(write_beat),
      .hold(hold),
      .rollback(rollback),
      .room_word(room_word),
      .room_close(room_close),
      .pending(buffer_pending),
      .axis(axis)
  );

  assign unit.idle = framer_idle && !bits_active && !align_busy && queue_empty;

  // Only some context and configuration fields matter here
  logic unused_inputs;
  assign unused_inputs = ^{cfg, sig_result.done, sig_result.crc_ok, sig_result.supported,
                           sig_result.id_match, sig_result.end_valid, sig_result.end_index,
                           sig_result.data_start, sig_result.fields, sig_result.ctx, bits.tag,
                           ldpc_bits.tag,
                           buffer_pending, queue_lost};

endmodule
