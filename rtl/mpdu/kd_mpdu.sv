// Descrambler, deaggregator and output buffer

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
    kd_axis_if.master axis,
    kd_event_if.src event_out
);

  logic bits_active;
  logic ppdu_start;
  logic byte_valid;
  logic [7:0] byte_data;
  logic stream_end;
  logic write_valid;
  kd_mpdu_beat_t write_beat;
  logic hold;
  logic rollback;
  logic room_word;
  logic room_close;
  logic buffer_pending;
  logic framer_idle;

  // Descrambler and byte assembly
  kd_mpdu_bits u_bits (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .bit_valid(bits.valid),
      .bit_data(bits.bits),
      .bit_count(bits.count),
      .bit_sig_mode(bits.sig_mode),
      .bit_last(bits.last),
      .active(bits_active),
      .ppdu_start(ppdu_start),
      .byte_valid(byte_valid),
      .byte_data(byte_data),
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
      .byte_valid(byte_valid),
      .byte_data(byte_data),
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

  assign unit.idle = framer_idle && !bits_active;

  // Only some context and configuration fields matter here
  logic unused_inputs;
  assign unused_inputs = ^{cfg, sig_result.done, sig_result.crc_ok, sig_result.supported,
                           sig_result.id_match, sig_result.end_valid, sig_result.end_index,
                           sig_result.data_start, sig_result.fields, sig_result.ctx, bits.tag,
                           buffer_pending};

endmodule
