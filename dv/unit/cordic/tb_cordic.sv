// CORDIC and reciprocal testbench

module tb_cordic_case #(
    // 0 rotation, 1 vectoring, 2 reciprocal
    parameter int unsigned KIND = 0,
    parameter int unsigned ITERATIONS = 1,
    parameter string CASE_NAME = "rotate",
    parameter int unsigned SEED = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  logic go,
    output logic finished,
    output int   errors
);

  localparam int unsigned W = 16;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned ROTATE_STAGES = 16;
  localparam int unsigned VECTOR_STAGES = 14;
  localparam int unsigned RECIP_IN_W = 32;
  localparam int unsigned MANT_W = 16;
  localparam int unsigned RECIP_EXP_W = $clog2(RECIP_IN_W);
  localparam int unsigned STAGES = (KIND == 0) ? ROTATE_STAGES : VECTOR_STAGES;
  localparam int unsigned LATENCY = (KIND == 2) ? 5 : (STAGES + ITERATIONS - 1) / ITERATIONS + 2;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned DIRECTED_FLUSHES = 20;
  localparam int unsigned DIRECTED_HOLDS = 20;
  localparam real TWO_PI = 6.283185307179586;

  // Error limits in LSB: the residual angle of the last stage plus output rounding. The angle of
  // a vector is checked from a magnitude of 4096 up, the scale of a unit pilot.
  localparam real ROTATE_LIMIT = 3.0;
  localparam real ANGLE_LIMIT = 3.0;
  localparam real ANGLE_MAGNITUDE_MIN = 4096.0;
  localparam real MAGNITUDE_LIMIT = 2.5;
  localparam real MANTISSA_LIMIT = 1.5;

  logic                          flush;
  logic                          enable;
  logic                          in_valid;
  logic signed [          W-1:0] in_x;
  logic signed [          W-1:0] in_y;
  logic signed [    ANGLE_W-1:0] in_angle;
  logic        [ RECIP_IN_W-1:0] in_value;
  logic                          out_valid;
  logic signed [          W-1:0] out_x;
  logic signed [          W-1:0] out_y;
  logic signed [    ANGLE_W-1:0] out_angle;
  logic        [            W:0] out_magnitude;
  logic        [     MANT_W-1:0] out_mantissa;
  logic        [RECIP_EXP_W-1:0] out_exponent;

  if (KIND == 0) begin : g_rotate
    kd_cordic_rotate #(
        .W(W),
        .ANGLE_W(ANGLE_W),
        .STAGES(ROTATE_STAGES),
        .ITERATIONS(ITERATIONS)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .enable(enable),
        .in_valid(in_valid),
        .x(in_x),
        .y(in_y),
        .angle(in_angle),
        .out_valid(out_valid),
        .x_out(out_x),
        .y_out(out_y)
    );
  end else if (KIND == 1) begin : g_vector
    kd_cordic_vector #(
        .IN_W(W),
        .ANGLE_W(ANGLE_W),
        .STAGES(VECTOR_STAGES),
        .ITERATIONS(ITERATIONS)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .enable(enable),
        .in_valid(in_valid),
        .x(in_x),
        .y(in_y),
        .out_valid(out_valid),
        .angle(out_angle),
        .magnitude(out_magnitude)
    );
  end else begin : g_recip
    kd_recip #(
        .IN_W  (RECIP_IN_W),
        .MANT_W(MANT_W)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .enable(enable),
        .in_valid(in_valid),
        .value(in_value),
        .out_valid(out_valid),
        .mantissa(out_mantissa),
        .exponent(out_exponent)
    );
  end

  // Expected results in input order, with the enabled cycle of entry
  typedef struct {
    real first;
    real second;
    longint entered;
  } expected_t;

  // The vectoring CORDIC leaves its gain in the magnitude
  function automatic real vector_gain();
    real gain = 1.0;
    for (int stage = 0; stage < int'(VECTOR_STAGES); stage++) begin
      gain = gain * $sqrt(1.0 + 2.0 ** (-2 * stage));
    end
    return gain;
  endfunction

  expected_t expected[$];
  longint enabled_cycles;
  int results;
  int flushes_in_flight;
  int holds_in_flight;
  real worst_first;
  real worst_second;
  bit checking;

  function automatic real magnitude_of(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic expected_t model();
    expected_t item;
    real turn;
    real value;
    int position;
    turn = real'(in_angle) / real'(1 << ANGLE_W) * TWO_PI;
    case (KIND)
      0: begin
        item.first  = real'(in_x) * $cos(turn) - real'(in_y) * $sin(turn);
        item.second = real'(in_x) * $sin(turn) + real'(in_y) * $cos(turn);
      end
      1: begin
        item.first  = $atan2(real'(in_y), real'(in_x)) / TWO_PI * real'(1 << ANGLE_W);
        item.second = vector_gain() * $sqrt(real'(in_x) * real'(in_x) + real'(in_y) * real'(in_y));
      end
      default: begin
        position = $clog2(in_value + 1) - 1;
        value = real'(in_value) / (2.0 ** position);
        item.first = real'(1 << (MANT_W - 1)) / value;
        item.second = real'(position);
      end
    endcase
    item.entered = enabled_cycles;
    return item;
  endfunction

  // Draw the next input
  task automatic draw(input int unsigned chance_percent);
    int  radius;
    real phase;
    in_valid <= ($urandom_range(99) < chance_percent);
    radius = $urandom_range(23000, 200);
    phase  = real'($urandom_range(65535)) / 65536.0 * TWO_PI;
    in_x <= W'($rtoi(real'(radius) * $cos(phase)));
    in_y <= W'($rtoi(real'(radius) * $sin(phase)));
    in_angle <= ANGLE_W'($urandom);
    in_value <= RECIP_IN_W'($urandom) >> $urandom_range(31);
  endtask

  // Take every enabled input and check every enabled output
  always @(posedge clk) begin
    expected_t item;
    real error_first;
    real error_second;
    if (rst_n && checking) begin
      if (flush) begin
        if (expected.size() != 0) flushes_in_flight++;
        expected.delete();
      end else if (enable) begin
        if (out_valid) begin
          if (expected.size() == 0) begin
            $display("tb_cordic: %s: FAIL valid out with nothing in flight", CASE_NAME);
            errors++;
          end else begin
            item = expected.pop_front();
            if (enabled_cycles - item.entered != longint'(LATENCY)) begin
              $display("tb_cordic: %s: FAIL result after %0d enabled cycles, expected %0d",
                       CASE_NAME, enabled_cycles - item.entered, LATENCY);
              errors++;
            end
            case (KIND)
              0: begin
                error_first  = magnitude_of(real'(out_x) - item.first);
                error_second = magnitude_of(real'(out_y) - item.second);
              end
              1: begin
                error_first = real'(out_angle) - item.first;
                while (error_first > 32768.0) error_first -= 65536.0;
                while (error_first < -32768.0) error_first += 65536.0;
                error_first = magnitude_of(error_first);
                if (item.second < ANGLE_MAGNITUDE_MIN * vector_gain()) error_first = 0.0;
                error_second = magnitude_of(real'(out_magnitude) - item.second);
              end
              default: begin
                error_first  = magnitude_of(real'(out_mantissa) - item.first);
                error_second = magnitude_of(real'(out_exponent) - item.second);
              end
            endcase
            if (error_first > worst_first) worst_first = error_first;
            if (error_second > worst_second) worst_second = error_second;
            results++;
          end
        end
        if (in_valid && (KIND != 2 || in_value != '0)) begin
          expected.push_back(model());
        end else if (in_valid) begin
          // Zero has no reciprocal, so its result is taken and not checked
          item.first   = real'(1 << (MANT_W - 1));
          item.second  = 0.0;
          item.entered = enabled_cycles;
          expected.push_back(item);
        end
        enabled_cycles++;
      end
    end
  end

  // Random traffic with enable gaps and flushes, then flushes in mid-operation with no traffic after
  initial begin
    finished = 1'b0;
    errors = 0;
    results = 0;
    flushes_in_flight = 0;
    holds_in_flight = 0;
    worst_first = 0.0;
    worst_second = 0.0;
    enabled_cycles = 0;
    checking = 1'b0;
    flush = 1'b0;
    enable = 1'b1;
    in_valid = 1'b0;
    in_x = '0;
    in_y = '0;
    in_angle = '0;
    in_value = '0;
    void'($urandom(SEED));
    wait (go);
    @(posedge clk);
    checking <= 1'b1;
    $display("tb_cordic: %s: %0d random cycles, latency %0d", CASE_NAME, RANDOM_CYCLES, LATENCY);
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      draw(70);
      enable <= ($urandom_range(99) < 90);
      flush  <= ($urandom_range(999) < 3);
      @(posedge clk);
    end
    $display("tb_cordic: %s: %0d flushes in mid-operation with no traffic after", CASE_NAME,
             DIRECTED_FLUSHES);
    for (int round = 0; round < DIRECTED_FLUSHES; round++) begin
      flush  <= 1'b0;
      enable <= 1'b1;
      repeat (1 + round % LATENCY) begin
        draw(100);
        @(posedge clk);
      end
      in_valid <= 1'b0;
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      repeat (3 * LATENCY) begin
        enable <= ($urandom_range(99) < 80);
        @(posedge clk);
        if (out_valid && enable) begin
          $display("tb_cordic: %s: FAIL valid out after the flush of round %0d", CASE_NAME, round);
          errors++;
        end
      end
    end
    // Units without a flush rely on a held result leaving once, at its enabled latency
    $display("tb_cordic: %s: %0d long disables in mid-operation", CASE_NAME, DIRECTED_HOLDS);
    for (int round = 0; round < DIRECTED_HOLDS; round++) begin
      flush  <= 1'b0;
      enable <= 1'b1;
      repeat (1 + round % LATENCY) begin
        draw(60);
        @(posedge clk);
      end
      in_valid <= 1'b0;
      enable <= 1'b0;
      @(posedge clk);
      if (expected.size() != 0) holds_in_flight++;
      repeat (50 + 23 * round) @(posedge clk);
      enable <= 1'b1;
      repeat (2 * LATENCY) @(posedge clk);
      if (expected.size() != 0) begin
        $display("tb_cordic: %s: FAIL %0d results missing after the disable of round %0d",
                 CASE_NAME, expected.size(), round);
        errors++;
        expected.delete();
      end
    end
    enable <= 1'b1;
    repeat (2 * LATENCY) @(posedge clk);
    checking <= 1'b0;
    case (KIND)
      0: begin
        if (worst_first > ROTATE_LIMIT || worst_second > ROTATE_LIMIT) begin
          $display("tb_cordic: %s: FAIL error %.2f and %.2f LSB, limit %.1f", CASE_NAME,
                   worst_first, worst_second, ROTATE_LIMIT);
          errors++;
        end
      end
      1: begin
        if (worst_first > ANGLE_LIMIT || worst_second > MAGNITUDE_LIMIT) begin
          $display("tb_cordic: %s: FAIL angle error %.2f LSB (limit %.1f), magnitude %.2f (%.1f)",
                   CASE_NAME, worst_first, ANGLE_LIMIT, worst_second, MAGNITUDE_LIMIT);
          errors++;
        end
      end
      default: begin
        if (worst_first > MANTISSA_LIMIT || worst_second != 0.0) begin
          $display("tb_cordic: %s: FAIL mantissa error %.2f LSB (limit %.1f), exponent %.0f",
                   CASE_NAME, worst_first, MANTISSA_LIMIT, worst_second);
          errors++;
        end
      end
    endcase
    if (flushes_in_flight == 0) begin
      $display("tb_cordic: %s: FAIL no flush found work in flight", CASE_NAME);
      errors++;
    end
    if (holds_in_flight == 0) begin
      $display("tb_cordic: %s: FAIL no disable found work in flight", CASE_NAME);
      errors++;
    end
    $display("tb_cordic: %s: %0d results, worst errors %.2f and %.2f LSB, %0d flushes and %0d %s",
             CASE_NAME, results, worst_first, worst_second, flushes_in_flight, holds_in_flight,
             "disables in flight");
    $display("check: %s: %s", CASE_NAME, errors == 0 ? "PASS" : "FAIL");
    finished = 1'b1;
  end

endmodule

module tb_cordic;

  localparam int unsigned CASES = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic go = 1'b0;
  logic finished[CASES];
  int errors[CASES];
  int failed;

  always #5 clk = ~clk;

  tb_cordic_case #(
      .KIND(0),
      .ITERATIONS(1),
      .CASE_NAME("rotate_serial"),
      .SEED(11)
  ) u_case_0 (
      .clk(clk),
      .rst_n(rst_n),
      .go(go),
      .finished(finished[0]),
      .errors(errors[0])
  );

  tb_cordic_case #(
      .KIND(0),
      .ITERATIONS(8),
      .CASE_NAME("rotate_grouped"),
      .SEED(12)
  ) u_case_1 (
      .clk(clk),
      .rst_n(rst_n),
      .go(go),
      .finished(finished[1]),
      .errors(errors[1])
  );

  tb_cordic_case #(
      .KIND(1),
      .ITERATIONS(1),
      .CASE_NAME("vector_serial"),
      .SEED(13)
  ) u_case_2 (
      .clk(clk),
      .rst_n(rst_n),
      .go(go),
      .finished(finished[2]),
      .errors(errors[2])
  );

  tb_cordic_case #(
      .KIND(1),
      .ITERATIONS(7),
      .CASE_NAME("vector_grouped"),
      .SEED(14)
  ) u_case_3 (
      .clk(clk),
      .rst_n(rst_n),
      .go(go),
      .finished(finished[3]),
      .errors(errors[3])
  );

  tb_cordic_case #(
      .KIND(2),
      .ITERATIONS(1),
      .CASE_NAME("recip"),
      .SEED(15)
  ) u_case_4 (
      .clk(clk),
      .rst_n(rst_n),
      .go(go),
      .finished(finished[4]),
      .errors(errors[4])
  );

  // Release the reset and wait for every case
  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    go <= 1'b1;
    for (int index = 0; index < CASES; index++) begin
      wait (finished[index]);
    end
    failed = 0;
    for (int index = 0; index < CASES; index++) begin
      if (errors[index] != 0) failed++;
    end
    $display("tb_cordic: %0d of %0d cases passed", CASES - failed, CASES);
    if (failed != 0) $fatal(1, "tb_cordic: %0d cases failed", failed);
    $finish;
  end

endmodule
