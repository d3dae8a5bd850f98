// One-read one-write RAM wrapper

module kd_ram_1r1w #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data
);

  // Behavioural array; a read of the address being written returns the old word
  logic [WIDTH-1:0] memory[WORDS];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= memory[read_address];
    end
  end

endmodule
