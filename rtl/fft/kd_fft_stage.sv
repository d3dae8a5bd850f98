// FFT butterfly stage with feedback delay

module kd_fft_stage #(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned DATA_W = 25,
    parameter int unsigned DELAY = 16,
    parameter bit HALVE = 1'b0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     advance,
    input  logic                     active,
    input  logic                     rotate,
    input  logic                     primed,
    input  logic                     in_valid,
    input  logic                     in_first,
    input  logic signed [DATA_W-1:0] in_re    [CHAINS],
    input  logic signed [DATA_W-1:0] in_im    [CHAINS],
    output logic                     out_valid,
    output logic                     out_first,
    output logic signed [DATA_W-1:0] out_re   [CHAINS],
    output logic signed [DATA_W-1:0] out_im   [CHAINS]
);

  localparam int unsigned DELAY_LOG2 = $clog2(DELAY);
  localparam int unsigned POSITION_W = DELAY_LOG2 + 2;
  localparam int unsigned SUM_W = DATA_W + 1;
  localparam int unsigned SAMPLE_W = 2 * DATA_W;
  localparam int unsigned MARK_W = 2;
  localparam int unsigned LINE_W = CHAINS * SAMPLE_W + MARK_W;

  // Position of the incoming item inside its block
  logic [POSITION_W-1:0] position_q;
  logic [POSITION_W-1:0] position;
  logic                  butterfly;
  logic                  turn;

  assign position  = in_first ? '0 : position_q + 1'b1;
  assign butterfly = position[DELAY_LOG2];
  assign turn      = rotate && butterfly && position[DELAY_LOG2+1];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      position_q <= '0;
    end else if (advance) begin
      position_q <= position;
    end
  end

  // Feedback delay line with the item marks
  logic [LINE_W-1:0] line_write;
  logic [LINE_W-1:0] line_read;
  logic              delayed_valid;
  logic              delayed_first;

  kd_fft_delay #(
      .DEPTH(DELAY),
      .WIDTH(LINE_W)
  ) u_delay (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (advance),
      .write_data(line_write),
      .read_data (line_read)
  );

  // Write no marks while the stage is passed through. A larger size that turns the stage on
  // later would read them as items of its own window.
  assign line_write[LINE_W-1] = active && in_valid;
  assign line_write[LINE_W-2] = active && in_first;
  assign delayed_valid = line_read[LINE_W-1] && primed;
  assign delayed_first = line_read[LINE_W-2] && primed;

  // Butterfly per chain
  logic signed [DATA_W-1:0] next_re[CHAINS];
  logic signed [DATA_W-1:0] next_im[CHAINS];

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    logic signed [DATA_W-1:0] delayed_re;
    logic signed [DATA_W-1:0] delayed_im;
    logic signed [DATA_W-1:0] operand_re;
    logic signed [DATA_W-1:0] operand_im;
    logic signed [ SUM_W-1:0] sum_re;
    logic signed [ SUM_W-1:0] sum_im;
    logic signed [ SUM_W-1:0] difference_re;
    logic signed [ SUM_W-1:0] difference_im;
    logic signed [DATA_W-1:0] scaled_sum_re;
    logic signed [DATA_W-1:0] scaled_sum_im;
    logic signed [DATA_W-1:0] scaled_difference_re;
    logic signed [DATA_W-1:0] scaled_difference_im;

    assign delayed_re = line_read[chain*SAMPLE_W+DATA_W+:DATA_W];
    assign delayed_im = line_read[chain*SAMPLE_W+:DATA_W];

    // Multiply by -j ahead of the second butterfly of a radix-2^2 pair
    assign operand_re = turn ? in_im[chain] : in_re[chain];
    assign operand_im = turn ? -in_re[chain] : in_im[chain];

    assign sum_re = SUM_W'(delayed_re) + SUM_W'(operand_re);
    assign sum_im = SUM_W'(delayed_im) + SUM_W'(operand_im);
    assign difference_re = SUM_W'(delayed_re) - SUM_W'(operand_re);
    assign difference_im = SUM_W'(delayed_im) - SUM_W'(operand_im);

    assign scaled_sum_re = scale(sum_re);
    assign scaled_sum_im = scale(sum_im);
    assign scaled_difference_re = scale(difference_re);
    assign scaled_difference_im = scale(difference_im);

    assign line_write[chain*SAMPLE_W+DATA_W+:DATA_W] = butterfly ? scaled_difference_re : operand_re;
    assign line_write[chain*SAMPLE_W+:DATA_W] = butterfly ? scaled_difference_im : operand_im;

    always_comb begin
      if (!active) begin
        next_re[chain] = in_re[chain];
        next_im[chain] = in_im[chain];
      end else if (butterfly) begin
        next_re[chain] = scaled_sum_re;
        next_im[chain] = scaled_sum_im;
      end else begin
        next_re[chain] = delayed_re;
        next_im[chain] = delayed_im;
      end
    end
  end

  // Halve with rounding where the stage takes part of the fixed scaling
  function automatic logic signed [DATA_W-1:0] scale(logic signed [SUM_W-1:0] value);
    if (!HALVE) return DATA_W'(value);
    return DATA_W'((value + SUM_W'(1)) >>> 1);
  endfunction

  // Pass the result on in the same cycle, to the register after the pair
  assign out_valid = active ? delayed_valid : in_valid;
  assign out_first = active ? delayed_first : in_first;
  assign out_re = next_re;
  assign out_im = next_im;

endmodule
