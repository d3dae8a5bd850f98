// One-port macro model

module kd_fakeram_model #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 32,
    parameter string NAME = "fakeram",
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory[WORDS];

  // Write, or read with the output held until the next read
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
      end else begin
        rd_out <= memory[addr_in];
      end
    end
  end

  // Check the controls and the address range
  chip_enable_known :
  assert property (@(posedge clk) !$isunknown(ce_in))
  else $error("%s %m: chip enable unknown", NAME);

  access_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("%s %m: write enable or address unknown during an access", NAME);

  address_in_range :
  assert property (@(posedge clk) ce_in |-> 32'(addr_in) < WORDS)
  else $error("%s %m: address %0d past the last word", NAME, addr_in);

endmodule
