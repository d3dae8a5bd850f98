// Deinterleaver and depuncturer

module kd_dint
  import kd_pkg::*;
#(
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned STEPS = 4
) (
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    kd_sig_if.sink sig_result,
    kd_llr_if.dst in,
    kd_code_if.src out
);

  localparam int unsigned SIG_COLUMNS = 16;
  localparam int unsigned DATA_COLUMNS = n_columns(MAX_BW);
  localparam int unsigned COLUMNS = (DATA_COLUMNS > SIG_COLUMNS) ? DATA_COLUMNS : SIG_COLUMNS;
  localparam int unsigned ROWS = MAX_BPSCS;
  localparam int unsigned COLUMN_W = $clog2(COLUMNS + 1);
  localparam int unsigned ROW_W = $clog2(ROWS + 1);
  localparam int unsigned FILL = 4 * STEPS;
  localparam int unsigned CHUNKS = (COLUMNS + FILL - 1) / FILL;
  localparam int unsigned CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int unsigned DEPTH = FILL + 2 * STEPS;
  localparam int unsigned FIFO_COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned QUEUE_INDEX_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(FILL + 1);
  localparam int unsigned NEED_W = $clog2(2 * STEPS + 1);
  localparam int unsigned STEP_COUNT_W = $clog2(STEPS + 1);

  typedef struct packed {
    logic [COLUMN_W-1:0] columns;
    logic [ROW_W-1:0]    rows;
    kd_rate_e            rate;
    logic                sig_mode;
    logic                symbol_last;
    logic                stream_start;
    kd_sym_tag_t         tag;
  } group_t;

  // Block buffer, two halves of rows by columns
  logic signed [       LLR_W-1:0] block            [      2] [ROWS][COLUMNS];

  // Writer
  logic                           write_half;
  logic        [    COLUMN_W-1:0] write_column;
  logic        [             1:0] rotation;
  group_t                         write_group;
  logic        [             2:0] rotation_span;
  logic                           half_full        [      2];
  group_t                         half_group       [      2];
  logic                           stream_seen;
  logic                           last_sig_mode;
  logic        [       TAG_W-1:0] last_tag;

  // Reader
  logic                           read_half;
  logic        [       ROW_W-1:0] read_row;
  logic        [     CHUNK_W-1:0] read_chunk;
  logic                           draining;
  kd_rate_e                       beat_rate;
  logic                           beat_sig_mode;
  kd_sym_tag_t                    beat_tag;

  // Code bit queue
  logic signed [       LLR_W-1:0] queue            [  DEPTH];
  logic        [FIFO_COUNT_W-1:0] queue_count;
  logic        [             2:0] phase;

  // Output beat
  logic                           out_valid;

  logic                           accept;
  group_t                         new_group;
  group_t                         current_group;
  logic        [             2:0] new_span;
  logic                           group_end;
  logic signed [       LLR_W-1:0] rotated          [   ROWS];
  group_t                         read_group;
  logic        [      FILL_W-1:0] chunk_length;
  logic                           chunk_last;
  logic                           row_last;
  logic                           push;
  logic signed [       LLR_W-1:0] chunk            [   FILL];
  logic                           keep_a           [  STEPS];
  logic                           keep_b           [  STEPS];
  logic        [      NEED_W-1:0] offset_a         [  STEPS];
  logic        [      NEED_W-1:0] offset_b         [  STEPS];
  logic        [      NEED_W-1:0] need             [STEPS+1];
  logic        [             2:0] phase_after      [STEPS+1];
  logic                           load_out;
  logic                           full_beat;
  logic        [STEP_COUNT_W-1:0] beat_steps;
  logic                           beat_symbol_last;
  logic                           beat_ready;
  logic        [      NEED_W-1:0] pop;
  logic        [             2:0] phase_next;
  logic        [FIFO_COUNT_W-1:0] kept_count;
  logic        [FIFO_COUNT_W-1:0] next_count;

  // Period and kept outputs of the puncturing patterns
  function automatic logic [2:0] pattern_period(kd_rate_e rate);
    case (rate)
      RATE_2_3: return 3'd2;
      RATE_3_4: return 3'd3;
      RATE_5_6: return 3'd5;
      default:  return 3'd1;
    endcase
  endfunction

  function automatic logic [1:0] pattern_keep(kd_rate_e rate, logic [2:0] position);
    case (rate)
      RATE_2_3: return (position == 3'd1) ? 2'b10 : 2'b11;
      RATE_3_4: return (position == 3'd1) ? 2'b10 : ((position == 3'd2) ? 2'b01 : 2'b11);
      RATE_5_6: begin
        case (position)
          3'd1, 3'd3: return 2'b10;
          3'd2, 3'd4: return 2'b01;
          default:    return 2'b11;
        endcase
      end
      default:  return 2'b11;
    endcase
  endfunction

  // Describe a new group from the first tone
  always_comb begin
    new_group.sig_mode = in.sig_mode;
    new_group.symbol_last = in.symbol_last;
    new_group.tag = in.tag;
    new_group.stream_start = !stream_seen || (in.sig_mode != last_sig_mode) ||
        (in.tag.tag != last_tag);
    if (in.sig_mode) begin
      new_group.columns = COLUMN_W'(SIG_COLUMNS);
      new_group.rows = ROW_W'(1);
      new_group.rate = RATE_1_2;
    end else begin
      new_group.columns = (n_columns(sig_result.ctx.bw) > COLUMNS) ? COLUMN_W'(COLUMNS) :
          COLUMN_W'(n_columns(sig_result.ctx.bw));
      new_group.rows = (in.count > 4'(ROWS)) ? ROW_W'(ROWS) : ROW_W'(in.count);
      new_group.rate = sig_result.ctx.rate;
    end
    case (new_group.rows)
      ROW_W'(4): new_span = 3'd2;
      ROW_W'(6): new_span = 3'd3;
      ROW_W'(8): new_span = 3'd4;
      default:   new_span = 3'd1;
    endcase
  end

  assign current_group = (write_column == '0) ? new_group : write_group;
  assign in.ready = rst_n && unit.enable && !unit.flush && !half_full[write_half];
  assign accept = in.valid && in.ready;
  assign group_end = (write_column == current_group.columns - 1'b1) || in.symbol_last;

  // Undo the rotation inside the tone
  always_comb begin
    logic [2:0] span;
    logic [1:0] shift;
    span  = (write_column == '0) ? new_span : rotation_span;
    shift = (write_column == '0) ? 2'd0 : rotation;
    for (int row = 0; row < ROWS; row++) begin
      int base;
      int offset;
      base   = row;
      offset = 0;
      case (span)
        3'd2: begin
          base   = row - row % 2;
          offset = row % 2 + 2 - int'(shift);
          if (offset >= 2) offset -= 2;
        end
        3'd3: begin
          base   = row - row % 3;
          offset = row % 3 + 3 - int'(shift);
          if (offset >= 3) offset -= 3;
        end
        3'd4: begin
          base   = row - row % 4;
          offset = row % 4 + 4 - int'(shift);
          if (offset >= 4) offset -= 4;
        end
        default: begin
        end
      endcase
      rotated[row] = in.llr[row];
      for (int source = 0; source < ROWS; source++) begin
        if (base + offset == source) begin
          rotated[row] = in.llr[source];
        end
      end
    end
  end

  // Write tones at stride of the column
  always_ff @(posedge clk) begin
    if (unit.enable && accept) begin
      for (int row = 0; row < ROWS; row++) begin
        block[write_half][row][write_column] <= rotated[row];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_half <= 1'b0;
      write_column <= '0;
      rotation <= '0;
      rotation_span <= 3'd1;
      write_group <= '0;
      half_full[0] <= 1'b0;
      half_full[1] <= 1'b0;
      stream_seen <= 1'b0;
      last_sig_mode <= 1'b0;
      last_tag <= '0;
    end else if (unit.enable) begin
      if (unit.flush) begin
        write_half <= 1'b0;
        write_column <= '0;
        rotation <= '0;
        half_full[0] <= 1'b0;
        half_full[1] <= 1'b0;
        stream_seen <= 1'b0;
      end else begin
        if (accept) begin
          if (write_column == '0) begin
            write_group <= new_group;
            rotation_span <= new_span;
            stream_seen <= 1'b1;
            last_sig_mode <= in.sig_mode;
            last_tag <= in.tag.tag;
          end
          if (group_end) begin
            half_full[write_half] <= 1'b1;
            half_group[write_half] <= current_group;
            half_group[write_half].symbol_last <= in.symbol_last;
            half_group[write_half].columns <= write_column + 1'b1;
            write_half <= !write_half;
            write_column <= '0;
            rotation <= '0;
          end else begin
            write_column <= write_column + 1'b1;
            if (3'(rotation) + 3'd1 == ((write_column == '0) ? new_span : rotation_span)) begin
              rotation <= '0;
            end else begin
              rotation <= rotation + 1'b1;
            end
          end
        end
        if (push && chunk_last && row_last) begin
          half_full[read_half] <= 1'b0;
        end
      end
    end
  end

  // Read a chunk of one row in code order
  always_comb begin
    logic [COLUMN_W-1:0] chunk_start;
    logic [COLUMN_W-1:0] left;
    read_group = half_group[read_half];
    chunk_start = COLUMN_W'(read_chunk) * COLUMN_W'(FILL);
    left = read_group.columns - chunk_start;
    chunk_last = left <= COLUMN_W'(FILL);
    chunk_length = chunk_last ? FILL_W'(left) : FILL_W'(FILL);
    row_last = (read_row == read_group.rows - 1'b1);
    for (int slot = 0; slot < FILL; slot++) begin
      chunk[slot] = '0;
      for (int index = 0; index < CHUNKS; index++) begin
        if (CHUNK_W'(index) == read_chunk && index * FILL + slot < COLUMNS) begin
          chunk[slot] = block[read_half][read_row[$clog2(ROWS)-1:0]][index*FILL+slot];
        end
      end
    end
  end

  // Depuncture from the current phase
  always_comb begin
    logic [2:0] position;
    logic [1:0] keep;
    logic [2:0] period;
    period = pattern_period(beat_rate);
    position = phase;
    need[0] = '0;
    phase_after[0] = phase;
    for (int step = 0; step < STEPS; step++) begin
      keep = pattern_keep(beat_rate, position);
      keep_a[step] = keep[1];
      keep_b[step] = keep[0];
      offset_a[step] = need[step];
      offset_b[step] = need[step] + NEED_W'(keep[1]);
      need[step+1] = need[step] + NEED_W'(keep[1]) + NEED_W'(keep[0]);
      position = (position + 3'd1 == period) ? 3'd0 : position + 3'd1;
      phase_after[step+1] = position;
    end
  end

  // Choose the next beat
  always_comb begin
    full_beat  = FIFO_COUNT_W'(need[STEPS]) <= queue_count;
    beat_steps = '0;
    for (int step = 1; step <= STEPS; step++) begin
      if (FIFO_COUNT_W'(need[step]) <= queue_count) begin
        beat_steps = STEP_COUNT_W'(step);
      end
    end
    load_out = !out_valid || out.ready;
    if (full_beat) begin
      beat_ready = 1'b1;
      beat_symbol_last = draining && (FIFO_COUNT_W'(need[STEPS]) == queue_count);
      beat_steps = STEP_COUNT_W'(STEPS);
    end else begin
      beat_ready = draining && (beat_steps != '0);
      beat_symbol_last = 1'b1;
    end
    pop = '0;
    phase_next = phase;
    for (int step = 1; step <= STEPS; step++) begin
      if (STEP_COUNT_W'(step) == beat_steps) begin
        phase_next = phase_after[step];
        if (load_out && beat_ready) begin
          pop = need[step];
        end
      end
    end
    kept_count = queue_count - FIFO_COUNT_W'(pop);
    push = half_full[read_half] && !draining &&
        ((FIFO_COUNT_W + 1)'(kept_count) + (FIFO_COUNT_W + 1)'(chunk_length) <=
         (FIFO_COUNT_W + 1)'(DEPTH));
    if (push && read_chunk == '0 && read_row == '0 && read_group.stream_start) begin
      kept_count = '0;
    end
    next_count = kept_count + (push ? FIFO_COUNT_W'(chunk_length) : '0);
  end

  // Shift the queue and append the chunk
  always_ff @(posedge clk) begin
    if (unit.enable) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (FIFO_COUNT_W'(entry) < kept_count) begin
          for (int source = entry; source < DEPTH; source++) begin
            if (source - entry == int'(pop)) begin
              queue[entry] <= queue[source];
            end
          end
        end else begin
          for (int slot = 0; slot < FILL; slot++) begin
            if (FIFO_COUNT_W'(entry) == kept_count + FIFO_COUNT_W'(slot)) begin
              queue[entry] <= chunk[slot];
            end
          end
        end
      end
    end
  end

  // Advance the reader
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_half <= 1'b0;
      read_row <= '0;
      read_chunk <= '0;
      draining <= 1'b0;
      queue_count <= '0;
      phase <= '0;
      beat_rate <= RATE_1_2;
      beat_sig_mode <= 1'b0;
      beat_tag <= '0;
    end else if (unit.enable) begin
      if (unit.flush) begin
        read_half <= 1'b0;
        read_row <= '0;
        read_chunk <= '0;
        draining <= 1'b0;
        queue_count <= '0;
        phase <= '0;
      end else begin
        queue_count <= next_count;
        if (load_out && beat_ready) begin
          phase <= phase_next;
          if (beat_symbol_last) begin
            draining <= 1'b0;
          end
        end else if (draining && !full_beat && beat_steps == '0) begin
          draining <= 1'b0;
          queue_count <= '0;
        end
        if (push) begin
          if (read_chunk == '0 && read_row == '0) begin
            beat_rate <= read_group.rate;
            beat_sig_mode <= read_group.sig_mode;
            beat_tag <= read_group.tag;
            if (read_group.stream_start) begin
              phase <= '0;
            end
          end
          if (chunk_last) begin
            read_chunk <= '0;
            if (row_last) begin
              read_row  <= '0;
              read_half <= !read_half;
              draining  <= read_group.symbol_last;
            end else begin
              read_row <= read_row + 1'b1;
            end
          end else begin
            read_chunk <= read_chunk + 1'b1;
          end
        end
      end
    end
  end

  // Read a queue entry by comparison, so that no read passes the end of the queue
  function automatic logic signed [LLR_W-1:0] queue_entry(logic [QUEUE_INDEX_W-1:0] index);
    queue_entry = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (32'(index) == entry) begin
        queue_entry = queue[entry];
      end
    end
  endfunction

  // Register the beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (unit.enable) begin
      if (unit.flush) begin
        out_valid <= 1'b0;
      end else if (load_out) begin
        out_valid <= beat_ready;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && load_out && beat_ready) begin
      for (int step = 0; step < STEPS; step++) begin
        out.llr_a[step] <= (keep_a[step] && STEP_COUNT_W'(step) < beat_steps) ? queue_entry(
            QUEUE_INDEX_W'(offset_a[step])
        ) : '0;
        out.llr_b[step] <= (keep_b[step] && STEP_COUNT_W'(step) < beat_steps) ? queue_entry(
            QUEUE_INDEX_W'(offset_b[step])
        ) : '0;
      end
      out.count <= 3'(beat_steps);
      out.sig_mode <= beat_sig_mode;
      out.symbol_last <= beat_symbol_last;
      out.tag <= beat_tag;
    end
  end

  assign out.valid = rst_n && unit.enable && out_valid;
  assign unit.idle = !half_full[0] && !half_full[1] && (write_column == '0) &&
      (queue_count == '0) && !draining && !out_valid;

endmodule
