// LDPC bank column group assertions

module kd_ldpc_lines_check
  import kd_pkg::*;
  import kd_ldpc_core_pkg::*;
(
    input logic                   clk,
    input logic                   enable,
    input logic                   decoding,
    input logic                   write,
    input logic [LDPC_LINE_W-1:0] write_line,
    input logic [LDPC_LINE_W-1:0] line_a,
    input logic [LDPC_LINE_W-1:0] line_b
);

  // The lanes that a write leaves out are taken from the written line itself, through port B
  // while decoding and port A otherwise
  a_merge_reads_written_line :
  assert property (@(posedge clk) enable && write |-> (decoding ? line_b : line_a) == write_line);

endmodule
