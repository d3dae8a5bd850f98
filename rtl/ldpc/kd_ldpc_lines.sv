// LDPC bank column group

module kd_ldpc_lines
  import kd_pkg::*;
  import kd_ldpc_core_pkg::*;
#(
    parameter int unsigned BANK  = 0,
    parameter int unsigned GROUP = 0,
    parameter int unsigned LINES = 6,
    localparam int unsigned LINE_INDEX_W = $clog2(LINES),
    localparam int unsigned LINE_SLOTS = 2 ** LINE_INDEX_W
) (
    input logic clk,
    input logic enable,

    // Decoder slot of this group
    input  logic                          busy,
    input  logic                          decode_bank,
    input  logic        [LDPC_LINE_W-1:0] slot_read_line,
    input  logic                          slot_write,
    input  logic        [LDPC_LINE_W-1:0] slot_write_line,
    input  logic        [ LDPC_Z_MAX-1:0] slot_lanes,
    input  logic signed [ LDPC_LLR_W-1:0] slot_data      [LDPC_Z_MAX],
    output logic signed [ LDPC_LLR_W-1:0] read_a         [LDPC_Z_MAX],
    output logic signed [ LDPC_LLR_W-1:0] read_b         [LDPC_Z_MAX],

    // Line ports of the unit
    input logic                          fill_bank,
    input logic                          fill_write,
    input logic        [LDPC_SLOT_W-1:0] fill_group,
    input logic        [LDPC_LINE_W-1:0] fill_line,
    input logic        [ LDPC_Z_MAX-1:0] fill_lanes,
    input logic signed [ LDPC_LLR_W-1:0] fill_data [LDPC_Z_MAX],
    input logic        [LDPC_LINE_W-1:0] drain_line
);

  logic signed [ LDPC_LLR_W-1:0] stored_view [LINE_SLOTS] [LDPC_Z_MAX];
  logic                          decoding;
  logic                          write;
  logic        [LDPC_LINE_W-1:0] write_line;
  logic        [ LDPC_Z_MAX-1:0] write_lanes;
  logic signed [ LDPC_LLR_W-1:0] write_data  [LDPC_Z_MAX];
  logic signed [ LDPC_LLR_W-1:0] merged_data [LDPC_Z_MAX];
  logic        [LDPC_LINE_W-1:0] line_a;
  logic        [LDPC_LINE_W-1:0] line_b;

  // Give the ports to the decoder while it works on this bank, and to the unit otherwise
  assign decoding = busy && decode_bank == 1'(BANK);
  assign line_a   = decoding ? slot_read_line : fill_line;
  assign line_b   = decoding ? slot_write_line : drain_line;

  always_comb begin
    write       = 1'b0;
    write_line  = fill_line;
    write_lanes = fill_lanes;
    write_data  = fill_data;
    if (decoding) begin
      write       = slot_write;
      write_line  = slot_write_line;
      write_lanes = slot_lanes;
      write_data  = slot_data;
    end else if (fill_write && fill_bank == 1'(BANK) && fill_group == LDPC_SLOT_W'(GROUP)) begin
      write = 1'b1;
    end
  end

  // Merge the lanes that the write leaves out with the line as it stands, which the port
  // of its writer reads in the same cycle, so each line is loaded whole behind its clock gate
  always_comb begin
    for (int lane = 0; lane < LDPC_Z_MAX; lane++) begin
      if (write_lanes[lane]) begin
        merged_data[lane] = write_data[lane];
      end else if (decoding) begin
        merged_data[lane] = read_b[lane];
      end else begin
        merged_data[lane] = read_a[lane];
      end
    end
  end

  // Keep each line in registers of its own, so that no array is inferred as a memory
  for (genvar line = 0; line < LINES; line++) begin : g_line
    logic signed [LDPC_LLR_W-1:0] stored     [LDPC_Z_MAX];
    logic                         line_write;
    logic                         line_clk;

    assign line_write = enable && write && write_line == LDPC_LINE_W'(line);

    kd_clock_gate u_gate (
        .clk      (clk),
        .enable   (line_write),
        .gated_clk(line_clk)
    );

    always_ff @(posedge line_clk) begin
      stored <= merged_data;
    end

    assign stored_view[line] = stored;
  end

  // Read spare line numbers as zero, so no read passes the end of the lines
  for (genvar spare = LINES; spare < LINE_SLOTS; spare++) begin : g_spare
    assign stored_view[spare] = '{default: '0};
  end

  // Read two lines; a line past the group reads zero
  always_comb begin
    read_a = '{default: '0};
    read_b = '{default: '0};
    if (line_a < LDPC_LINE_W'(LINES)) begin
      read_a = stored_view[LINE_INDEX_W'(line_a)];
    end
    if (line_b < LDPC_LINE_W'(LINES)) begin
      read_b = stored_view[LINE_INDEX_W'(line_b)];
    end
  end

endmodule
