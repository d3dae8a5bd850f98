// Viterbi radix-4 add-compare-select layer

module kd_vit_radix4
  import kd_pkg::*;
#(
    parameter  int unsigned METRIC_W = 12,
    localparam int unsigned STATES   = 64
) (
    input  logic        [METRIC_W-1:0] metric_in  [STATES],
    input  logic signed [   LLR_W-1:0] llr_a      [     2],
    input  logic signed [   LLR_W-1:0] llr_b      [     2],
    input  logic                       second_void,
    output logic        [METRIC_W-1:0] metric_out [STATES],
    output logic        [         1:0] decision   [STATES]
);

  localparam int unsigned BRANCH_W = LLR_W + 2;
  localparam logic [6:0] GENERATOR_A = 7'o133;
  localparam logic [6:0] GENERATOR_B = 7'o171;

  // Encoder outputs {a1, b1, a2, b2} of a pair ending in state with predecessor choice
  function automatic logic [3:0] branch_code(logic [5:0] state, logic [1:0] choice);
    logic [7:0] history;
    logic [6:0] first_register;
    logic [6:0] second_register;
    history = {state, choice};
    first_register = history[6:0];
    second_register = history[7:1];
    return {
      ^(first_register & GENERATOR_A),
      ^(first_register & GENERATOR_B),
      ^(second_register & GENERATOR_A),
      ^(second_register & GENERATOR_B)
    };
  endfunction

  logic signed [BRANCH_W-1:0] step_first [ 4];
  logic signed [BRANCH_W-1:0] step_second[ 4];
  logic signed [BRANCH_W-1:0] pair_metric[16];

  // Form step metrics, index {a, b}
  always_comb begin
    step_first[0]  = '0;
    step_first[1]  = BRANCH_W'(llr_b[0]);
    step_first[2]  = BRANCH_W'(llr_a[0]);
    step_first[3]  = BRANCH_W'(llr_a[0]) + BRANCH_W'(llr_b[0]);
    step_second[0] = '0;
    step_second[1] = BRANCH_W'(llr_b[1]);
    step_second[2] = BRANCH_W'(llr_a[1]);
    step_second[3] = BRANCH_W'(llr_a[1]) + BRANCH_W'(llr_b[1]);
  end

  // Sum pair metrics
  for (genvar code = 0; code < 16; code++) begin : g_pair
    assign pair_metric[code] = step_first[code/4] + step_second[code%4];
  end

  for (genvar state = 0; state < STATES; state++) begin : g_state
    logic [METRIC_W-1:0] candidate        [4];
    logic [METRIC_W-1:0] difference_low;
    logic [METRIC_W-1:0] difference_high;
    logic [METRIC_W-1:0] difference_outer;
    logic [METRIC_W-1:0] best_low;
    logic [METRIC_W-1:0] best_high;
    logic                pick_low;
    logic                pick_high;
    logic                pick_outer;
    logic [METRIC_W-1:0] survivor;
    logic [         1:0] choice_taken;

    // Add branch metrics to the four predecessors
    for (genvar choice = 0; choice < 4; choice++) begin : g_candidate
      localparam logic [3:0] CODE = branch_code(6'(state), 2'(choice));
      localparam int unsigned PREDECESSOR = ((state * 4) % STATES) + choice;
      assign candidate[choice] = metric_in[PREDECESSOR] + METRIC_W'(pair_metric[CODE]);
    end

    // Compare modulo, lower index wins a tie
    assign difference_low = candidate[0] - candidate[1];
    assign pick_low = difference_low[METRIC_W-1];
    assign best_low = pick_low ? candidate[1] : candidate[0];
    assign difference_high = candidate[2] - candidate[3];
    assign pick_high = difference_high[METRIC_W-1];
    assign best_high = pick_high ? candidate[3] : candidate[2];
    assign difference_outer = best_low - best_high;
    assign pick_outer = difference_outer[METRIC_W-1] & ~second_void;
    assign survivor = pick_outer ? best_high : best_low;
    assign choice_taken = pick_outer ? {1'b1, pick_high} : {1'b0, pick_low};

    assign metric_out[state] = survivor;
    assign decision[state] = choice_taken;
  end

endmodule
