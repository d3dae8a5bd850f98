// Byte clearing of the MPDU framer, design and mutant M38

module m38_gold
  import kd_pkg::*;
  import kd_mpdu_pkg::*;
(
    input  logic [ AXIS_DATA_W-1:0] data,
    input  logic [WORD_BYTES_W-1:0] count,
    output logic [ AXIS_DATA_W-1:0] kept
);
  function automatic logic [AXIS_DATA_W-1:0] keep_bytes(logic [AXIS_DATA_W-1:0] data,
                                                        logic [WORD_BYTES_W-1:0] count);
    logic [AXIS_DATA_W-1:0] kept;
    for (int i = 0; i < AXIS_KEEP_W; i++) begin
      kept[8*i+:8] = (i < int'(count)) ? data[8*i+:8] : 8'd0;
    end
    return kept;
  endfunction

  assign kept = keep_bytes(data, count);
endmodule

module m38_gate
  import kd_pkg::*;
  import kd_mpdu_pkg::*;
(
    input  logic [ AXIS_DATA_W-1:0] data,
    input  logic [WORD_BYTES_W-1:0] count,
    output logic [ AXIS_DATA_W-1:0] kept
);
  function automatic logic [AXIS_DATA_W-1:0] keep_bytes(logic [AXIS_DATA_W-1:0] data,
                                                        logic [WORD_BYTES_W-1:0] count);
    logic [AXIS_DATA_W-1:0] kept;
    for (int i = 0; i <= AXIS_KEEP_W; i++) begin
      kept[8*i+:8] = (i < int'(count)) ? data[8*i+:8] : 8'd0;
    end
    return kept;
  endfunction

  assign kept = keep_bytes(data, count);
endmodule
