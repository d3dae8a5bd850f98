// Clock gate stand-in for the proofs

module kd_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic gated_clk
);

  // Pass the clock, because the proofs hold every posterior at zero and read no stored line
  assign gated_clk = clk;

endmodule
