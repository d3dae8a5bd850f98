// Viterbi path metrics and cascaded radix-4 layers

module kd_vit_acs
  import kd_pkg::*;
#(
    parameter int unsigned LAYERS = 2,
    parameter int unsigned METRIC_W = 12,
    localparam int unsigned STATES = 64,
    localparam int unsigned STEPS = 2 * LAYERS,
    localparam int unsigned STEP_COUNT_W = $clog2(STEPS + 1)
) (
    input  logic                           clk,
    input  logic                           enable,
    input  logic                           group_valid,
    input  logic                           group_start,
    input  logic        [STEP_COUNT_W-1:0] group_steps,
    input  logic signed [       LLR_W-1:0] group_llr_a[ STEPS],
    input  logic signed [       LLR_W-1:0] group_llr_b[ STEPS],
    output logic        [             1:0] decision   [LAYERS][STATES],
    output logic        [             5:0] best_state
);

  // Non-zero states start this far below state zero, more than six steps of branch spread
  localparam int unsigned START_OFFSET = 512;

  logic        [METRIC_W-1:0] path_metric [STATES];
  logic        [METRIC_W-1:0] start_metric[STATES];
  logic signed [   LLR_W-1:0] step_llr_a  [ STEPS];
  logic signed [   LLR_W-1:0] step_llr_b  [ STEPS];
  logic                       layer_void  [LAYERS];

  // Select start or running metrics
  always_comb begin
    for (int state = 0; state < STATES; state++) begin
      if (group_start) begin
        start_metric[state] = (state == 0) ? '0 : METRIC_W'(-START_OFFSET);
      end else begin
        start_metric[state] = path_metric[state];
      end
    end
  end

  // Zero the steps past the end of a short group
  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      if (STEP_COUNT_W'(step) < group_steps) begin
        step_llr_a[step] = group_llr_a[step];
        step_llr_b[step] = group_llr_b[step];
      end else begin
        step_llr_a[step] = '0;
        step_llr_b[step] = '0;
      end
    end
    for (int layer = 0; layer < LAYERS; layer++) begin
      layer_void[layer] = (STEP_COUNT_W'(2 * layer + 1) == group_steps);
    end
  end

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
    logic [METRIC_W-1:0] metric_into[STATES];
    logic [METRIC_W-1:0] metric_from[STATES];

    // Chain the layers
    if (layer == 0) begin : g_first
      assign metric_into = start_metric;
    end else begin : g_next
      assign metric_into = g_layer[layer-1].metric_from;
    end

    kd_vit_radix4 #(
        .METRIC_W(METRIC_W)
    ) u_radix4 (
        .metric_in(metric_into),
        .llr_a('{step_llr_a[2*layer], step_llr_a[2*layer+1]}),
        .llr_b('{step_llr_b[2*layer], step_llr_b[2*layer+1]}),
        .second_void(layer_void[layer]),
        .metric_out(metric_from),
        .decision(decision[layer])
    );
  end

  // Search the best running state
  kd_vit_best #(
      .METRIC_W(METRIC_W)
  ) u_best (
      .metric(path_metric),
      .best_state(best_state)
  );

  // Update path metrics, datapath storage qualified by group_start
  always_ff @(posedge clk) begin
    if (enable && group_valid) begin
      path_metric <= g_layer[LAYERS-1].metric_from;
    end
  end

endmodule
