// Viterbi best state search

module kd_vit_best #(
    parameter  int unsigned METRIC_W = 12,
    localparam int unsigned STATES   = 64,
    localparam int unsigned STATE_W  = $clog2(STATES)
) (
    input  logic [METRIC_W-1:0] metric    [STATES],
    output logic [ STATE_W-1:0] best_state
);

  for (genvar level = 0; level < STATE_W; level++) begin : g_level
    localparam int unsigned NODES = STATES >> level;
    logic [METRIC_W-1:0] node_metric[NODES];
    logic [ STATE_W-1:0] node_state [NODES];

    // Compare pairs modulo, the lower state wins a tie
    if (level == 0) begin : g_leaf
      for (genvar node = 0; node < NODES; node++) begin : g_node
        assign node_metric[node] = metric[node];
        assign node_state[node]  = STATE_W'(node);
      end
    end else begin : g_tree
      for (genvar node = 0; node < NODES; node++) begin : g_node
        logic [METRIC_W-1:0] difference;
        logic                pick_upper;
        assign difference = g_level[level-1].node_metric[2*node] -
            g_level[level-1].node_metric[2*node+1];
        assign pick_upper = difference[METRIC_W-1];
        assign node_metric[node] = pick_upper ? g_level[level-1].node_metric[2*node+1] :
            g_level[level-1].node_metric[2*node];
        assign node_state[node] = pick_upper ? g_level[level-1].node_state[2*node+1] :
            g_level[level-1].node_state[2*node];
      end
    end
  end

  // Pick the root
  logic [METRIC_W-1:0] root_difference;
  assign root_difference = g_level[STATE_W-1].node_metric[0] - g_level[STATE_W-1].node_metric[1];
  assign best_state = root_difference[METRIC_W-1] ? g_level[STATE_W-1].node_state[1] :
      g_level[STATE_W-1].node_state[0];

endmodule
