// Deaggregator and output buffer proof harness

module kd_mpdu_formal
  import kd_pkg::*;
  import kd_mpdu_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                enable,
    input logic                flush,
    input logic                ppdu_start,
    input logic                aggregation,
    input logic [LENGTH_W-1:0] length,
    input logic                ra_filter_enable,
    input logic [        47:0] mac_address,
    input logic                byte_valid,
    input logic [         7:0] byte_data,
    input logic                stream_end,
    input logic                tready
);

  localparam int unsigned WORDS = 4;
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned POINTER_W = $clog2(WORDS) + 1;
  localparam int unsigned ORDER_W = TAG_W + SUBFRAME_W;

  logic write_valid;
  kd_mpdu_beat_t write_beat;
  logic hold;
  logic rollback;
  logic room_word;
  logic room_close;
  logic pending;
  logic event_valid;
  kd_event_e event_code;
  logic [TAG_W-1:0] event_tag;
  logic idle;
  logic [TAG_W-1:0] ppdu_tag;
  logic [TAG_W-1:0] next_tag;
  logic started;

  kd_axis_if axis ();
  assign axis.tready = tready;

  kd_mpdu_deagg u_deagg (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .flush(flush),
      .ppdu_start(ppdu_start),
      .tag(next_tag),
      .aggregation(aggregation),
      .length(length),
      .ra_filter_enable(ra_filter_enable),
      .mac_address(mac_address),
      .byte_valid(byte_valid),
      .byte_data(byte_data),
      .stream_end(stream_end),
      .room_word(room_word),
      .room_close(room_close),
      .write_valid(write_valid),
      .write_beat(write_beat),
      .hold(hold),
      .rollback(rollback),
      .event_valid(event_valid),
      .event_code(event_code),
      .event_tag(event_tag),
      .idle(idle)
  );

  kd_mpdu_buffer #(
      .WORDS(WORDS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .write_valid(write_valid),
      .write_beat(write_beat),
      .hold(hold),
      .rollback(rollback),
      .room_word(room_word),
      .room_close(room_close),
      .pending(pending),
      .axis(axis)
  );

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // Number the PPDUs so that the stream order can be checked
  assign next_tag = started ? ppdu_tag + 1'b1 : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ppdu_tag <= '0;
      started  <= 1'b0;
    end else if (enable && ppdu_start && !flush) begin
      ppdu_tag <= next_tag;
      started  <= 1'b1;
    end
  end

  // A PPDU starts only when the framer is idle, and no byte comes with its start
  always_comb begin
    if (ppdu_start) begin
      assume (idle && !byte_valid && !stream_end);
      assume (next_tag != '0 || !started);
    end
  end

  // Stream checks
  logic past_valid;
  logic past_stall;
  kd_mpdu_beat_t past_beat;
  logic in_packet;
  logic [ORDER_W-1:0] packet_order;
  logic any_packet;
  logic [ORDER_W-1:0] last_order;
  logic open_in_buffer;
  logic event_seen;
  logic [ORDER_W-1:0] head_order;
  logic [POINTER_W-1:0] occupancy;
  logic [POINTER_W-1:0] held_words;

  assign head_order = {
    axis.tuser[TUSER_SEQ_LSB+:TAG_W], axis.tuser[TUSER_SUBFRAME_LSB+:SUBFRAME_W]
  };
  assign occupancy = u_buffer.write_pointer - u_buffer.read_pointer;
  assign held_words = occupancy + POINTER_W'(u_buffer.read_returning)
      + POINTER_W'(u_buffer.fifo_count);

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
    past_stall <= axis.tvalid && !axis.tready;
    past_beat  <= {axis.tuser, axis.tlast, axis.tkeep, axis.tdata};
    if (!rst_n) begin
      in_packet <= 1'b0;
      any_packet <= 1'b0;
      open_in_buffer <= 1'b0;
      event_seen <= 1'b0;
    end else begin
      if (axis.tvalid && axis.tready) begin
        in_packet <= !axis.tlast;
        if (!in_packet) begin
          any_packet <= 1'b1;
          last_order <= head_order;
        end
        packet_order <= head_order;
      end
      if (rollback) begin
        open_in_buffer <= 1'b0;
      end else if (write_valid) begin
        open_in_buffer <= !write_beat.last;
      end
      if (enable && ppdu_start && !flush) begin
        event_seen <= 1'b0;
      end else if (event_valid) begin
        event_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_valid) begin
      // Data, keep, last and status hold while the sink stalls
      if (past_stall) begin
        assert (axis.tvalid);
        assert ({axis.tuser, axis.tlast, axis.tkeep, axis.tdata} == past_beat);
      end

      // Each MPDU leaves once, in air order: the first beat of every packet comes later
      if (axis.tvalid && !in_packet && any_packet) begin
        assert (head_order > last_order);
      end

      // Every beat of a packet belongs to its MPDU, status only on the last beat
      if (axis.tvalid && in_packet) begin
        assert (head_order == packet_order);
      end
      if (axis.tvalid && !axis.tlast) begin
        assert (!axis.tuser[TUSER_FCS_OK] && !axis.tuser[TUSER_TRUNCATED]);
      end

      // No MPDU is left open once the framer is idle
      if (idle && !write_valid) begin
        assert (!open_in_buffer);
      end

      // Memory and read FIFO never over-full, done event after the last write
      assert (held_words <= POINTER_W'(WORDS));
      if (write_valid) begin
        assert (held_words < POINTER_W'(WORDS));
      end
      if (event_valid) begin
        assert (!event_seen);
        assert (event_tag == ppdu_tag);
        if (event_code == EV_DONE) begin
          assert (!write_valid && !open_in_buffer);
        end
      end
    end
  end

  // Reach a full buffer, an overflow and a close into the spare word
  always_ff @(posedge clk) begin
    if (rst_n && past_valid) begin
      cover (held_words == POINTER_W'(WORDS));
      cover (event_valid && event_code == EV_OVERFLOW);
      cover (write_valid && write_beat.last && write_beat.tuser[TUSER_TRUNCATED]
             && held_words == POINTER_W'(WORDS - 1));
    end
  end

  logic unused_formal;
  assign unused_formal = pending;

endmodule
