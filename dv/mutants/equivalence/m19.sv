// Merge exponent of the channel estimator, design and mutant M19

module m19_gold
  import kd_pkg::*;
(
    input  logic [EXP_W-1:0] s1_exponent,
    input  logic [EXP_W-1:0] store_exponent,
    output logic [EXP_W-1:0] merge_exponent
);
  assign merge_exponent = (s1_exponent > store_exponent) ? s1_exponent : store_exponent;
endmodule

module m19_gate
  import kd_pkg::*;
(
    input  logic [EXP_W-1:0] s1_exponent,
    input  logic [EXP_W-1:0] store_exponent,
    output logic [EXP_W-1:0] merge_exponent
);
  assign merge_exponent = (s1_exponent >= store_exponent) ? s1_exponent : store_exponent;
endmodule
