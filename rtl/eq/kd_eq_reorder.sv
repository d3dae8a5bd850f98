// Column-order readout and phase correction

module kd_eq_reorder
  import kd_pkg::*;
#(
    parameter  int unsigned FFT_LOG2_MAX  = 8,
    parameter  int unsigned DATA_PILOTS   = 8,
    parameter  int unsigned PHASE_ACC_W   = 24,
    parameter  int unsigned NOISE_SCALE_W = 32,
    localparam int unsigned TONE_WORD_W   = 2 * EQ_W + CSI_W
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // Symbol request
    input  logic                            start,
    input  logic                            start_bank,
    input  logic                            start_sig,
    input  logic                            start_quarter,
    input  logic        [              3:0] start_size_log2,
    input  logic signed [  PHASE_ACC_W-1:0] start_phase,
    input  logic signed [  PHASE_ACC_W-1:0] start_slope,
    input  logic        [              8:0] start_pilot_used [DATA_PILOTS],
    input  logic        [              3:0] start_pilot_count,
    input  kd_mod_e                         start_modulation,
    input  logic                            start_ldpc,
    input  logic        [NOISE_SCALE_W-1:0] start_scale,
    input  logic                            start_scale_known,
    input  kd_sym_tag_t                     start_tag,
    input  logic                            scale_load,
    input  logic        [NOISE_SCALE_W-1:0] scale_value,
    output logic                            busy,
    output logic                            reading_bank,

    // Tone buffer read side
    output logic                    buffer_read,
    output logic [FFT_LOG2_MAX-1:0] buffer_address,
    input  logic [ TONE_WORD_W-1:0] buffer_data,

    kd_eq_if.src out
);

  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned ROTATE_STAGES = 16;
  localparam int unsigned ROTATE_ITERATIONS = 8;
  localparam int unsigned ROTATE_LATENCY =
      (ROTATE_STAGES + ROTATE_ITERATIONS - 1) / ROTATE_ITERATIONS + 2;
  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned CREDIT_LIMIT = FIFO_DEPTH - 2;
  localparam int unsigned CSI_LINEAR_W = CSI_W;
  localparam int unsigned COMBINE_W = EQ_W + CSI_LINEAR_W + 3;
  localparam int unsigned TOTAL_W = CSI_LINEAR_W + 2;
  localparam int unsigned RECIP_LATENCY = 5;
  localparam int unsigned MANTISSA_W = 16;
  localparam int unsigned MANTISSA_FRACTION = MANTISSA_W - 1;
  localparam int unsigned TOTAL_EXP_W = $clog2(TOTAL_W);
  localparam int unsigned NORMALIZED_W = COMBINE_W + MANTISSA_W + 1;
  localparam int unsigned BEAT_W = 2 * EQ_W + CSI_W + 3 + 1 + 1 + $bits(kd_sym_tag_t);
  localparam int unsigned CSI_MANTISSA_W = 12;
  localparam int unsigned CSI_EXPONENT_W = CSI_W - CSI_MANTISSA_W;
  localparam int unsigned NOISE_FRACTION_W = NOISE_SCALE_W - 8;
  localparam int unsigned WEIGHT_PRODUCT_W = CSI_MANTISSA_W + NOISE_SCALE_W + (1 << CSI_EXPONENT_W);
  localparam int unsigned USED_W = 9;
  localparam int unsigned SKIP_W = $clog2(DATA_PILOTS + 1);

  // Data tones of one SIG subchannel
  function automatic logic signed [SUBCARRIER_W-1:0] sig_tone(logic [5:0] index);
    logic signed [SUBCARRIER_W-1:0] value;
    value = SUBCARRIER_W'(index) - SUBCARRIER_W'(26);
    if (index >= 6'd5) value = value + 1;
    if (index >= 6'd18) value = value + 1;
    if (index >= 6'd24) value = value + 1;
    if (index >= 6'd30) value = value + 1;
    if (index >= 6'd43) value = value + 1;
    return value;
  endfunction

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_DRAIN
  } state_e;

  state_e                           state;

  // Held symbol parameters
  logic                             bank;
  logic                             sig;
  logic                             quarter;
  logic        [               3:0] size_log2;
  logic signed [   PHASE_ACC_W-1:0] phase0;
  logic signed [   PHASE_ACC_W-1:0] slope;
  logic        [        USED_W-1:0] pilot_threshold [   DATA_PILOTS];
  logic        [   DATA_PILOTS-1:0] pilot_active;
  kd_mod_e                          modulation;
  logic        [ NOISE_SCALE_W-1:0] scale;
  kd_sym_tag_t                      tag;
  logic        [               7:0] rows;
  logic        [               7:0] columns;
  logic        [               1:0] copies_log2;

  // Column-order counters
  logic        [               7:0] row;
  logic        [               7:0] column;
  logic        [               7:0] tone;
  logic        [               1:0] copy;
  logic                             issue;
  logic                             issue_last_copy;
  logic                             issue_last;

  logic signed [  SUBCARRIER_W-1:0] subcarrier;
  logic        [        SKIP_W-1:0] skipped;
  logic        [        USED_W-1:0] used_index;
  logic signed [   PHASE_ACC_W-1:0] correction;

  // Flow control
  logic        [  FIFO_COUNT_W-1:0] fifo_count;
  logic        [  FIFO_COUNT_W-1:0] in_flight;
  logic                             fifo_push;
  logic                             fifo_full;
  logic                             fifo_empty;
  logic        [        BEAT_W-1:0] fifo_push_data;
  logic        [        BEAT_W-1:0] fifo_pop_data;

  // Pipeline registers
  logic                             read_q;
  logic                             last_copy_q;
  logic                             last_q;
  logic        [       ANGLE_W-1:0] angle_q;
  logic                             track_valid;
  logic        [ROTATE_LATENCY-1:0] track_last_copy;
  logic        [ROTATE_LATENCY-1:0] track_last;
  logic        [         CSI_W-1:0] track_csi       [ROTATE_LATENCY];
  logic                             rotate_valid;
  logic signed [          EQ_W-1:0] rotate_re;
  logic signed [          EQ_W-1:0] rotate_im;

  logic        [       TOTAL_W-1:0] csi_total;
  logic signed [     COMBINE_W-1:0] combine_re;
  logic signed [     COMBINE_W-1:0] combine_im;

  // Track the symbol in hand
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= ST_IDLE;
    end else if (enable) begin
      case (state)
        ST_IDLE: if (start) state <= ST_RUN;
        ST_RUN:  if (issue && issue_last) state <= ST_DRAIN;
        default: if (!read_q && !track_valid) state <= ST_IDLE;
      endcase
    end
  end

  assign busy = (state != ST_IDLE);
  assign reading_bank = bank;

  // Rank each pilot among those of the symbol, whatever their order in the pattern. A data tone
  // lies above the pilot of rank r at used index u once the tone index reaches u - r.
  logic [USED_W-1:0] start_threshold[DATA_PILOTS];
  logic [DATA_PILOTS-1:0] start_active;

  always_comb begin
    for (int pilot = 0; pilot < DATA_PILOTS; pilot++) begin
      logic [SKIP_W-1:0] rank;
      rank = '0;
      for (int other = 0; other < DATA_PILOTS; other++) begin
        if (4'(other) < start_pilot_count &&
            (start_pilot_used[other] < start_pilot_used[pilot] ||
             (start_pilot_used[other] == start_pilot_used[pilot] && other < pilot))) begin
          rank = rank + 1'b1;
        end
      end
      start_active[pilot] = 4'(pilot) < start_pilot_count;
      start_threshold[pilot] = start_pilot_used[pilot] - USED_W'(rank);
    end
  end

  always_ff @(posedge clk) begin
    if (enable && start && state == ST_IDLE) begin
      bank <= start_bank;
      sig <= start_sig;
      quarter <= start_quarter;
      size_log2 <= start_size_log2;
      phase0 <= start_phase;
      slope <= start_slope;
      pilot_threshold <= start_threshold;
      pilot_active <= start_active;
      modulation <= start_modulation;
      tag <= start_tag;
      // The LDPC tone mapper at 1 MHz (D_TM 8) differs from the interleaver's column order,
      // which at the other widths it equals
      if (start_ldpc && start_size_log2 == 4'd5) begin
        copies_log2 <= 2'd0;
        rows <= 8'd8;
        columns <= 8'd3;
      end else if (start_sig && start_size_log2 != 4'd5) begin
        rows <= 8'd3;
        columns <= 8'd16;
        copies_log2 <= (start_size_log2 == 4'd6) ? 2'd0 : (start_size_log2 == 4'd7) ? 2'd1 : 2'd2;
      end else begin
        copies_log2 <= 2'd0;
        rows <= 8'(tones_per_column(
            start_size_log2 == 4'd5 ? BW_1MHZ : start_size_log2 == 4'd6 ? BW_2MHZ :
            start_size_log2 == 4'd7 ? BW_4MHZ : BW_8MHZ
        ));
        columns <= 8'(n_columns(
            start_size_log2 == 4'd5 ? BW_1MHZ : start_size_log2 == 4'd6 ? BW_2MHZ :
            start_size_log2 == 4'd7 ? BW_4MHZ : BW_8MHZ
        ));
      end
    end
  end

  // Take the scale at the start or when the noise step delivers it
  always_ff @(posedge clk) begin
    if (enable && scale_load) begin
      scale <= scale_value;
    end else if (enable && start && state == ST_IDLE) begin
      scale <= start_scale;
    end
  end

  // Hold the reads of a data symbol until its scale is in, because every beat carries it
  logic scale_known;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scale_known <= 1'b0;
    end else if (enable && scale_load) begin
      scale_known <= 1'b1;
    end else if (enable && start && state == ST_IDLE) begin
      scale_known <= start_scale_known;
    end
  end

  // Issue one read per cycle while the output has room
  assign issue = (state == ST_RUN) && (scale_known || scale_load) && !fifo_full &&
      (fifo_count + in_flight < FIFO_COUNT_W'(CREDIT_LIMIT));
  assign issue_last_copy = (copy == 2'((1 << copies_log2) - 1));
  assign issue_last = issue_last_copy && (row == rows - 1'b1) && (column == columns - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      row <= '0;
      column <= '0;
      tone <= '0;
      copy <= '0;
    end else if (enable) begin
      if (state == ST_IDLE) begin
        row <= '0;
        column <= '0;
        tone <= '0;
        copy <= '0;
      end else if (issue) begin
        copy <= copy + 1'b1;
        if (issue_last_copy) begin
          copy <= '0;
          if (column == columns - 1'b1) begin
            column <= '0;
            row <= row + 1'b1;
            tone <= row + 1'b1;
          end else begin
            column <= column + 1'b1;
            tone   <= tone + rows;
          end
        end
      end
    end
  end

  // Skip every pilot whose threshold the data tone has reached
  always_comb begin
    skipped = '0;
    for (int pilot = 0; pilot < DATA_PILOTS; pilot++) begin
      if (pilot_active[pilot] && pilot_threshold[pilot] <= USED_W'(tone)) begin
        skipped = skipped + 1'b1;
      end
    end
    used_index = USED_W'(tone) + USED_W'(skipped);
  end

  // Map the tone to its subcarrier. A 1 MHz SIG symbol has the tone plan of the data.
  always_comb begin
    if (sig && size_log2 != 4'd5) begin
      case (size_log2)
        4'd7: subcarrier = sig_tone(6'(tone)) + (copy[0] ? 9'sd32 : -9'sd32);
        4'd8: begin
          case (copy)
            2'd0: subcarrier = sig_tone(6'(tone)) - 9'sd96;
            2'd1: subcarrier = sig_tone(6'(tone)) - 9'sd32;
            2'd2: subcarrier = sig_tone(6'(tone)) + 9'sd32;
            default: subcarrier = sig_tone(6'(tone)) + 9'sd96;
          endcase
        end
        default: subcarrier = sig_tone(6'(tone));
      endcase
    end else begin
      case (size_log2)
        4'd5:
        subcarrier = (used_index < 9'd13) ? $signed(used_index) - 9'sd13 :
            $signed(used_index) - 9'sd12;
        4'd6:
        subcarrier = (used_index < 9'd28) ? $signed(used_index) - 9'sd28 :
            $signed(used_index) - 9'sd27;
        4'd7:
        subcarrier = (used_index < 9'd57) ? $signed(used_index) - 9'sd58 :
            $signed(used_index) - 9'sd55;
        default:
        subcarrier = (used_index < 9'd121) ? $signed(used_index) - 9'sd122 :
            $signed(used_index) - 9'sd119;
      endcase
    end
  end

  // Phase to remove, plus a quarter turn for QBPSK
  assign correction = phase0 + PHASE_ACC_W'(slope * PHASE_ACC_W'(subcarrier)) +
      (quarter ? PHASE_ACC_W'(1 << (PHASE_ACC_W - 2)) : '0);

  assign buffer_read = enable && issue;
  assign buffer_address = FFT_LOG2_MAX'(subcarrier) & FFT_LOG2_MAX'((1 << size_log2) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_q <= 1'b0;
    end else if (enable) begin
      read_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && issue) begin
      last_copy_q <= issue_last_copy;
      last_q <= issue_last;
      angle_q <= ANGLE_W'(-(correction >>> (PHASE_ACC_W - ANGLE_W)));
    end
  end

  // Rotate by the fitted phase
  kd_cordic_rotate #(
      .W(EQ_W),
      .ANGLE_W(ANGLE_W),
      .STAGES(ROTATE_STAGES),
      .ITERATIONS(ROTATE_ITERATIONS)
  ) u_rotate (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .enable(enable),
      .in_valid(read_q),
      .x(buffer_data[CSI_W+:EQ_W]),
      .y(buffer_data[CSI_W+EQ_W+:EQ_W]),
      .angle(angle_q),
      .out_valid(rotate_valid),
      .x_out(rotate_re),
      .y_out(rotate_im)
  );

  // Scale the full-range CSI by the noise of the symbol, so that a small scale is not lost against
  // the saturation of the CSI. The product is rounded to Q10.6 and saturated.
  function automatic logic [CSI_W-1:0] tone_weight(logic [CSI_W-1:0] code,
                                                   logic [NOISE_SCALE_W-1:0] noise_scale);
    logic [WEIGHT_PRODUCT_W-1:0] product;
    product = (WEIGHT_PRODUCT_W'(code[CSI_MANTISSA_W-1:0]) * WEIGHT_PRODUCT_W'(noise_scale)) <<
        code[CSI_W-1-:CSI_EXPONENT_W];
    product = (product + WEIGHT_PRODUCT_W'(1 << (NOISE_FRACTION_W - 1))) >> NOISE_FRACTION_W;
    return (product > WEIGHT_PRODUCT_W'({CSI_W{1'b1}})) ? '1 : CSI_W'(product);
  endfunction

  // Beats past the read, in the rotation or the normalization
  assign track_valid = (in_flight != FIFO_COUNT_W'(read_q));

  always_ff @(posedge clk) begin
    if (enable) begin
      track_last_copy <= {track_last_copy[ROTATE_LATENCY-2:0], last_copy_q};
      track_last <= {track_last[ROTATE_LATENCY-2:0], last_q};
      track_csi[0] <= tone_weight(buffer_data[CSI_W-1:0], scale);
      for (int stage = 1; stage < ROTATE_LATENCY; stage++) begin
        track_csi[stage] <= track_csi[stage-1];
      end
    end
  end

  // Combine SIG copies weighted by their CSI
  logic                           copy_first;
  logic        [CSI_LINEAR_W-1:0] copy_csi;
  logic        [     TOTAL_W-1:0] next_total;
  logic signed [   COMBINE_W-1:0] next_re;
  logic signed [   COMBINE_W-1:0] next_im;
  logic                           combine_push;
  logic                           single;
  logic        [       CSI_W-1:0] total_csi;

  assign copy_csi = track_csi[ROTATE_LATENCY-1];

  always_comb begin
    next_total = (copy_first ? '0 : csi_total) + TOTAL_W'(copy_csi);
    next_re = (copy_first ? '0 : combine_re) +
        COMBINE_W'(COMBINE_W'(rotate_re) * $signed({1'b0, copy_csi}));
    next_im = (copy_first ? '0 : combine_im) +
        COMBINE_W'(COMBINE_W'(rotate_im) * $signed({1'b0, copy_csi}));
  end

  assign single = (copies_log2 == 2'd0);
  assign combine_push = enable && rotate_valid && track_last_copy[ROTATE_LATENCY-1] && !single;
  assign total_csi = (next_total > TOTAL_W'({CSI_W{1'b1}})) ? '1 : CSI_W'(next_total);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      copy_first <= 1'b1;
    end else if (enable && rotate_valid) begin
      copy_first <= track_last_copy[ROTATE_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    if (enable && rotate_valid) begin
      csi_total  <= next_total;
      combine_re <= next_re;
      combine_im <= next_im;
    end
  end

  // Divide the weighted sum by the total CSI
  logic                           recip_valid;
  logic        [  MANTISSA_W-1:0] recip_mantissa;
  logic        [ TOTAL_EXP_W-1:0] recip_exponent;
  logic                           normalize_last  [RECIP_LATENCY];
  logic signed [   COMBINE_W-1:0] normalize_re    [RECIP_LATENCY];
  logic signed [   COMBINE_W-1:0] normalize_im    [RECIP_LATENCY];
  logic        [       CSI_W-1:0] normalize_csi   [RECIP_LATENCY];
  logic        [       CSI_W-1:0] beat_csi;
  logic                           beat_last;
  logic signed [NORMALIZED_W-1:0] product_re;
  logic signed [NORMALIZED_W-1:0] product_im;
  logic        [             5:0] normalize_shift;
  logic signed [NORMALIZED_W-1:0] normalize_half;
  logic signed [        EQ_W-1:0] beat_re;
  logic signed [        EQ_W-1:0] beat_im;
  logic                           beat_valid;

  kd_recip #(
      .IN_W  (TOTAL_W),
      .MANT_W(MANTISSA_W)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .enable(enable),
      .in_valid(combine_push),
      .value(next_total),
      .out_valid(recip_valid),
      .mantissa(recip_mantissa),
      .exponent(recip_exponent)
  );

  // Carry the weighted sum beside the reciprocal
  always_ff @(posedge clk) begin
    if (enable) begin
      normalize_last[0] <= track_last[ROTATE_LATENCY-1];
      normalize_re[0]   <= next_re;
      normalize_im[0]   <= next_im;
      normalize_csi[0]  <= total_csi;
      for (int stage = 1; stage < RECIP_LATENCY; stage++) begin
        normalize_last[stage] <= normalize_last[stage-1];
        normalize_re[stage]   <= normalize_re[stage-1];
        normalize_im[stage]   <= normalize_im[stage-1];
        normalize_csi[stage]  <= normalize_csi[stage-1];
      end
    end
  end

  assign normalize_shift = 6'(MANTISSA_FRACTION) + 6'(recip_exponent);
  assign normalize_half = NORMALIZED_W'(1) <<< (normalize_shift - 1'b1);
  assign product_re = NORMALIZED_W'(normalize_re[RECIP_LATENCY-1]) * $signed(
      {1'b0, recip_mantissa}
  );
  assign product_im = NORMALIZED_W'(normalize_im[RECIP_LATENCY-1]) * $signed(
      {1'b0, recip_mantissa}
  );

  function automatic logic signed [EQ_W-1:0] saturate(logic signed [NORMALIZED_W-1:0] value);
    localparam logic signed [NORMALIZED_W-1:0] LIMIT = NORMALIZED_W'((1 << (EQ_W - 1)) - 1);
    if (value > LIMIT) return EQ_W'(LIMIT);
    if (value < -LIMIT) return EQ_W'(-LIMIT);
    return EQ_W'(value);
  endfunction

  // Pass a single copy on as it leaves the rotation, without the reciprocal's delay
  always_comb begin
    if (single) begin
      beat_valid = rotate_valid;
      beat_re = rotate_re;
      beat_im = rotate_im;
      beat_csi = copy_csi;
      beat_last = track_last[ROTATE_LATENCY-1];
    end else begin
      beat_valid = recip_valid;
      beat_re = saturate((product_re + normalize_half) >>> normalize_shift);
      beat_im = saturate((product_im + normalize_half) >>> normalize_shift);
      beat_csi = normalize_csi[RECIP_LATENCY-1];
      beat_last = normalize_last[RECIP_LATENCY-1];
    end
  end

  // Output queue
  assign fifo_push = enable && beat_valid;
  assign fifo_push_data = {beat_re, beat_im, beat_csi, modulation, sig, beat_last, tag};

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_flight <= '0;
    end else if (enable) begin
      in_flight <= in_flight + FIFO_COUNT_W'(issue && issue_last_copy) - FIFO_COUNT_W'(fifo_push);
    end
  end

  kd_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(BEAT_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .push(fifo_push),
      .push_data(fifo_push_data),
      .full(fifo_full),
      .pop(enable && out.valid && out.ready),
      .pop_data(fifo_pop_data),
      .empty(fifo_empty),
      .count(fifo_count)
  );

  assign out.valid = !fifo_empty;
  assign {out.re, out.im, out.csi, out.modulation, out.sig_mode, out.symbol_last, out.tag} =
      fifo_pop_data;

endmodule
