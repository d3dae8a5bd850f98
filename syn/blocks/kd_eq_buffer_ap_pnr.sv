// Equalizer buffer layout block, access point build
// Written by syn/gen_blocks.py from rtl/eq/kd_eq.sv, not by hand

module kd_eq_buffer_ap_pnr
  import kd_pkg::*;
#(
    localparam int unsigned FFT_LOG2_MAX = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          enable,
    input  logic                          write_valid,
    input  logic                          write_bank,
    input  logic [FFT_LOG2_MAX-1:0]       write_address,
    input  logic signed [EQ_W-1:0]        write_re,
    input  logic signed [EQ_W-1:0]        write_im,
    input  logic [CSI_W-1:0]              write_csi,
    input  logic                          pilot_read,
    input  logic                          pilot_bank,
    input  logic [FFT_LOG2_MAX-1:0]       pilot_address,
    output logic [(2 * EQ_W + CSI_W)-1:0] pilot_data,
    input  logic                          pass_read,
    input  logic                          pass_bank,
    input  logic [FFT_LOG2_MAX-1:0]       pass_address,
    output logic [(2 * EQ_W + CSI_W)-1:0] pass_data
);

  kd_eq_buffer #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_buffer (
      .clk(clk),
      .enable(enable),
      .write_valid(write_valid),
      .write_bank(write_bank),
      .write_address(write_address),
      .write_re(write_re),
      .write_im(write_im),
      .write_csi(write_csi),
      .pilot_read(pilot_read),
      .pilot_bank(pilot_bank),
      .pilot_address(pilot_address),
      .pilot_data(pilot_data),
      .pass_read(pass_read),
      .pass_bank(pass_bank),
      .pass_address(pass_address),
      .pass_data(pass_data)
  );

endmodule
