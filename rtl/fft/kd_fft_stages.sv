// FFT butterfly stages, one range of the pipeline

module kd_fft_stages #(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned FFT_LOG2_MAX = 8,
    parameter int unsigned DATA_W = 29,
    parameter int unsigned SIZE_W = 4,
    parameter int unsigned FIRST_STAGE = 0,
    parameter int unsigned LAST_STAGE = FFT_LOG2_MAX
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           advance,
    input  logic        [      SIZE_W-1:0] size_log2,
    input  logic        [FFT_LOG2_MAX-1:0] filled_slots,
    input  logic                           in_valid,
    input  logic                           in_first,
    input  logic signed [      DATA_W-1:0] in_re       [CHAINS],
    input  logic signed [      DATA_W-1:0] in_im       [CHAINS],
    output logic                           out_valid,
    output logic                           out_first,
    output logic signed [      DATA_W-1:0] out_re      [CHAINS],
    output logic signed [      DATA_W-1:0] out_im      [CHAINS]
);

  localparam int unsigned STAGES = LAST_STAGE - FIRST_STAGE;
  localparam int unsigned POSITION_W = FFT_LOG2_MAX;
  localparam int unsigned FILL_W = FFT_LOG2_MAX;
  localparam int unsigned TWIDDLE_W = 18;
  localparam int unsigned TWIDDLE_FRACTION = 16;
  localparam int unsigned TWIDDLE_INDEX_W = 8;

  if (LAST_STAGE <= FIRST_STAGE || LAST_STAGE > FFT_LOG2_MAX) begin : g_bad_range
    $error("kd_fft_stages: the stage range must be within the FFT and not empty");
  end

  // Nodes between stages. A stage passes its node on within the cycle, so each node is split
  // for the simulator's scheduling.
  logic node_valid[STAGES+1]  /* verilator split_var */;
  logic node_first[STAGES+1]  /* verilator split_var */;
  logic signed [DATA_W-1:0] node_re[STAGES+1][CHAINS]  /* verilator split_var */;
  logic signed [DATA_W-1:0] node_im[STAGES+1][CHAINS]  /* verilator split_var */;

  assign node_valid[0] = in_valid;
  assign node_first[0] = in_first;
  assign node_re[0] = in_re;
  assign node_im[0] = in_im;

  // Butterfly stages, with a twiddle multiplier after each radix-2^2 pair
  for (genvar index = 0; index < STAGES; index++) begin : g_stage
    localparam int unsigned DELAY_LOG2 = FFT_LOG2_MAX - 1 - (FIRST_STAGE + index);
    localparam bit SECOND_OF_PAIR = (DELAY_LOG2 % 2) == 0;
    localparam bit HAS_MULTIPLIER = SECOND_OF_PAIR && DELAY_LOG2 >= 2;

    logic                     active;
    logic                     rotate;
    logic                     stage_valid;
    logic                     stage_first;
    logic signed [DATA_W-1:0] stage_re    [CHAINS];
    logic signed [DATA_W-1:0] stage_im    [CHAINS];

    assign active = DELAY_LOG2 < size_log2;
    assign rotate = SECOND_OF_PAIR && (DELAY_LOG2 + 1 < size_log2);

    kd_fft_stage #(
        .CHAINS(CHAINS),
        .DATA_W(DATA_W),
        .DELAY (1 << DELAY_LOG2),
        .HALVE (SECOND_OF_PAIR)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .advance  (advance),
        .active   (active),
        .rotate   (rotate),
        .primed   (filled_slots >= FILL_W'(1 << DELAY_LOG2)),
        .in_valid (node_valid[index]),
        .in_first (node_first[index]),
        .in_re    (node_re[index]),
        .in_im    (node_im[index]),
        .out_valid(stage_valid),
        .out_first(stage_first),
        .out_re   (stage_re),
        .out_im   (stage_im)
    );

    if (HAS_MULTIPLIER) begin : g_multiplier
      logic        [     POSITION_W-1:0] position;
      logic        [TWIDDLE_INDEX_W-1:0] twiddle_index;
      logic signed [      TWIDDLE_W-1:0] twiddle_re;
      logic signed [      TWIDDLE_W-1:0] twiddle_im;

      assign twiddle_index = pair_twiddle_index(DELAY_LOG2, size_log2, position);

      kd_fft_twiddle_rom u_rom (
          .index     (twiddle_index),
          .twiddle_re(twiddle_re),
          .twiddle_im(twiddle_im)
      );

      kd_fft_multiply #(
          .CHAINS          (CHAINS),
          .DATA_W          (DATA_W),
          .POSITION_W      (POSITION_W),
          .TWIDDLE_W       (TWIDDLE_W),
          .TWIDDLE_FRACTION(TWIDDLE_FRACTION)
      ) u_multiply (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (clear),
          .advance   (advance),
          .in_valid  (stage_valid),
          .in_first  (stage_first),
          .in_re     (stage_re),
          .in_im     (stage_im),
          .position  (position),
          .twiddle_re(twiddle_re),
          .twiddle_im(twiddle_im),
          .out_valid (node_valid[index+1]),
          .out_first (node_first[index+1]),
          .out_re    (node_re[index+1]),
          .out_im    (node_im[index+1])
      );
    end else begin : g_direct
      assign node_valid[index+1] = stage_valid;
      assign node_first[index+1] = stage_first;
      assign node_re[index+1] = stage_re;
      assign node_im[index+1] = stage_im;
    end
  end

  assign out_valid = node_valid[STAGES];
  assign out_first = node_first[STAGES];
  assign out_re = node_re[STAGES];
  assign out_im = node_im[STAGES];

  // Twiddle exponent after the pair that ends with delay 2^delay_log2, as a power of W_256
  function automatic logic [TWIDDLE_INDEX_W-1:0] pair_twiddle_index(
      int unsigned delay_log2, logic [SIZE_W-1:0] size, logic [POSITION_W-1:0] position);
    logic [TWIDDLE_INDEX_W-1:0] lower;
    logic [                1:0] upper;
    logic [TWIDDLE_INDEX_W-1:0] product;
    lower = TWIDDLE_INDEX_W'(position & POSITION_W'((1 << delay_log2) - 1));
    if (delay_log2 + 2 <= int'(size)) begin
      // Keep the select inside position for the last pair, which never takes this branch
      upper = {position[delay_log2], position[(delay_log2+1<POSITION_W)?delay_log2+1 : delay_log2]};
      product = lower * TWIDDLE_INDEX_W'(upper);
      return product << (TWIDDLE_INDEX_W - 2 - delay_log2);
    end
    if (delay_log2 + 1 == int'(size)) begin
      product = position[delay_log2] ? lower : '0;
      return product << (TWIDDLE_INDEX_W - 1 - delay_log2);
    end
    return '0;
  endfunction

endmodule
