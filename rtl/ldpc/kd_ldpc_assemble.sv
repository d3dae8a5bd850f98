// LDPC codeword assembly

module kd_ldpc_assemble
  import kd_pkg::*;
  import kd_ldpc_core_pkg::*;
#(
    parameter int unsigned COLUMNS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // Demapper LLRs
    kd_llr_if.dst in,

    // PPDU context, registered by the handoff at the first beat
    input  logic                             ppdu_open,
    input  logic                             start_allowed,
    output logic                             ppdu_start,
    input  kd_ldpc_len_e                     length,
    input  kd_rate_e                         rate,
    input  logic         [    LDPC_CW_W-1:0] n_cw,
    input  logic         [   LDPC_BIT_W-1:0] shorten_base,
    input  logic         [    LDPC_CW_W-1:0] shorten_extra,
    input  logic         [   LDPC_BIT_W-1:0] puncture_base,
    input  logic         [    LDPC_CW_W-1:0] puncture_extra,
    input  logic         [LDPC_REPEAT_W-1:0] repeat_base,
    input  logic         [    LDPC_CW_W-1:0] repeat_extra,

    // Line port of the filling bank (the bank itself is named by the handoff)
    input  logic                          bank_free,
    output logic                          fill_write,
    output logic        [LDPC_SLOT_W-1:0] fill_group,
    output logic        [LDPC_LINE_W-1:0] fill_line,
    output logic        [ LDPC_Z_MAX-1:0] fill_lanes,
    output logic signed [ LDPC_LLR_W-1:0] fill_data [LDPC_Z_MAX],
    input  logic signed [ LDPC_LLR_W-1:0] fill_read [LDPC_Z_MAX],

    // Finished codewords
    output logic                  codeword_complete,
    output logic                  codeword_final,
    output logic [LDPC_BIT_W-1:0] codeword_bits,
    output logic                  hold_valid
);

  // A beat seals at most three lines and opens a fourth, so four line registers let the port
  // fall behind by three lines before the input stalls
  localparam int unsigned LINES = 4;
  localparam int unsigned SEGMENTS = LINES;
  localparam int unsigned LINE_INDEX_W = $clog2(LINES);
  localparam int unsigned SEALED_W = LINE_INDEX_W + 1;
  localparam int unsigned BEAT_W = $clog2(MAX_BPSCS + 1);
  localparam int unsigned SELECT_W = $clog2(MAX_BPSCS);
  localparam int unsigned CODE_W = 4;
  localparam int unsigned COLUMN_SLOTS = 2 ** LDPC_COLUMN_W;

  typedef enum logic [1:0] {
    RANGE_INFO          = 2'd0,
    RANGE_PARITY        = 2'd1,
    RANGE_REPEAT_INFO   = 2'd2,
    RANGE_REPEAT_PARITY = 2'd3
  } range_e;

  // Place of the next LLR: range, block column, lane and LLRs already taken in the range
  typedef struct packed {
    logic                     done;
    logic                     next;
    range_e                   range;
    logic [LDPC_COLUMN_W-1:0] column;
    logic [LDPC_LANE_W-1:0]   lane;
    logic [LDPC_BIT_W-1:0]    taken;
  } cursor_t;

  // Run of a beat's LLRs that goes into one line
  typedef struct packed {
    logic                     valid;
    logic [BEAT_W-1:0]        offset;
    logic [BEAT_W-1:0]        size;
    logic [LDPC_LANE_W-1:0]   lane;
    logic [LDPC_COLUMN_W-1:0] column;
    logic                     repeated;
    logic                     seals;
    logic                     closing;
  } segment_t;

  // Range lengths of the codeword being placed, and the information bits of the one after it
  typedef struct packed {
    logic                     final_codeword;
    logic [LDPC_BIT_W-1:0]    info;
    logic [LDPC_BIT_W-1:0]    next_info;
    logic [LDPC_BIT_W-1:0]    parity;
    logic [LDPC_REPEAT_W-1:0] repeats;
    logic [LDPC_BIT_W-1:0]    repeat_info;
    logic [LDPC_BIT_W-1:0]    repeat_parity;
  } counts_t;

  // Code sizes
  logic           [  LDPC_LANE_W-1:0] lift;
  logic           [LDPC_COLUMN_W-1:0] info_columns;
  logic           [   LDPC_BIT_W-1:0] info_full;
  logic           [   LDPC_BIT_W-1:0] parity_full;
  logic           [       CODE_W-1:0] code;

  // Beat, negated
  logic           [       BEAT_W-1:0] beat_count;
  logic signed    [   LDPC_LLR_W-1:0] beat_llr        [   MAX_BPSCS];

  // Placement side
  cursor_t                            cursor;
  logic           [    LDPC_CW_W-1:0] place_index;
  counts_t                            counts;
  cursor_t                            chain_start;
  cursor_t                            chain           [  SEGMENTS+1];
  logic           [       BEAT_W-1:0] chain_used      [  SEGMENTS+1];
  segment_t                           segment         [    SEGMENTS];
  logic           [     SEALED_W-1:0] seal_count;
  cursor_t                            cursor_ahead;
  logic           [    LDPC_CW_W-1:0] index_ahead;
  logic           [     SEALED_W-1:0] seal_ahead;
  logic           [     SEALED_W-1:0] seal_most;
  logic                               tail_open;
  logic                               any_segment;
  logic                               room;
  logic                               bypass;
  logic                               place;
  logic                               accept;

  // Beat LLRs in lane order for each segment, and the lanes each segment covers
  logic signed    [   LDPC_LLR_W-1:0] rotated         [    SEGMENTS] [ MAX_BPSCS];
  logic           [   LDPC_Z_MAX-1:0] segment_lanes   [    SEGMENTS];

  // Line registers
  logic signed    [   LDPC_LLR_W-1:0] line_data       [       LINES] [LDPC_Z_MAX];
  logic           [LDPC_COLUMN_W-1:0] line_column     [       LINES];
  logic           [  LDPC_LANE_W-1:0] line_last       [       LINES];
  logic                               line_repeated   [       LINES];
  logic                               line_closing    [       LINES];
  logic           [ LINE_INDEX_W-1:0] head;
  logic           [ LINE_INDEX_W-1:0] tail;
  logic           [     SEALED_W-1:0] sealed;
  logic                               gathering;

  // Write side
  logic           [    LDPC_CW_W-1:0] write_index;
  logic                               write_finished;
  logic           [   LDPC_BIT_W-1:0] write_shorten;
  logic           [   LDPC_BIT_W-1:0] write_puncture;
  logic                               writable;
  logic                               head_ready;
  logic                               write_line;
  logic                               write_constant;
  logic                               constant_valid;
  logic           [LDPC_COLUMN_W-1:0] constant_column;
  logic           [  LDPC_LANE_W-1:0] constant_first;
  logic signed    [   LDPC_LLR_W-1:0] constant_value;
  logic                               constants_done;
  logic           [LDPC_COLUMN_W-1:0] write_column;
  logic           [  LDPC_LANE_W-1:0] write_first;
  logic           [  LDPC_LANE_W-1:0] write_last;
  logic                               write_repeat;
  logic signed    [   LDPC_LLR_W-1:0] write_value     [  LDPC_Z_MAX];
  kd_ldpc_place_t                     place_row       [COLUMN_SLOTS];
  kd_ldpc_place_t                     write_place;

  // Information bits of a full codeword
  function automatic logic [LDPC_BIT_W-1:0] full_info_bits(kd_ldpc_len_e code_length,
                                                           kd_rate_e code_rate);
    logic [LDPC_BIT_W-1:0] table_648 [4];
    logic [LDPC_BIT_W-1:0] table_1296[4];
    logic [LDPC_BIT_W-1:0] table_1944[4];
    table_648  = '{11'd324, 11'd432, 11'd486, 11'd540};
    table_1296 = '{11'd648, 11'd864, 11'd972, 11'd1080};
    table_1944 = '{11'd972, 11'd1296, 11'd1458, 11'd1620};
    case (code_length)
      LDPC_648:  return table_648[code_rate];
      LDPC_1296: return table_1296[code_rate];
      default:   return table_1944[code_rate];
    endcase
  endfunction

  function automatic logic [LDPC_BIT_W-1:0] full_length(kd_ldpc_len_e code_length);
    case (code_length)
      LDPC_648:  return 11'd648;
      LDPC_1296: return 11'd1296;
      default:   return 11'd1944;
    endcase
  endfunction

  // Size the code
  always_comb begin
    lift = LDPC_LANE_W'(ldpc_z(length));
    info_columns = LDPC_COLUMN_W'(ldpc_info_columns(rate));
    info_full = full_info_bits(length, rate);
    parity_full = full_length(length) - info_full;
    code = {length, rate};
  end

  // Count the ranges of codeword index
  function automatic counts_t count_ranges(input logic [LDPC_CW_W-1:0] index);
    counts_t ranges;
    ranges.final_codeword = index == n_cw - 1'b1;
    ranges.info = info_full - shorten_base - LDPC_BIT_W'(index < shorten_extra);
    ranges.parity = parity_full - puncture_base - LDPC_BIT_W'(index < puncture_extra);
    ranges.repeats = repeat_base + LDPC_REPEAT_W'(index < repeat_extra);
    if (ranges.repeats > LDPC_REPEAT_W'(ranges.info)) begin
      ranges.repeat_info   = ranges.info;
      ranges.repeat_parity = LDPC_BIT_W'(ranges.repeats - LDPC_REPEAT_W'(ranges.info));
    end else begin
      ranges.repeat_info   = LDPC_BIT_W'(ranges.repeats);
      ranges.repeat_parity = '0;
    end
    ranges.next_info = info_full - shorten_base - LDPC_BIT_W'((index + 1'b1) < shorten_extra);
    return ranges;
  endfunction

  // Count the ranges of the codeword being placed
  always_comb begin
    counts = count_ranges(place_index);
  end

  // Cut one run from the cursor, ending where its line, its range or the beat ends
  function automatic void cut(input cursor_t start, input counts_t ranges, input logic open,
                              input logic [BEAT_W-1:0] offset, input logic [BEAT_W-1:0] beat_left,
                              output segment_t run, output cursor_t after);
    logic [LDPC_BIT_W-1:0] range_length;
    logic [LDPC_BIT_W-1:0] range_left;
    logic [LDPC_BIT_W-1:0] line_left;
    logic [LDPC_BIT_W-1:0] size;
    logic line_end;
    logic range_end;
    logic codeword_end;

    // The first beat of a PPDU comes before its context, and ends neither a line nor a range
    case (start.range)
      RANGE_INFO:        range_length = start.next ? ranges.next_info : ranges.info;
      RANGE_PARITY:      range_length = ranges.parity;
      RANGE_REPEAT_INFO: range_length = ranges.repeat_info;
      default:           range_length = ranges.repeat_parity;
    endcase
    range_left = open ? range_length - start.taken : '1;
    line_left = open ? LDPC_BIT_W'(lift - start.lane) : '1;
    size = LDPC_BIT_W'(beat_left);
    if (line_left < size) begin
      size = line_left;
    end
    if (range_left < size) begin
      size = range_left;
    end
    line_end = size == line_left;
    range_end = size == range_left;

    // Step to the next range, or to the next codeword after the last range
    after = start;
    codeword_end = 1'b0;
    if (range_end) begin
      after.taken  = '0;
      after.lane   = '0;
      after.column = '0;
      case (start.range)
        RANGE_INFO: begin
          after.range  = RANGE_PARITY;
          after.column = info_columns;
        end
        RANGE_PARITY: begin
          after.range  = RANGE_REPEAT_INFO;
          codeword_end = ranges.repeats == '0;
        end
        RANGE_REPEAT_INFO: begin
          after.range  = RANGE_REPEAT_PARITY;
          after.column = info_columns;
          codeword_end = ranges.repeat_parity == '0;
        end
        default: codeword_end = 1'b1;
      endcase
      if (codeword_end) begin
        after.range  = RANGE_INFO;
        after.column = '0;
        after.done   = ranges.final_codeword;
        after.next   = !ranges.final_codeword;
      end
    end else if (line_end) begin
      after.taken  = start.taken + size;
      after.lane   = '0;
      after.column = start.column + 1'b1;
    end else begin
      after.taken = start.taken + size;
      after.lane  = start.lane + LDPC_LANE_W'(size);
    end

    run.valid = !start.done && beat_left != '0;
    run.offset = offset;
    run.size = run.valid ? BEAT_W'(size) : '0;
    run.lane = start.lane;
    run.column = start.column;
    run.repeated = start.range == RANGE_REPEAT_INFO || start.range == RANGE_REPEAT_PARITY;
    run.seals = run.valid && (line_end || range_end);
    run.closing = run.valid && codeword_end;
    if (!run.valid) begin
      after = start;
    end
  endfunction

  // Negate the beat
  always_comb begin
    beat_count = (in.count > BEAT_W'(MAX_BPSCS)) ? BEAT_W'(MAX_BPSCS) : BEAT_W'(in.count);
    for (int position = 0; position < MAX_BPSCS; position++) begin
      beat_llr[position] = -LDPC_LLR_W'(in.llr[position]);
    end
  end

  // Cut the beat into runs
  always_comb begin
    chain_start = ppdu_open ? cursor : '0;
    chain[0] = chain_start;
    chain_used[0] = '0;
    for (int index = 0; index < SEGMENTS; index++) begin
      cut(chain[index], counts, ppdu_open, chain_used[index], beat_count - chain_used[index],
          segment[index], chain[index+1]);
      chain_used[index+1] = chain_used[index] + segment[index].size;
    end
  end

  // Find the cursor and codeword index of the next cycle
  always_comb begin
    cursor_ahead = cursor;
    index_ahead  = place_index;
    if (flush) begin
      cursor_ahead = '0;
      index_ahead  = '0;
    end else if (place) begin
      cursor_ahead = chain[SEGMENTS];
      cursor_ahead.next = 1'b0;
      if (ppdu_start) begin
        index_ahead = '0;
      end else if (chain[SEGMENTS].next) begin
        index_ahead = place_index + 1'b1;
      end
    end
  end

  // Count the lines that a beat of MAX_BPSCS LLRs would seal at the next cursor, one cycle
  // ahead, because in.ready is timed from the block's ports and the four cuts do not fit there.
  // The count is used only while a line is sealed, which is never so in the cycle after the
  // first beat, when the context of the PPDU is not yet taken.
  always_comb begin
    counts_t ranges_ahead;
    cursor_t most;
    logic [BEAT_W-1:0] used;
    ranges_ahead = count_ranges(index_ahead);
    most = cursor_ahead;
    used = '0;
    seal_most = '0;
    for (int index = 0; index < SEGMENTS; index++) begin
      // Only the seals and the size of these runs are used
      // verilator lint_off UNUSEDSIGNAL
      segment_t run;
      // verilator lint_on UNUSEDSIGNAL
      cursor_t  after;
      cut(most, ranges_ahead, 1'b1, used, BEAT_W'(MAX_BPSCS) - used, run, after);
      seal_most += SEALED_W'(run.seals);
      used += run.size;
      most = after;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seal_ahead <= '0;
    end else if (enable) begin
      seal_ahead <= seal_most;
    end
  end

  // Count the lines the beat seals
  always_comb begin
    seal_count  = '0;
    tail_open   = 1'b0;
    any_segment = 1'b0;
    for (int index = 0; index < SEGMENTS; index++) begin
      seal_count += SEALED_W'(segment[index].seals);
      tail_open |= segment[index].valid && !segment[index].seals;
      any_segment |= segment[index].valid;
    end
  end

  // Write the oldest sealed line, or a first run that seals its line when none is waiting,
  // or a constant line in a cycle those leave
  always_comb begin
    tail = head + LINE_INDEX_W'(sealed);
    writable = enable && !flush && ppdu_open && bank_free && !write_finished;
    head_ready = sealed != '0 && (!line_closing[head] || constants_done);
    write_line = writable && head_ready;
    // Take the first run without in.ready, which always holds while no sealed line waits, so
    // the line port does not wait on the seal count of a full beat
    bypass = writable && sealed == '0 && rst_n && in.valid && !cursor.done && segment[0].seals &&
        (!segment[0].closing || constants_done);
    write_constant = writable && !head_ready && !bypass && constant_valid;
    codeword_complete = (write_line && line_closing[head]) || (bypass && segment[0].closing);
  end

  // Take a beat when the line registers can hold every line that a full beat would seal
  always_comb begin
    room = sealed == '0 || sealed - SEALED_W'(write_line) + seal_ahead <= SEALED_W'(LINES - 1);
    if (!rst_n || !enable || flush) begin
      in.ready = 1'b0;
    end else if (ppdu_open) begin
      in.ready = !cursor.done && room;
    end else begin
      in.ready = start_allowed;
    end
  end

  assign accept = in.valid && in.ready;
  assign place = enable && !flush && accept;
  assign ppdu_start = accept && !ppdu_open;
  assign hold_valid = sealed != '0 || gathering;

  // Line up the beat's LLRs with the lanes of each segment
  always_comb begin
    for (int index = 0; index < SEGMENTS; index++) begin
      logic [LDPC_LANE_W-1:0] first;
      first = (index == 0) ? segment[index].lane : '0;
      // Take the index unsigned, because a signed narrow index above 3 reads as negative
      for (int position = 0; position < MAX_BPSCS; position++) begin
        rotated[index][position] = beat_llr[unsigned'(SELECT_W'(position +
                                                      int'(segment[index].offset) - int'(first)))];
      end
      for (int lane = 0; lane < LDPC_Z_MAX; lane++) begin
        segment_lanes[index][lane] = segment[index].valid &&
            (index == 0 || lane < MAX_BPSCS) &&
            (LDPC_LANE_W'(lane) - first) < LDPC_LANE_W'(segment[index].size);
      end
    end
  end

  // Advance the cursor and the codeword being placed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cursor <= '0;
      place_index <= '0;
    end else if (enable) begin
      cursor <= cursor_ahead;
      place_index <= index_ahead;
    end
  end

  // Take each segment into its line register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < LINES; entry++) begin
        line_column[entry] <= '0;
        line_last[entry] <= '0;
        line_repeated[entry] <= 1'b0;
        line_closing[entry] <= 1'b0;
      end
    end else if (enable && place) begin
      for (int entry = 0; entry < LINES; entry++) begin
        logic [LINE_INDEX_W-1:0] index;
        index = LINE_INDEX_W'(entry) - tail;
        if (segment[index].valid) begin
          line_column[entry] <= segment[index].column;
          line_last[entry] <= segment[index].lane + LDPC_LANE_W'(segment[index].size) - 1'b1;
          line_repeated[entry] <= segment[index].repeated;
          line_closing[entry] <= segment[index].closing;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && place) begin
      for (int entry = 0; entry < LINES; entry++) begin
        logic [LINE_INDEX_W-1:0] index;
        index = LINE_INDEX_W'(entry) - tail;
        for (int lane = 0; lane < LDPC_Z_MAX; lane++) begin
          if (lane < MAX_BPSCS) begin
            if (segment_lanes[index][lane]) begin
              line_data[entry][lane] <= rotated[index][lane];
            end
          end else if (index == '0 && segment_lanes[0][lane]) begin
            line_data[entry][lane] <= rotated[0][lane%MAX_BPSCS];
          end
        end
      end
    end
  end

  // Keep the order of the line registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      sealed <= '0;
      gathering <= 1'b0;
    end else if (enable) begin
      if (flush) begin
        head <= '0;
        sealed <= '0;
        gathering <= 1'b0;
      end else begin
        head   <= head + LINE_INDEX_W'(write_line || bypass);
        sealed <= sealed - SEALED_W'(write_line || bypass) + (place ? seal_count : '0);
        if (place && any_segment) begin
          gathering <= tail_open;
        end
      end
    end
  end

  // Count the codewords written
  always_comb begin
    write_shorten  = shorten_base + LDPC_BIT_W'(write_index < shorten_extra);
    write_puncture = puncture_base + LDPC_BIT_W'(write_index < puncture_extra);
    codeword_final = write_index == n_cw - 1'b1;
    codeword_bits  = info_full - write_shorten;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      write_finished <= 1'b0;
    end else if (enable) begin
      if (flush || ppdu_start) begin
        write_index <= '0;
        write_finished <= 1'b0;
      end else if (codeword_complete) begin
        write_index <= write_index + 1'b1;
        write_finished <= codeword_final;
      end
    end
  end

  kd_ldpc_assemble_constant u_constant (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .flush(flush),
      .restart(ppdu_start || codeword_complete),
      .lift(lift),
      .info_columns(info_columns),
      .shorten_count(write_shorten),
      .puncture_count(write_puncture),
      .advance(write_constant),
      .line_valid(constant_valid),
      .line_column(constant_column),
      .line_first(constant_first),
      .line_value(constant_value),
      .lines_done(constants_done)
  );

  // Name the line and lanes of the write
  always_comb begin
    if (write_line) begin
      write_column = line_column[head];
      write_first  = '0;
      write_last   = line_last[head];
      write_repeat = line_repeated[head];
    end else if (bypass) begin
      write_column = segment[0].column;
      write_first  = '0;
      write_last   = segment[0].lane + LDPC_LANE_W'(segment[0].size) - 1'b1;
      write_repeat = segment[0].repeated;
    end else begin
      write_column = constant_column;
      write_first  = constant_first;
      write_last   = lift - 1'b1;
      write_repeat = 1'b0;
    end
    fill_write = write_line || bypass || write_constant;
    for (int lane = 0; lane < LDPC_Z_MAX; lane++) begin
      fill_lanes[lane] = LDPC_LANE_W'(lane) >= write_first && LDPC_LANE_W'(lane) <= write_last;
    end
  end

  // Pad the code's places to every column index, so that no read passes the table's end
  always_comb begin
    place_row = '{default: '0};
    for (int column = 0; column < LDPC_BLOCK_COLUMNS; column++) begin
      if (COLUMNS == 4) begin
        place_row[column] = kd_ldpc_rom_pkg::LDPC_PLACE_4[code][column];
      end else begin
        place_row[column] = kd_ldpc_rom_pkg::LDPC_PLACE_2[code][column];
      end
    end
  end

  assign write_place = place_row[write_column];

  assign fill_group  = write_place.group;
  assign fill_line   = write_place.line;

  // Merge a first run into its line when the port takes it in the same cycle
  always_comb begin
    for (int lane = 0; lane < LDPC_Z_MAX; lane++) begin
      if (bypass && segment_lanes[0][lane]) begin
        write_value[lane] = rotated[0][lane%MAX_BPSCS];
      end else begin
        write_value[lane] = line_data[head][lane];
      end
    end
  end

  // Add a repeated line to the line it repeats
  always_comb begin
    for (int lane = 0; lane < LDPC_Z_MAX; lane++) begin
      if (!write_line && !bypass) begin
        fill_data[lane] = constant_value;
      end else if (write_repeat) begin
        fill_data[lane] = kd_ldpc_saturate((LDPC_LLR_W + 1)'(fill_read[lane]) +
                                           (LDPC_LLR_W + 1)'(write_value[lane]));
      end else begin
        fill_data[lane] = write_value[lane];
      end
    end
  end

endmodule
