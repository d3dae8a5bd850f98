// Deaggregator and output buffer proof harness

module kd_mpdu_formal
  import kd_pkg::*;
  import kd_mpdu_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    enable,
    input logic                    flush,
    input logic                    ppdu_start,
    input logic                    aggregation,
    input logic [    LENGTH_W-1:0] length,
    input logic                    ra_filter_enable,
    input logic [            47:0] mac_address,
    input logic                    word_valid,
    input logic [ AXIS_DATA_W-1:0] word_data,
    input logic [WORD_BYTES_W-1:0] word_bytes,
    input logic                    stream_end,
    input logic                    tready,
    input logic [       TAG_W-1:0] watch_tag,
    input logic [  SUBFRAME_W-1:0] watch_subframe
);

  localparam int unsigned WORDS = 4;
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned POINTER_W = $clog2(WORDS) + 1;
  localparam int unsigned ORDER_W = TAG_W + SUBFRAME_W;
  localparam int unsigned SHORT_LENGTH = 16;
  localparam logic [1:0] PARSE_MPDU = 2'd0;
  localparam logic [1:0] PARSE_DELIMITER = 2'd1;
  localparam logic [1:0] PARSE_DROP = 2'd2;
  localparam int unsigned WORD_INDEX_W = 2;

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

  // A PPDU starts only when the framer is idle, and no word comes with its start
  always_comb begin
    if (ppdu_start) begin
      assume (idle && !word_valid && !stream_end);
      assume (next_tag != '0 || !started);
      assume (length < LENGTH_W'(SHORT_LENGTH));
    end
  end

  // Words as the realigner sends them: full words, and a partial one only at the end
  always_comb begin
    if (word_valid) begin
      assume (word_bytes != '0 && word_bytes <= WORD_BYTES_W'(BYTES_PER_WORD));
      if (word_bytes != WORD_BYTES_W'(BYTES_PER_WORD)) assume (stream_end);
    end
  end

  // Short MPDUs: delimiter lengths below 16, and fewer than 63 MPDUs per PPDU
  always_comb begin
    if (word_valid && u_deagg.parse_state == PARSE_DELIMITER) begin
      assume (word_data[3:2] == 2'd0 && word_data[15:8] == 8'd0);
    end
    assume (u_deagg.subframe_count != '1);
  end

  // One MPDU, chosen freely, is followed from the framer to the port
  logic [ORDER_W-1:0] watch_order;
  logic [ORDER_W-1:0] past_watch_order;

  assign watch_order = {watch_tag, watch_subframe};

  always_ff @(posedge clk) past_watch_order <= watch_order;

  always_comb begin
    if (!first_cycle) assume (watch_order == past_watch_order);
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

  logic [ORDER_W-1:0] write_order;
  logic mpdu_open;
  logic any_mpdu;
  logic [ORDER_W-1:0] mpdu_order;
  logic watch_written;
  logic watch_closed;
  logic head_watched;
  logic write_watched;

  assign head_order = {
    axis.tuser[TUSER_SEQ_LSB+:TAG_W], axis.tuser[TUSER_SUBFRAME_LSB+:SUBFRAME_W]
  };
  assign write_order = {
    write_beat.tuser[TUSER_SEQ_LSB+:TAG_W], write_beat.tuser[TUSER_SUBFRAME_LSB+:SUBFRAME_W]
  };
  assign head_watched = axis.tvalid && head_order == watch_order;
  assign write_watched = write_valid && write_order == watch_order;

  // Track the MPDUs as the framer writes them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mpdu_open <= 1'b0;
      any_mpdu <= 1'b0;
      watch_written <= 1'b0;
      watch_closed <= 1'b0;
    end else begin
      if (rollback) begin
        mpdu_open <= 1'b0;
      end else if (write_valid) begin
        mpdu_open <= !write_beat.last;
        if (!mpdu_open) begin
          any_mpdu   <= 1'b1;
          mpdu_order <= write_order;
        end
      end
      if (write_watched) begin
        watch_written <= 1'b1;
        if (write_beat.last) watch_closed <= 1'b1;
      end
    end
  end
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

  // Mark every beat with its position in its MPDU, beside the buffer memory and read FIFO
  localparam int unsigned POSITION_W = 4;
  localparam int unsigned ADDRESS_W = $clog2(WORDS);

  typedef struct packed {
    logic last;
    logic [POSITION_W-1:0] position;
  } beat_mark_t;

  logic [POSITION_W-1:0] write_position;
  logic [POSITION_W-1:0] port_position;
  beat_mark_t mark_memory[WORDS];
  beat_mark_t mark_read;
  beat_mark_t mark_fifo[FIFO_DEPTH];
  beat_mark_t head_mark;

  always_ff @(posedge clk) begin
    if (!rst_n || rollback) begin
      write_position <= '0;
    end else if (write_valid) begin
      write_position <= write_beat.last ? '0 : write_position + 1'b1;
    end
  end

  // Follow the memory and the read FIFO with their own controls
  always_ff @(posedge clk) begin
    if (write_valid) begin
      mark_memory[u_buffer.write_pointer[ADDRESS_W-1:0]] <= '{
          last: write_beat.last,
          position: write_position
      };
    end
    if (u_buffer.read_issue) begin
      mark_read <= mark_memory[u_buffer.read_pointer[ADDRESS_W-1:0]];
    end
    if (u_buffer.u_read_fifo.do_push) begin
      mark_fifo[u_buffer.u_read_fifo.write_ptr] <= mark_read;
    end
  end

  assign head_mark = mark_fifo[u_buffer.u_read_fifo.read_ptr];

  // Count the beats of the packet at the port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_position <= '0;
    end else if (axis.tvalid && axis.tready) begin
      port_position <= axis.tlast ? '0 : port_position + 1'b1;
    end
  end

`ifndef KD_ORDER_PROOF
  always_ff @(posedge clk) begin
    if (rst_n && past_valid) begin
      // Data, keep, last and status hold while the sink stalls
      if (past_stall) begin
        assert (axis.tvalid);
        assert ({axis.tuser, axis.tlast, axis.tkeep, axis.tdata} == past_beat);
      end

      // Each MPDU is closed before the next one starts, status only on the last beat
      if (write_valid && mpdu_open) begin
        assert (write_order == mpdu_order);
      end
      if (write_valid && !write_beat.last) begin
        assert (!write_beat.tuser[TUSER_FCS_OK] && !write_beat.tuser[TUSER_TRUNCATED]);
      end
      if (axis.tvalid && !axis.tlast) begin
        assert (!axis.tuser[TUSER_FCS_OK] && !axis.tuser[TUSER_TRUNCATED]);
      end

      // Only the truncated last beat of the overflowing MPDU takes the spare word
      if (write_valid && held_words == POINTER_W'(WORDS - 1)) begin
        assert (write_beat.last && write_beat.tuser[TUSER_TRUNCATED]);
      end

      // No MPDU is left open once the framer is idle
      if (idle && !write_valid) begin
        assert (!open_in_buffer);
        assert (!mpdu_open);
      end

      // Reads take committed words only, never the word written in the same cycle
      if (u_buffer.read_issue) begin
        assert (u_buffer.commit_pointer != u_buffer.read_pointer);
        if (write_valid) begin
          assert (u_buffer.read_pointer[ADDRESS_W-1:0] != u_buffer.write_pointer[ADDRESS_W-1:0]);
        end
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
`else
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // The framer starts MPDUs in order, subframe rising within a PPDU and PPDU sequence rising
      if (write_valid && !mpdu_open && any_mpdu) begin
        assert (write_order > mpdu_order);
      end

      // Beats leave in their MPDU's order, none twice or skipped, the last with tlast
      if (axis.tvalid) begin
        assert (head_mark.position == port_position && head_mark.last == axis.tlast);
      end

      // Each MPDU leaves once and in order, so the first beat of every packet comes later
      if (axis.tvalid && !in_packet && any_packet) begin
        assert (head_order > last_order);
      end

      // Every beat of a packet belongs to its MPDU
      if (axis.tvalid && in_packet) begin
        assert (head_order == packet_order);
      end

      // A beat leaves only for an MPDU the framer wrote, a last beat only for one it closed
      if (head_watched) begin
        assert (watch_written);
      end
      if (head_watched && axis.tlast) begin
        assert (watch_closed);
      end
    end
  end

  // Words held in the buffer in port order, for the invariants of the induction
  kd_mpdu_beat_t held_beat[WORDS];
  beat_mark_t held_mark[WORDS];
  logic [WORDS-1:0] held_valid;
  logic [ORDER_W-1:0] held_order[WORDS];
  logic [ORDER_W-1:0] framer_order;
  logic [ORDER_W-1:0] decided_order;
  logic [POINTER_W-1:0] tail;

  always_comb begin
    int unsigned position;
    position   = 0;
    held_valid = '0;
    for (int i = 0; i < WORDS; i++) begin
      held_beat[i] = '0;
      held_mark[i] = '0;
    end
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      if (i < int'(u_buffer.fifo_count) && position < WORDS) begin
        held_beat[position]  = u_buffer.u_read_fifo.storage[u_buffer.u_read_fifo.read_ptr+1'(i)];
        held_mark[position]  = mark_fifo[u_buffer.u_read_fifo.read_ptr+1'(i)];
        held_valid[position] = 1'b1;
        position++;
      end
    end
    if (u_buffer.read_returning && position < WORDS) begin
      held_beat[position]  = u_buffer.ram_read_beat;
      held_mark[position]  = mark_read;
      held_valid[position] = 1'b1;
      position++;
    end
    for (int i = 0; i < WORDS; i++) begin
      if (i < int'(occupancy) && position < WORDS) begin
        held_beat[position] = u_buffer.u_ram.g_flops.memory[
            u_buffer.read_pointer[ADDRESS_W-1:0] + ADDRESS_W'(i)];
        held_mark[position] = mark_memory[u_buffer.read_pointer[ADDRESS_W-1:0]+ADDRESS_W'(i)];
        held_valid[position] = 1'b1;
        position++;
      end
    end
    for (int i = 0; i < WORDS; i++) begin
      held_order[i] = {
        held_beat[i].tuser[TUSER_SEQ_LSB+:TAG_W], held_beat[i].tuser[TUSER_SUBFRAME_LSB+:SUBFRAME_W]
      };
    end
  end

  logic [POINTER_W-1:0] uncommitted;
  logic [POINTER_W-1:0] first_uncommitted;
  logic [WORD_INDEX_W-1:0] word_index;

  assign tail = held_words - 1'b1;
  assign uncommitted = u_buffer.write_pointer - u_buffer.commit_pointer;
  assign first_uncommitted = held_words - uncommitted;
  assign word_index = u_deagg.word_index;
  assign framer_order = {u_deagg.ppdu_tag, u_deagg.mpdu_subframe};

  // A write leaves the framer a cycle after it was decided, when the framer may have taken the
  // delimiter of the next MPDU already
  always_ff @(posedge clk) decided_order <= framer_order;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Buffer and read FIFO bookkeeping
      assert (occupancy <= POINTER_W'(WORDS));
      assert (held_words <= POINTER_W'(WORDS));
      assert (32'(u_buffer.fifo_count) + 32'(u_buffer.read_returning) <= FIFO_DEPTH);
      assert (u_buffer.u_read_fifo.write_ptr
              == u_buffer.u_read_fifo.read_ptr + u_buffer.fifo_count[0]);
      assert (uncommitted <= occupancy);

      // One MPDU per run of words in the buffer, each run ending with a last beat
      for (int i = 0; i + 1 < WORDS; i++) begin
        if (held_valid[i+1]) begin
          if (held_beat[i].last)
            assert (held_order[i+1] > held_order[i]);
            else assert (held_order[i+1] == held_order[i]);
        end
      end
      for (int i = 0; i < WORDS; i++) begin
        if (held_valid[i] && held_order[i] == watch_order) begin
          assert (watch_written);
          if (held_beat[i].last) assert (watch_closed);
        end
      end

      // Words held back for the receiver address belong to the open MPDU
      for (int i = 0; i < WORDS; i++) begin
        if (held_valid[i] && POINTER_W'(i) >= first_uncommitted) begin
          assert (!held_beat[i].last && held_order[i] == mpdu_order);
        end
      end
      if (uncommitted != '0) begin
        assert (mpdu_open);
        if (first_uncommitted != '0)
          assert (held_beat[first_uncommitted-1'b1].last);
          else assert (!in_packet);
      end
      if (!u_deagg.word_seen) begin
        assert (u_deagg.subframe_count == '0);
      end
      if (u_deagg.hold) begin
        assert (u_deagg.ppdu_active && !rollback);
        assert (mpdu_open == (uncommitted != '0));
        if (u_deagg.aggregated) begin
          assert (u_deagg.subframe_count == 1 && u_deagg.mpdu_subframe == '0);
          assert (u_deagg.parse_state == PARSE_MPDU || u_deagg.close_pending
                  || u_deagg.finish_pending);
        end
      end
      if (rollback) begin
        assert (mpdu_open && uncommitted != '0 && !write_valid);
      end
      if (u_deagg.hold && u_deagg.parse_state == PARSE_MPDU) begin
        assert (word_index <= WORD_INDEX_W'(2));
        if (word_index == '0)
          assert (u_deagg.word_count == '0);
          else assert (u_deagg.word_count == WORD_BYTES_W'(BYTES_PER_WORD));
        if (word_index == WORD_INDEX_W'(2))
          assert (mpdu_open || write_valid);
          else assert (!mpdu_open && !write_valid);
      end

      // Marks of the held words run on from the port to the framer
      if (!in_packet) assert (port_position == '0);
      if (!mpdu_open) assert (write_position == '0);
      for (int i = 0; i < WORDS; i++) begin
        if (held_valid[i]) assert (held_mark[i].last == held_beat[i].last);
      end
      for (int i = 0; i + 1 < WORDS; i++) begin
        if (held_valid[i+1]) begin
          assert (held_mark[i+1].position == (held_mark[i].last ? '0 : held_mark[i].position + 1'b1));
        end
      end
      if (held_valid[0]) begin
        assert (held_mark[0].position == port_position);
      end
      if (held_words != '0) begin
        assert (write_position == (held_mark[tail].last ? '0 : held_mark[tail].position + 1'b1));
      end else begin
        assert (write_position == port_position);
      end

      // Head of the buffer against the packet at the port
      if (held_valid[0]) begin
        if (in_packet)
          assert (held_order[0] == packet_order);
          else if (any_packet) assert (held_order[0] > last_order);
      end
      if (in_packet) begin
        assert (any_packet && any_mpdu && packet_order == last_order);
        assert (packet_order <= mpdu_order);
        if (packet_order == watch_order) assert (watch_written);
        if (!held_valid[0]) assert (mpdu_open && packet_order == mpdu_order);
      end
      if (any_packet) begin
        assert (any_mpdu && last_order <= mpdu_order);
      end

      // Tail of the buffer against the MPDU the framer has open
      if (held_words != '0) begin
        assert (any_mpdu && held_order[tail] <= mpdu_order);
        if (mpdu_open)
          assert (!held_beat[tail].last && held_order[tail] == mpdu_order);
          else assert (held_beat[tail].last);
      end else if (!in_packet) begin
        assert (!mpdu_open);
      end

      // Framer state against the MPDUs it has written
      assert (u_deagg.word_count <= WORD_BYTES_W'(BYTES_PER_WORD));
      if (u_deagg.close_pending) begin
        assert (u_deagg.parse_state != PARSE_MPDU && u_deagg.word_count != '0);
      end
      if (u_deagg.parse_state == PARSE_MPDU) begin
        assert (u_deagg.mpdu_remaining != '0);
      end
      if (u_deagg.finish_pending || !u_deagg.ppdu_active) begin
        assert (u_deagg.parse_state == PARSE_DROP);
      end
      if (!u_deagg.ppdu_active) begin
        assert (!u_deagg.finish_pending);
      end
      if (u_deagg.close_pending || write_valid) begin
        assert (u_deagg.ppdu_active);
      end
      if (write_valid) begin
        assert (write_order == decided_order);
      end
      if (framer_order != decided_order) begin
        assert (!write_valid || write_beat.last);
        if (write_valid) begin
          assert (u_deagg.ppdu_active && u_deagg.aggregated);
          assert (u_deagg.parse_state == PARSE_MPDU || u_deagg.finish_pending);
          assert (u_deagg.word_count == '0 && !u_deagg.close_pending);
          assert (framer_order > decided_order);
        end
      end
      if (started) begin
        assert (u_deagg.ppdu_tag == ppdu_tag);
      end else begin
        assert (!u_deagg.ppdu_active && !write_valid && !any_mpdu);
      end
      if (any_mpdu) begin
        assert (started && mpdu_order[ORDER_W-1-:TAG_W] <= ppdu_tag);
        assert (framer_order >= mpdu_order);
      end
      if (any_mpdu && !mpdu_open && framer_order == mpdu_order) begin
        assert (!write_valid && !u_deagg.close_pending);
        assert (!(u_deagg.ppdu_active && u_deagg.parse_state == PARSE_MPDU));
      end
      if (!u_deagg.aggregated) begin
        assert (u_deagg.parse_state == PARSE_MPDU || u_deagg.parse_state == PARSE_DROP);
      end
      if (u_deagg.ppdu_active && u_deagg.aggregated && u_deagg.parse_state == PARSE_MPDU) begin
        assert (u_deagg.subframe_count == u_deagg.mpdu_subframe + 1'b1);
      end
      if (u_deagg.ppdu_active && u_deagg.aggregated) begin
        if (u_deagg.subframe_count == '0) begin
          assert (u_deagg.mpdu_subframe == '0 && !write_valid && !u_deagg.close_pending);
        end else begin
          assert (u_deagg.mpdu_subframe < u_deagg.subframe_count);
        end
      end
      if (any_mpdu && u_deagg.ppdu_active && u_deagg.aggregated
          && mpdu_order[ORDER_W-1-:TAG_W] == u_deagg.ppdu_tag) begin
        assert (u_deagg.subframe_count > mpdu_order[SUBFRAME_W-1:0]);
      end
      if (mpdu_open) begin
        assert (decided_order == mpdu_order);
        if (!(write_valid && write_beat.last)) assert (framer_order == mpdu_order);
      end
      if (mpdu_open && !(write_valid && write_beat.last) && !rollback) begin
        assert (u_deagg.close_pending || (u_deagg.ppdu_active
                && u_deagg.parse_state == PARSE_MPDU && u_deagg.word_count != '0));
        assert (held_words + POINTER_W'(write_valid) <= POINTER_W'(WORDS - 1));
      end
    end
  end
`endif

  // States the assumptions must leave reachable
  always_ff @(posedge clk) begin
    if (rst_n && past_valid) begin
      cover (held_words == POINTER_W'(WORDS));
      cover (axis.tvalid && !in_packet && any_packet
             && head_order[ORDER_W-1-:TAG_W] == last_order[ORDER_W-1-:TAG_W]);
      cover (axis.tvalid && !in_packet && any_packet
             && head_order[ORDER_W-1-:TAG_W] != last_order[ORDER_W-1-:TAG_W]);
      cover (head_watched && axis.tlast && axis.tready);
      cover (enable && ppdu_start && held_words == POINTER_W'(WORDS));
      cover (event_valid && event_code == EV_OVERFLOW);
      cover (rollback);
      cover (write_valid && write_beat.last && write_beat.tuser[TUSER_TRUNCATED]
             && held_words == POINTER_W'(WORDS - 1));
    end
  end

  logic unused_formal;
  assign unused_formal = pending;

endmodule
