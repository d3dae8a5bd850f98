// Clock gate assertions

module kd_clock_gate_check (
    input logic clk,
    input logic enable
);

  logic enable_known;

  // Note the first rising edge with a known enable; the wrapper has no reset of its own, so the
  // enable is left unchecked until its source is out of reset
  always_ff @(posedge clk) begin
    if (!$isunknown(enable)) begin
      enable_known <= 1'b1;
    end
  end

  // A known enable from then on
  a_enable_known :
  assert property (@(posedge clk) enable_known |-> !$isunknown(enable));

endmodule
