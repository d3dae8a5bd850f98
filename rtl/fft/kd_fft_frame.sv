// FFT window intake and tone output

module kd_fft_frame
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned FFT_LOG2_MAX = 8,
    parameter int unsigned FRACTION_W = 6,
    parameter int unsigned DATA_W = 29,
    parameter int unsigned SIZE_W = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           unit_enable,
    input  logic                           unit_flush,
    output logic                           unit_idle,
    input  logic                           window_valid,
    input  logic                           window_first,
    input  logic                           window_last,
    input  logic signed [       WIN_W-1:0] window_re       [CHAINS],
    input  logic signed [       WIN_W-1:0] window_im       [CHAINS],
    input  logic        [      SIZE_W-1:0] window_size_log2,
    input  logic        [       EXP_W-1:0] window_exponent,
    input  kd_sym_tag_t                    window_tag,
    output logic                           tones_valid,
    output logic                           tones_first,
    output logic                           tones_last,
    output logic        [       BIN_W-1:0] tones_bin,
    output logic signed [      TONE_W-1:0] tones_re        [CHAINS],
    output logic signed [      TONE_W-1:0] tones_im        [CHAINS],
    output logic        [      SIZE_W-1:0] tones_size_log2,
    output logic        [       EXP_W-1:0] tones_exponent,
    output kd_sym_tag_t                    tones_tag,
    output logic                           clear,
    output logic                           advance,
    output logic        [      SIZE_W-1:0] size_log2,
    output logic        [FFT_LOG2_MAX-1:0] filled_slots,
    output logic                           head_valid,
    output logic                           head_first,
    output logic signed [      DATA_W-1:0] head_re         [CHAINS],
    output logic signed [      DATA_W-1:0] head_im         [CHAINS],
    input  logic                           tail_valid,
    input  logic                           tail_first,
    input  logic signed [      DATA_W-1:0] tail_re         [CHAINS],
    input  logic signed [      DATA_W-1:0] tail_im         [CHAINS]
);

  localparam int unsigned POSITION_W = FFT_LOG2_MAX;
  localparam int unsigned DESCRIPTOR_DEPTH = 4;
  localparam int unsigned DESCRIPTOR_COUNT_W = $clog2(DESCRIPTOR_DEPTH + 1);
  localparam int unsigned FILL_W = FFT_LOG2_MAX;
  localparam int unsigned FILL_MAX = 1 << (FFT_LOG2_MAX - 1);

  typedef struct packed {
    logic [SIZE_W-1:0] size_log2;
    logic [EXP_W-1:0]  exponent;
    kd_sym_tag_t       tag;
  } descriptor_t;

  localparam int unsigned DESCRIPTOR_W = $bits(descriptor_t);

  // Window intake
  logic                                 accept;
  logic                                 in_window;
  logic        [             EXP_W-1:0] exponent_q;
  logic        [             EXP_W-1:0] exponent_now;
  logic        [            SIZE_W-1:0] size_q;
  logic                                 descriptor_empty;
  logic                                 descriptor_full;
  logic        [DESCRIPTOR_COUNT_W-1:0] descriptor_count;
  descriptor_t                          descriptor_in;
  descriptor_t                          descriptor_out;
  logic                                 descriptor_pop;

  assign clear = unit_flush;
  assign accept = unit_enable && !clear && window_valid && (window_first || in_window);
  assign advance = unit_enable && !clear && (accept || descriptor_count != '0);
  assign exponent_now = window_first ? window_exponent : exponent_q;
  assign size_log2 = size_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      in_window <= 1'b0;
    end else if (accept) begin
      in_window <= !window_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exponent_q <= '0;
      size_q <= SIZE_W'(FFT_LOG2_MAX);
    end else if (accept && window_first) begin
      exponent_q <= window_exponent;
      size_q <= window_size_log2;
    end
  end

  // Descriptors of the windows in flight
  assign descriptor_in.size_log2 = window_size_log2;
  assign descriptor_in.exponent = window_exponent;
  assign descriptor_in.tag = window_tag;

  kd_fifo #(
      .DEPTH(DESCRIPTOR_DEPTH),
      .WIDTH(DESCRIPTOR_W)
  ) u_descriptors (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .push     (accept && window_first && !descriptor_full),
      .push_data(descriptor_in),
      .full     (descriptor_full),
      .pop      (descriptor_pop),
      .pop_data (descriptor_out),
      .empty    (descriptor_empty),
      .count    (descriptor_count)
  );

  // Count slots since reset or flush so that stale delay-line marks are ignored
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      filled_slots <= '0;
    end else if (advance && filled_slots != FILL_W'(FILL_MAX)) begin
      filled_slots <= filled_slots + 1'b1;
    end
  end

  // Apply the block exponent
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_valid <= 1'b0;
      head_first <= 1'b0;
    end else if (advance) begin
      head_valid <= accept;
      head_first <= accept && window_first;
    end
  end

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_input
    always_ff @(posedge clk) begin
      if (accept) begin
        head_re[chain] <= DATA_W'(window_re[chain] >>> exponent_now) <<< FRACTION_W;
        head_im[chain] <= DATA_W'(window_im[chain] >>> exponent_now) <<< FRACTION_W;
      end
    end
  end

  // Round and saturate to the tone format
  localparam logic signed [DATA_W-1:0] ROUND_HALF = DATA_W'(1) <<< (FRACTION_W - 1);
  localparam logic signed [DATA_W-1:0] TONE_MAX = DATA_W'((1 << (TONE_W - 1)) - 1);
  localparam logic signed [DATA_W-1:0] TONE_MIN = -TONE_MAX - DATA_W'(1);

  function automatic logic signed [TONE_W-1:0] to_tone(logic signed [DATA_W-1:0] value);
    logic signed [DATA_W-1:0] rounded;
    rounded = (value + ROUND_HALF) >>> FRACTION_W;
    if (rounded > TONE_MAX) return TONE_W'(TONE_MAX);
    if (rounded < TONE_MIN) return TONE_W'(TONE_MIN);
    return TONE_W'(rounded);
  endfunction

  // Output order and bin
  logic                  output_valid;
  logic                  output_first;
  logic [POSITION_W-1:0] output_position_q;
  logic [POSITION_W-1:0] output_position;
  logic [POSITION_W-1:0] reversed_position;
  logic [     BIN_W-1:0] output_bin;
  logic                  output_last;

  assign output_valid = tail_valid;
  assign output_first = tail_first;
  assign output_position = output_first ? '0 : output_position_q + 1'b1;
  assign output_last = output_position == POSITION_W'((1 << size_q) - 1);

  always_comb begin
    for (int bit_index = 0; bit_index < POSITION_W; bit_index++) begin
      reversed_position[bit_index] = output_position[POSITION_W-1-bit_index];
    end
  end

  assign output_bin = BIN_W'(reversed_position >> (SIZE_W'(FFT_LOG2_MAX) - size_q));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      output_position_q <= '0;
    end else if (advance) begin
      output_position_q <= output_position;
    end
  end

  // Output register
  logic                     tone_valid_q;
  logic                     tone_first_q;
  logic                     tone_last_q;
  logic        [ BIN_W-1:0] tone_bin_q;
  logic signed [TONE_W-1:0] tone_re_q    [CHAINS];
  logic signed [TONE_W-1:0] tone_im_q    [CHAINS];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tone_valid_q <= 1'b0;
      tone_first_q <= 1'b0;
      tone_last_q  <= 1'b0;
    end else if (advance) begin
      tone_valid_q <= output_valid;
      tone_first_q <= output_valid && output_first;
      tone_last_q  <= output_valid && output_last;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && output_valid) begin
      tone_bin_q <= output_bin;
    end
  end

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_output
    always_ff @(posedge clk) begin
      if (advance && output_valid) begin
        tone_re_q[chain] <= to_tone(tail_re[chain]);
        tone_im_q[chain] <= to_tone(tail_im[chain]);
      end
    end

    assign tones_re[chain] = tone_re_q[chain];
    assign tones_im[chain] = tone_im_q[chain];
  end

  // A held output is presented only in enabled cycles, so each tone is seen once
  assign tones_valid = tone_valid_q && unit_enable && rst_n;
  assign tones_first = tone_first_q;
  assign tones_last = tone_last_q;
  assign tones_bin = tone_bin_q;
  assign tones_size_log2 = descriptor_out.size_log2;
  assign tones_exponent = descriptor_out.exponent;
  assign tones_tag = descriptor_out.tag;

  assign descriptor_pop = tones_valid && tones_last;

  assign unit_idle = descriptor_empty && !in_window;

endmodule
