// Single-port RAM wrapper

module kd_ram_sp #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // Behavioural array, read data one cycle after the access
  logic [WIDTH-1:0] memory[WORDS];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        memory[address] <= write_data;
      end else begin
        read_data <= memory[address];
      end
    end
  end

endmodule
