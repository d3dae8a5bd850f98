// Clock gate wrapper

module kd_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic gated_clk
);

`ifdef KD_GATE_CELLS
  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(gated_clk)
  );
`else
  logic enable_latched;

  // Take the enable while the clock is low, so the gated clock has no glitch
  always_latch begin
    if (!clk) begin
      enable_latched = enable;
    end
  end

  assign gated_clk = clk && enable_latched;
`endif

endmodule
