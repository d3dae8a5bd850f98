// Viterbi decoder

module kd_vit
  import kd_pkg::*;
#(
    parameter int unsigned LAYERS = 2
) (
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    kd_sig_if.sink sig_result,
    kd_code_if.dst in,
    kd_bit_if.src out
);

  localparam int unsigned STEPS = 2 * LAYERS;
  localparam int unsigned STATES = 64;
  localparam int unsigned METRIC_W = 12;
  localparam int unsigned WORD_PAIRS = 8;
  localparam int unsigned BANK_PAIRS = 2;
  localparam int unsigned BANKS = WORD_PAIRS / BANK_PAIRS;
  localparam int unsigned BANK_W = BANK_PAIRS * 2 * STATES;
  localparam int unsigned BANK_INDEX_W = $clog2(BANKS);
  localparam int unsigned BANK_GROUPS = BANK_PAIRS / LAYERS;
  localparam int unsigned GROUP_W = LAYERS * 2 * STATES;
  localparam int unsigned WORD_GROUPS = WORD_PAIRS / LAYERS;
  localparam int unsigned WORD_GROUP_W = $clog2(WORD_GROUPS);
  localparam int unsigned PAIR_W = $clog2(WORD_PAIRS);
  localparam int unsigned RING_WORDS = 24;
  localparam int unsigned RING_ADDR_W = $clog2(RING_WORDS);
  localparam int unsigned STEP_W = DATA_BITS_W + 1;
  localparam int unsigned WORD_W = STEP_W - 4;
  localparam int unsigned STEP_COUNT_W = $clog2(STEPS + 1);
  localparam int unsigned TOTAL_W = STEP_COUNT_W + 1;
  localparam int unsigned COMBINED = 2 * STEPS;
  localparam int unsigned BEAT_BITS = 8;

  // Input stalls this many decision words ahead of the output, inside the bit buffer
  localparam int unsigned WORD_LIMIT = 15;

  typedef enum logic [1:0] {
    STREAM_IDLE    = 2'd0,
    STREAM_RUN     = 2'd1,
    STREAM_FLUSH   = 2'd2,
    STREAM_DISCARD = 2'd3
  } stream_e;

  // Stream state
  stream_e                        stream_state;
  logic                           stream_sig;
  logic        [       TAG_W-1:0] stream_tag;
  logic        [      STEP_W-1:0] end_steps;
  logic        [      STEP_W-1:0] out_total;
  logic        [      STEP_W-1:0] steps_in;
  logic                           fresh;

  // Packer
  logic signed [       LLR_W-1:0] hold_a             [   STEPS];
  logic signed [       LLR_W-1:0] hold_b             [   STEPS];
  logic        [STEP_COUNT_W-1:0] hold_count;
  logic                           final_pending;

  // Group to the add-compare-select
  logic                           group_valid;
  logic                           group_start;
  logic                           group_final;
  logic        [STEP_COUNT_W-1:0] group_steps;
  logic signed [       LLR_W-1:0] group_llr_a        [   STEPS];
  logic signed [       LLR_W-1:0] group_llr_b        [   STEPS];

  // Survivor writer
  logic        [WORD_GROUP_W-1:0] group_index;
  logic        [ RING_ADDR_W-1:0] write_address;
  logic        [      WORD_W-1:0] words_written;
  logic                           final_written;
  logic        [      WORD_W-1:0] final_word;
  logic        [ RING_ADDR_W-1:0] final_address;
  logic        [      PAIR_W-1:0] final_pair;
  logic        [      WORD_W-1:0] words_ready;
  logic                           best_write;
  logic        [ RING_ADDR_W-1:0] best_address;
  logic        [             5:0] best_state;

  // Output
  logic        [      STEP_W-1:0] out_position;
  logic                           out_valid;

  logic        [             1:0] decision           [  LAYERS] [STATES];
  logic        [     GROUP_W-1:0] group_decisions;
  logic        [      BANK_W-1:0] write_data;
  logic                           write_group;
  logic                           hold_group;
  logic        [BANK_INDEX_W-1:0] write_bank;
  logic        [      BANK_W-1:0] read_data          [   BANKS];
  logic                           read_enable;
  logic        [ RING_ADDR_W-1:0] read_address;
  logic        [      WORD_W-1:0] decoded_words;
  logic                           final_done;
  logic                           traceback_busy;
  logic        [             7:0] slot_bits;
  logic                           clear;

  logic                           same_stream;
  logic                           starting;
  logic                           ready_state;
  logic                           accept;
  logic                           take_steps;
  logic        [      STEP_W-1:0] new_end;
  logic                           narrow_sig;
  logic                           symbol_done;
  logic        [      STEP_W-1:0] effective_end;
  logic        [      STEP_W-1:0] effective_steps_in;
  logic        [STEP_COUNT_W-1:0] effective_hold;
  logic                           effective_fresh;
  logic        [      STEP_W-1:0] remaining;
  logic        [STEP_COUNT_W-1:0] beat_steps;
  logic        [     TOTAL_W-1:0] total;
  logic                           reach_end;
  logic signed [       LLR_W-1:0] combined_a         [COMBINED];
  logic signed [       LLR_W-1:0] combined_b         [COMBINED];
  logic        [      WORD_W-1:0] out_words;
  logic        [      STEP_W-1:0] bits_left;
  logic                           word_ready;
  logic                           emit;
  logic        [             3:0] emit_count;
  logic                           emit_last;

  // Classify the beat
  always_comb begin
    same_stream = (in.sig_mode == stream_sig) && (in.tag.tag == stream_tag);
    starting = in.valid && ((stream_state == STREAM_IDLE) ||
                            ((stream_state == STREAM_DISCARD) && !same_stream));
    out_words = out_position[STEP_W-1:4];
    case (stream_state)
      STREAM_RUN:   ready_state = (words_written - out_words) < WORD_W'(WORD_LIMIT);
      STREAM_FLUSH: ready_state = same_stream;
      default:      ready_state = 1'b1;
    endcase
  end

  assign in.ready = rst_n && unit.enable && !unit.flush && ready_state;
  assign accept = in.valid && in.ready;
  assign take_steps = accept && (starting || (stream_state == STREAM_RUN));
  assign clear = unit.flush || (accept && starting);

  // Shorten the SIG to 36 bits once a beat of the third 1 MHz SIG symbol or a later one arrives.
  // The first two symbols carry the same tags at every width, and 12 steps decode no word.
  assign narrow_sig = in.sig_mode && stream_sig && (stream_state == STREAM_RUN) &&
      (in.tag.sym inside {SYM_SIG3, SYM_SIG4, SYM_SIG5, SYM_SIG6});

  // Clip the beat at the end of the coded stream
  always_comb begin
    if (in.sig_mode) begin
      new_end = STEP_W'(SIG_BITS);
    end else begin
      new_end = STEP_W'(sig_result.ctx.n_data_bits) + STEP_W'(TAIL_BITS);
    end
    effective_end = starting ? new_end : (narrow_sig ? STEP_W'(SIG_1M_BITS) : end_steps);
    effective_steps_in = starting ? '0 : steps_in;
    effective_hold = starting ? '0 : hold_count;
    effective_fresh = starting || fresh;
    remaining = effective_end - effective_steps_in;
    if (STEP_W'(in.count) >= remaining) begin
      beat_steps = STEP_COUNT_W'(remaining);
      reach_end  = 1'b1;
    end else begin
      beat_steps = STEP_COUNT_W'(in.count);
      reach_end  = 1'b0;
    end
    total = TOTAL_W'(effective_hold) + TOTAL_W'(beat_steps);
  end

  // Append the beat to the held steps
  always_comb begin
    for (int slot = 0; slot < COMBINED; slot++) begin
      combined_a[slot] = '0;
      combined_b[slot] = '0;
      if (slot < STEPS && STEP_COUNT_W'(slot) < effective_hold) begin
        combined_a[slot] = hold_a[slot];
        combined_b[slot] = hold_b[slot];
      end else begin
        for (int step = 0; step < STEPS; step++) begin
          if (TOTAL_W'(step) + TOTAL_W'(effective_hold) == TOTAL_W'(slot)) begin
            combined_a[slot] = in.llr_a[step];
            combined_b[slot] = in.llr_b[step];
          end
        end
      end
    end
  end

  // Stream control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_state <= STREAM_IDLE;
      stream_sig <= 1'b0;
      stream_tag <= '0;
      end_steps <= '0;
      out_total <= '0;
      steps_in <= '0;
      fresh <= 1'b0;
    end else if (unit.enable) begin
      if (unit.flush) begin
        stream_state <= STREAM_IDLE;
        fresh <= 1'b0;
      end else begin
        if (accept && starting) begin
          stream_state <= STREAM_RUN;
          stream_sig <= in.sig_mode;
          stream_tag <= in.tag.tag;
          end_steps <= new_end;
          out_total <= in.sig_mode ? new_end : new_end - STEP_W'(TAIL_BITS);
        end
        if (accept && narrow_sig) begin
          end_steps <= STEP_W'(SIG_1M_BITS);
          out_total <= STEP_W'(SIG_1M_BITS);
        end
        if (take_steps) begin
          steps_in <= effective_steps_in + STEP_W'(beat_steps);
          if (reach_end) begin
            stream_state <= STREAM_FLUSH;
          end
        end
        if (take_steps && total >= TOTAL_W'(STEPS)) begin
          fresh <= 1'b0;
        end else if (take_steps && reach_end) begin
          fresh <= 1'b0;
        end else if (accept && starting) begin
          fresh <= 1'b1;
        end
        if (emit && emit_last) begin
          stream_state <= stream_sig ? STREAM_IDLE : STREAM_DISCARD;
        end
      end
    end
  end

  // Pack steps into groups
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count <= '0;
      final_pending <= 1'b0;
      group_valid <= 1'b0;
      group_start <= 1'b0;
      group_final <= 1'b0;
      group_steps <= '0;
    end else if (unit.enable) begin
      group_valid <= 1'b0;
      if (unit.flush) begin
        hold_count <= '0;
        final_pending <= 1'b0;
      end else if (take_steps) begin
        if (total >= TOTAL_W'(STEPS)) begin
          group_valid <= 1'b1;
          group_start <= effective_fresh;
          group_final <= reach_end && (total == TOTAL_W'(STEPS));
          group_steps <= STEP_COUNT_W'(STEPS);
          group_llr_a <= combined_a[0:STEPS-1];
          group_llr_b <= combined_b[0:STEPS-1];
          hold_a <= combined_a[STEPS:COMBINED-1];
          hold_b <= combined_b[STEPS:COMBINED-1];
          hold_count <= STEP_COUNT_W'(total - TOTAL_W'(STEPS));
          final_pending <= reach_end && (total > TOTAL_W'(STEPS));
        end else if (reach_end) begin
          group_valid <= 1'b1;
          group_start <= effective_fresh;
          group_final <= 1'b1;
          group_steps <= STEP_COUNT_W'(total);
          group_llr_a <= combined_a[0:STEPS-1];
          group_llr_b <= combined_b[0:STEPS-1];
          hold_count  <= '0;
        end else begin
          hold_a <= combined_a[0:STEPS-1];
          hold_b <= combined_b[0:STEPS-1];
          hold_count <= STEP_COUNT_W'(total);
        end
      end else if (final_pending) begin
        group_valid <= 1'b1;
        group_start <= 1'b0;
        group_final <= 1'b1;
        group_steps <= hold_count;
        group_llr_a <= hold_a;
        group_llr_b <= hold_b;
        hold_count <= '0;
        final_pending <= 1'b0;
      end
    end
  end

  // Add, compare and select
  kd_vit_acs #(
      .LAYERS  (LAYERS),
      .METRIC_W(METRIC_W)
  ) u_acs (
      .clk(clk),
      .enable(unit.enable),
      .group_valid(group_valid),
      .group_start(group_start),
      .group_steps(group_steps),
      .group_llr_a(group_llr_a),
      .group_llr_b(group_llr_b),
      .decision(decision),
      .best_state(best_state)
  );

  // Pack decisions of one group
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int state = 0; state < STATES; state++) begin
        group_decisions[layer*2*STATES+2*state+:2] = decision[layer][state];
      end
    end
  end

  assign write_group = unit.enable && group_valid && !unit.flush;

  // Pair the groups of a bank word
  if (BANK_GROUPS == 2) begin : g_pair_groups
    logic [GROUP_W-1:0] held_decisions;

    // Hold a group of the lower half until the upper half arrives, so one write fills the bank
    // word. A final group of the lower half is written at once, with a copy of itself in the
    // upper half that the traceback never reads.
    assign hold_group = write_group && !group_index[0] && !group_final;
    assign write_bank = group_index[WORD_GROUP_W-1:1];
    assign write_data = {group_decisions, group_index[0] ? held_decisions : group_decisions};

    always_ff @(posedge clk) begin
      if (hold_group) begin
        held_decisions <= group_decisions;
      end
    end
  end else begin : g_whole_groups
    assign hold_group = 1'b0;
    assign write_bank = group_index;
    assign write_data = group_decisions;
  end

  // Survivor memory, one bank per two pairs of a word
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    kd_ram_1r1w #(
        .WORDS(RING_WORDS),
        .WIDTH(BANK_W)
    ) u_survivors (
        .clk(clk),
        .write_enable(write_group && !hold_group && (write_bank == BANK_INDEX_W'(bank))),
        .write_address(write_address),
        .write_data(write_data),
        .read_enable(read_enable),
        .read_address(read_address),
        .read_data(read_data[bank])
    );
  end

  // Advance the survivor writer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_index <= '0;
      write_address <= '0;
      words_written <= '0;
      final_written <= 1'b0;
      final_word <= '0;
      final_address <= '0;
      final_pair <= '0;
    end else if (unit.enable) begin
      if (clear) begin
        group_index   <= '0;
        write_address <= '0;
        words_written <= '0;
        final_written <= 1'b0;
      end else if (group_valid) begin
        if (group_final) begin
          final_written <= 1'b1;
          final_word <= words_written;
          final_address <= write_address;
          final_pair <= PAIR_W'(group_index) * PAIR_W'(LAYERS) + PAIR_W'((group_steps - 1'b1) >> 1);
          words_written <= words_written + 1'b1;
        end else if (group_index == WORD_GROUP_W'(WORD_GROUPS - 1)) begin
          group_index <= '0;
          words_written <= words_written + 1'b1;
          write_address <= (write_address == RING_ADDR_W'(RING_WORDS - 1)) ? '0 :
              write_address + 1'b1;
        end else begin
          group_index <= group_index + 1'b1;
        end
      end
    end
  end

  // Note each completed word one cycle later, once its metrics are in the register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_write   <= 1'b0;
      best_address <= '0;
      words_ready  <= '0;
    end else if (unit.enable) begin
      best_write <= 1'b0;
      if (clear) begin
        words_ready <= '0;
      end else begin
        if (group_valid && !group_final && (group_index == WORD_GROUP_W'(WORD_GROUPS - 1))) begin
          best_write   <= 1'b1;
          best_address <= write_address;
        end
        if (best_write) begin
          words_ready <= words_ready + 1'b1;
        end
      end
    end
  end

  // Trace back
  kd_vit_traceback #(
      .WORD_W(WORD_W),
      .RING_WORDS(RING_WORDS)
  ) u_traceback (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .clear(clear),
      .words_ready(words_ready),
      .best_write(best_write),
      .best_address(best_address),
      .best_state(best_state),
      .final_written(final_written),
      .final_word(final_word),
      .final_address(final_address),
      .final_pair(final_pair),
      .read_enable(read_enable),
      .read_address(read_address),
      .read_data(read_data),
      .slot_index(out_position[7:3]),
      .slot_bits(slot_bits),
      .decoded_words(decoded_words),
      .final_done(final_done),
      .busy(traceback_busy)
  );

  // Choose the next output beat
  always_comb begin
    bits_left = out_total - out_position;
    word_ready = (decoded_words != out_words) || final_done;
    emit = ((stream_state == STREAM_RUN) || (stream_state == STREAM_FLUSH)) &&
        (bits_left != '0) && word_ready;
    emit_last = bits_left <= STEP_W'(BEAT_BITS);
    emit_count = emit_last ? bits_left[3:0] : 4'(BEAT_BITS);
  end

  // Send decoded bits in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_position <= '0;
      out_valid <= 1'b0;
      out.bits <= '0;
      out.count <= '0;
      out.sig_mode <= 1'b0;
      out.last <= 1'b0;
      out.tag <= '0;
    end else if (unit.enable) begin
      out_valid <= 1'b0;
      if (clear) begin
        out_position <= '0;
      end else if (emit) begin
        out_valid <= 1'b1;
        out.bits <= MAX_BITS_PER_BEAT'(slot_bits);
        out.count <= BEAT_COUNT_W'(emit_count);
        out.sig_mode <= stream_sig;
        out.last <= emit_last;
        out.tag <= stream_tag;
        out_position <= out_position + STEP_W'(emit_count);
      end
    end
  end

  // Note a SIG stream that waits for its next symbol
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_done <= 1'b0;
    end else if (unit.enable) begin
      if (unit.flush) begin
        symbol_done <= 1'b0;
      end else if (accept) begin
        symbol_done <= in.symbol_last;
      end
    end
  end

  // Report idle between the symbols of a SIG too, so that the SIG units of a 1 MHz preamble can be
  // disabled until the next symbol. Every register holds its value meanwhile.
  assign out.valid = rst_n && unit.enable && out_valid;
  assign unit.idle = (((stream_state == STREAM_IDLE) || (stream_state == STREAM_DISCARD)) ||
                      ((stream_state == STREAM_RUN) && stream_sig && symbol_done && !emit &&
                       !final_pending)) &&
      !out_valid && !group_valid && !traceback_busy;

endmodule
