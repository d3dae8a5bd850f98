// MPDU framing, checks and buffer writes

module kd_mpdu_deagg
  import kd_pkg::*;
  import kd_mpdu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // PPDU context, sampled on ppdu_start
    input logic                ppdu_start,
    input logic [   TAG_W-1:0] tag,
    input logic                aggregation,
    input logic [LENGTH_W-1:0] length,
    input logic                ra_filter_enable,
    input logic [        47:0] mac_address,

    // PSDU words
    input logic                    psdu_valid,
    input logic [ AXIS_DATA_W-1:0] psdu_word,
    input logic [WORD_BYTES_W-1:0] psdu_bytes,
    input logic                    stream_end,

    // Buffer writes
    input  logic          room_word,
    input  logic          room_close,
    output logic          write_valid,
    output kd_mpdu_beat_t write_beat,
    output logic          hold,
    output logic          rollback,

    // Terminal events
    output logic                  event_valid,
    output kd_event_e             event_code,
    output logic      [TAG_W-1:0] event_tag,
    output logic                  idle
);

  localparam int unsigned WORD_INDEX_W = 2;
  localparam int unsigned RA_FIRST_WORD = 1;
  localparam int unsigned RA_LAST_WORD = 2;
  localparam int unsigned WORD_INDEX_LAST = 3;

  typedef enum logic [1:0] {
    PARSE_MPDU,
    PARSE_DELIMITER,
    PARSE_DROP
  } parse_e;

  // PPDU state
  logic ppdu_active;
  logic aggregated;
  logic [TAG_W-1:0] ppdu_tag;
  logic [47:0] expected_address;
  parse_e parse_state;
  logic resync_pending;
  logic [SUBFRAME_W-1:0] subframe_count;
  logic finish_pending;
  logic quiet;

  // Current MPDU and its latest word, held until it is known whether it is the last
  logic [MPDU_LENGTH_W-1:0] mpdu_remaining;
  logic mpdu_short;
  logic [SUBFRAME_W-1:0] mpdu_subframe;
  logic mpdu_resync;
  logic [31:0] fcs_register;
  logic [AXIS_DATA_W-1:0] word_data;
  logic [WORD_BYTES_W-1:0] word_count;
  logic close_pending;
  logic close_fcs_ok;
  logic close_truncated;

  // Receiver address check
  logic [WORD_INDEX_W-1:0] word_index;
  logic ra_applies;
  logic ra_group;
  logic ra_equal;
  logic ra_high_equal;
  logic ra_seen;
  logic ra_decided;
  logic ra_reject;
  logic word_seen;

  logic overflow_pending;

  function automatic logic [TUSER_W-1:0] status(logic [TAG_W-1:0] sequence_number,
                                                logic [SUBFRAME_W-1:0] subframe, logic aggregate,
                                                logic resync, logic fcs_ok, logic truncated);
    logic [TUSER_W-1:0] value;
    value = '0;
    value[TUSER_SEQ_LSB+:TAG_W] = sequence_number;
    value[TUSER_SUBFRAME_LSB+:SUBFRAME_W] = subframe;
    value[TUSER_AGGREGATED] = aggregate;
    value[TUSER_RESYNC] = resync;
    value[TUSER_FCS_OK] = fcs_ok;
    value[TUSER_TRUNCATED] = truncated;
    return value;
  endfunction

  function automatic logic [AXIS_KEEP_W-1:0] keep_mask(logic [WORD_BYTES_W-1:0] count);
    logic [AXIS_KEEP_W-1:0] mask;
    for (int i = 0; i < AXIS_KEEP_W; i++) begin
      mask[i] = i < int'(count);
    end
    return mask;
  endfunction

  function automatic logic [AXIS_DATA_W-1:0] keep_bytes(logic [AXIS_DATA_W-1:0] data,
                                                        logic [WORD_BYTES_W-1:0] count);
    logic [AXIS_DATA_W-1:0] kept;
    for (int i = 0; i < AXIS_KEEP_W; i++) begin
      kept[8*i+:8] = (i < int'(count)) ? data[8*i+:8] : 8'd0;
    end
    return kept;
  endfunction

  always_ff @(posedge clk) begin
    logic [15:0] delimiter_field;
    logic [MPDU_LENGTH_W-1:0] delimiter_length;
    logic delimiter_good;
    logic [WORD_BYTES_W-1:0] take;
    logic [31:0] fcs_next;
    logic ra_pass;
    logic filtered;
    logic address_now;
    logic high_equal_now;
    logic fcs_ok_now;
    logic issue_write;
    logic mpdu_ends;
    parse_e state_next;
    logic [WORD_BYTES_W-1:0] count_next;
    logic close_next;
    logic hold_next;
    logic quiet_next;
    logic dropped;

    if (!rst_n) begin
      ppdu_active <= 1'b0;
      parse_state <= PARSE_DROP;
      finish_pending <= 1'b0;
      quiet <= 1'b0;
      close_pending <= 1'b0;
      word_count <= '0;
      hold <= 1'b0;
      rollback <= 1'b0;
      write_valid <= 1'b0;
      event_valid <= 1'b0;
      overflow_pending <= 1'b0;
      resync_pending <= 1'b0;
      subframe_count <= '0;
      word_index <= '0;
      ra_seen <= 1'b0;
      ra_decided <= 1'b1;
      ra_reject <= 1'b0;
      word_seen <= 1'b0;
    end else if (enable) begin
      write_valid <= 1'b0;
      rollback <= 1'b0;
      event_valid <= 1'b0;
      issue_write = 1'b0;
      dropped = 1'b0;
      state_next = parse_state;
      count_next = word_count;
      close_next = close_pending;
      hold_next = hold;
      quiet_next = quiet || flush;

      // Report an overflow once its truncated word is in the buffer
      if (overflow_pending) begin
        overflow_pending <= 1'b0;
        event_valid <= 1'b1;
        event_code <= EV_OVERFLOW;
        event_tag <= ppdu_tag;
      end

      // Latch the PPDU context
      if (ppdu_start && !flush) begin
        ppdu_active <= 1'b1;
        aggregated <= aggregation;
        ppdu_tag <= tag;
        expected_address <= mac_address;
        finish_pending <= 1'b0;
        quiet_next = 1'b0;
        resync_pending <= 1'b0;
        subframe_count <= '0;
        word_index <= '0;
        ra_seen <= 1'b0;
        ra_decided <= !(aggregation && ra_filter_enable);
        ra_reject <= 1'b0;
        word_seen <= 1'b0;
        mpdu_subframe <= '0;
        mpdu_resync <= 1'b0;
        count_next = '0;
        close_next = 1'b0;
        fcs_register <= '1;
        mpdu_remaining <= MPDU_LENGTH_W'(length);
        mpdu_short <= length < LENGTH_W'(FCS_BYTES);
        hold_next = !aggregation && ra_filter_enable;
        if (aggregation) begin
          state_next = PARSE_DELIMITER;
        end else if (length == '0) begin
          state_next = PARSE_DROP;
        end else begin
          state_next = PARSE_MPDU;
        end
      end

      // Close the MPDU, into the spare word as truncated if it is the last one free
      if (close_pending) begin
        close_next = 1'b0;
        hold_next  = 1'b0;
        if (room_close) begin
          write_valid <= 1'b1;
          write_beat.data <= word_data;
          write_beat.keep <= keep_mask(word_count);
          write_beat.last <= 1'b1;
          write_beat.tuser <= status(
              ppdu_tag,
              mpdu_subframe,
              aggregated,
              mpdu_resync,
              close_fcs_ok && room_word,
              close_truncated || !room_word
          );
          issue_write = 1'b1;
        end
        if (!room_word) begin
          if (!quiet_next) begin
            overflow_pending <= 1'b1;
          end
          quiet_next = 1'b1;
          state_next = PARSE_DROP;
          dropped = 1'b1;
        end else if (ra_reject && !quiet_next) begin
          // A foreign address on an MPDU with a good FCS ends the A-MPDU after its close
          event_valid <= 1'b1;
          event_code  <= EV_RA_FILTER;
          event_tag   <= ppdu_tag;
          quiet_next = 1'b1;
        end
        ra_reject <= 1'b0;
        count_next = '0;
      end

      // Take one word
      if (ppdu_active && psdu_valid && !flush && !dropped) begin
        word_seen <= 1'b1;
        case (parse_state)
          PARSE_MPDU: begin
            mpdu_ends = mpdu_remaining <= MPDU_LENGTH_W'(psdu_bytes);
            take = mpdu_ends ? WORD_BYTES_W'(mpdu_remaining) : psdu_bytes;
            fcs_next = fcs_word(fcs_register, psdu_word, take);
            fcs_register   <= fcs_next;
            mpdu_remaining <= mpdu_remaining - MPDU_LENGTH_W'(take);

            // Judge the receiver address once bytes 8 and 9 are in
            address_now = ra_seen
                || (word_index == WORD_INDEX_W'(RA_LAST_WORD) && take >= WORD_BYTES_W'(2));
            high_equal_now = (word_index == WORD_INDEX_W'(RA_LAST_WORD))
                ? psdu_word[15:0] == expected_address[47:32] : ra_high_equal;
            fcs_ok_now = fcs_next == FCS_RESIDUE && !mpdu_short;
            filtered = 1'b0;
            if (hold && word_index == WORD_INDEX_W'(RA_LAST_WORD) && take >= WORD_BYTES_W'(2)) begin
              ra_pass = !ra_applies || ra_group
                  || (ra_equal && psdu_word[15:0] == expected_address[47:32]);
              filtered = !ra_pass;
            end

            // Write the held word before this one, or close on a full buffer
            if (word_count != '0 && !room_word) begin
              // Write the spare word as the truncated last beat, nothing if it is gone
              if (room_close) begin
                write_valid <= 1'b1;
                write_beat.data <= word_data;
                write_beat.keep <= '1;
                write_beat.last <= 1'b1;
                write_beat.tuser <= status(
                    ppdu_tag, mpdu_subframe, aggregated, mpdu_resync, 1'b0, 1'b1
                );
                issue_write = 1'b1;
              end
              overflow_pending <= 1'b1;
              quiet_next = 1'b1;
              hold_next  = 1'b0;
              state_next = PARSE_DROP;
              count_next = '0;
              mpdu_ends  = 1'b0;
            end else if (filtered) begin
              // Drop the uncommitted words, so nothing of the PPDU is delivered
              rollback <= 1'b1;
              event_valid <= 1'b1;
              event_code <= EV_RA_FILTER;
              event_tag <= ppdu_tag;
              hold_next  = 1'b0;
              quiet_next = 1'b1;
              state_next = PARSE_DROP;
              count_next = '0;
              mpdu_ends  = 1'b0;
            end else begin
              if (word_count != '0) begin
                write_valid <= 1'b1;
                write_beat.data <= word_data;
                write_beat.keep <= '1;
                write_beat.last <= 1'b0;
                write_beat.tuser <= status(
                    ppdu_tag, mpdu_subframe, aggregated, mpdu_resync, 1'b0, 1'b0
                );
                issue_write = 1'b1;
              end
              word_data <= keep_bytes(psdu_word, take);
              count_next = take;

              // Keep the frame type and first address of every MPDU
              if (word_index == '0) begin
                ra_applies <= psdu_word[1:0] == 2'd0 && psdu_word[3:2] != 2'd3;
              end else if (word_index == WORD_INDEX_W'(RA_FIRST_WORD)) begin
                ra_group <= psdu_word[0];
                ra_equal <= psdu_word == expected_address[31:0];
              end else if (word_index == WORD_INDEX_W'(RA_LAST_WORD) && take >= WORD_BYTES_W'(2)) begin
                ra_high_equal <= high_equal_now;
                ra_seen <= 1'b1;
              end

              // Release the frame once its type or its receiver address is known
              if (hold) begin
                if (word_index == '0) begin
                  if (psdu_word[1:0] != 2'd0 || psdu_word[3:2] == 2'd3) begin
                    hold_next = 1'b0;
                  end
                end else if (word_index != WORD_INDEX_W'(RA_FIRST_WORD)) begin
                  hold_next = 1'b0;
                end
              end
            end
            if (word_index != WORD_INDEX_W'(WORD_INDEX_LAST)) begin
              word_index <= word_index + 1'b1;
            end

            if (mpdu_ends) begin
              close_next = 1'b1;
              close_fcs_ok <= fcs_ok_now;
              close_truncated <= 1'b0;
              state_next = aggregated ? PARSE_DELIMITER : PARSE_DROP;

              // Judge an A-MPDU on its first MPDU with a good FCS and a whole address
              if (!ra_decided && fcs_ok_now && address_now) begin
                ra_decided <= 1'b1;
                if (ra_applies && !ra_group && !(ra_equal && high_equal_now)) begin
                  ra_reject <= 1'b1;
                  state_next = PARSE_DROP;
                end
              end
            end
          end

          PARSE_DELIMITER: begin
            // A partial word at the end of the PSDU holds no delimiter
            if (psdu_bytes == WORD_BYTES_W'(BYTES_PER_WORD)) begin
              delimiter_field = psdu_word[15:0];
              delimiter_length = {delimiter_field[3:2], delimiter_field[15:4]};
              delimiter_good = psdu_word[31:24] == DELIMITER_SIGNATURE
                  && psdu_word[23:16] == delimiter_crc(delimiter_field);
              if (!delimiter_good) begin
                resync_pending <= 1'b1;
              end else if (delimiter_length == '0) begin
                if (delimiter_field[0]) begin
                  state_next = PARSE_DROP;
                end
              end else begin
                state_next = PARSE_MPDU;
                word_index <= '0;
                ra_seen <= 1'b0;

                // A single MPDU behind an EOF first delimiter is held and judged as an
                // unaggregated frame
                if (!ra_decided && !word_seen && delimiter_field[0]) begin
                  ra_decided <= 1'b1;
                  hold_next = 1'b1;
                end
                mpdu_remaining <= delimiter_length;
                mpdu_short <= delimiter_length < MPDU_LENGTH_W'(FCS_BYTES);
                mpdu_subframe <= subframe_count;
                mpdu_resync <= resync_pending;
                resync_pending <= 1'b0;
                subframe_count <= subframe_count + 1'b1;
                fcs_register <= '1;
                count_next = '0;
              end
            end
          end

          default: begin
          end
        endcase
      end

      // End of the decoded bits: close an open MPDU as truncated
      if (ppdu_active && (stream_end || flush) && !finish_pending) begin
        finish_pending <= 1'b1;
        if (state_next == PARSE_MPDU && !close_next && count_next != '0) begin
          close_next = 1'b1;
          close_fcs_ok <= 1'b0;
          close_truncated <= 1'b1;
        end
        state_next = PARSE_DROP;
      end

      // Finish once the last write is on its way
      if (finish_pending && !close_next && !issue_write) begin
        finish_pending <= 1'b0;
        ppdu_active <= 1'b0;
        hold_next = 1'b0;
        if (!quiet_next) begin
          event_valid <= 1'b1;
          event_code  <= EV_DONE;
          event_tag   <= ppdu_tag;
        end
      end

      parse_state <= state_next;
      word_count <= count_next;
      close_pending <= close_next;
      hold <= hold_next;
      quiet <= quiet_next;
    end else begin
      // Pulses end even with the enable low, so no write or event is repeated
      write_valid <= 1'b0;
      rollback <= 1'b0;
      event_valid <= 1'b0;
    end
  end

  assign idle = !ppdu_active && !overflow_pending && !close_pending;

endmodule
