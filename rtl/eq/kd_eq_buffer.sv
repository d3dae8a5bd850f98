// Ping-pong tone buffer

module kd_eq_buffer
  import kd_pkg::*;
#(
    parameter  int unsigned FFT_LOG2_MAX = 8,
    localparam int unsigned TONE_WORD_W  = 2 * EQ_W + CSI_W
) (
    input logic clk,
    input logic enable,

    // Pass 1 write port
    input logic                           write_valid,
    input logic                           write_bank,
    input logic        [FFT_LOG2_MAX-1:0] write_address,
    input logic signed [        EQ_W-1:0] write_re,
    input logic signed [        EQ_W-1:0] write_im,
    input logic        [       CSI_W-1:0] write_csi,

    // Pilot fit read port, full-range CSI
    input  logic                    pilot_read,
    input  logic                    pilot_bank,
    input  logic [FFT_LOG2_MAX-1:0] pilot_address,
    output logic [ TONE_WORD_W-1:0] pilot_data,

    // Pass 2 read port, full-range CSI
    input  logic                    pass_read,
    input  logic                    pass_bank,
    input  logic [FFT_LOG2_MAX-1:0] pass_address,
    output logic [ TONE_WORD_W-1:0] pass_data
);

  localparam int unsigned WORDS = 1 << FFT_LOG2_MAX;

  logic [TONE_WORD_W-1:0] bank_data    [2];
  logic                   pass_bank_q;
  logic                   pilot_bank_q;

  // Give the pilot fit the bank just written
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_pilot;
    assign bank_pilot = pilot_read && pilot_bank == 1'(bank);
    kd_ram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(TONE_WORD_W)
    ) u_buffer (
        .clk(clk),
        .write_enable(enable && write_valid && write_bank == 1'(bank)),
        .write_address(write_address),
        .write_data({write_im, write_re, write_csi}),
        .read_enable(bank_pilot || (pass_read && pass_bank == 1'(bank))),
        .read_address(bank_pilot ? pilot_address : pass_address),
        .read_data(bank_data[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      pass_bank_q  <= pass_bank;
      pilot_bank_q <= pilot_bank;
    end
  end

  assign pass_data  = bank_data[pass_bank_q];
  assign pilot_data = bank_data[pilot_bank_q];

endmodule
