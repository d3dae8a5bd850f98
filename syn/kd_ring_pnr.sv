// Sample ring layout block

module kd_ring_pnr
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 1,
    parameter int unsigned RING_LOG2 = 9,
    localparam int unsigned WORD_ADDR_W = RING_LOG2 - 2,
    localparam int unsigned WORD_W = 8 * ADC_W
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               unit_enable,
    input  logic                               unit_flush,
    input  logic [      TAG_W-1:0]             unit_tag,
    output logic                               unit_idle,
    input  logic                               sample_valid,
    input  logic [     CHAINS-1:0][ ADC_W-1:0] sample_re,
    input  logic [     CHAINS-1:0][ ADC_W-1:0] sample_im,
    input  logic [    INDEX_W-1:0]             sample_index,
    input  logic                               det_request,
    input  logic [WORD_ADDR_W-1:0]             det_word_address,
    output logic                               det_grant,
    output logic                               det_read_valid,
    output logic [     CHAINS-1:0][WORD_W-1:0] det_read_data,
    input  logic                               cfo_request,
    input  logic [WORD_ADDR_W-1:0]             cfo_word_address,
    output logic                               cfo_grant,
    output logic                               cfo_read_valid,
    output logic [     CHAINS-1:0][WORD_W-1:0] cfo_read_data,
    input  logic                               burst_request,
    input  logic [WORD_ADDR_W-1:0]             burst_word_address,
    output logic                               burst_grant,
    output logic                               burst_read_valid,
    output logic [     CHAINS-1:0][WORD_W-1:0] burst_read_data
);

  kd_unit_if unit ();
  kd_sample_if #(.CHAINS(CHAINS)) samples ();
  kd_ring_rd_if #(
      .CHAINS(CHAINS),
      .WORD_ADDR_W(WORD_ADDR_W)
  ) det_port ();
  kd_ring_rd_if #(
      .CHAINS(CHAINS),
      .WORD_ADDR_W(WORD_ADDR_W)
  ) cfo_port ();
  kd_ring_rd_if #(
      .CHAINS(CHAINS),
      .WORD_ADDR_W(WORD_ADDR_W)
  ) burst_port ();

  // Flatten the interfaces onto the block pins
  assign unit.enable = unit_enable;
  assign unit.flush = unit_flush;
  assign unit.tag = unit_tag;
  assign unit_idle = unit.idle;

  assign samples.valid = sample_valid;
  assign samples.index = sample_index;

  assign det_port.request = det_request;
  assign det_port.word_address = det_word_address;
  assign det_grant = det_port.grant;
  assign det_read_valid = det_port.read_valid;

  assign cfo_port.request = cfo_request;
  assign cfo_port.word_address = cfo_word_address;
  assign cfo_grant = cfo_port.grant;
  assign cfo_read_valid = cfo_port.read_valid;

  assign burst_port.request = burst_request;
  assign burst_port.word_address = burst_word_address;
  assign burst_grant = burst_port.grant;
  assign burst_read_valid = burst_port.read_valid;

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    assign samples.re[chain] = sample_re[chain];
    assign samples.im[chain] = sample_im[chain];
    assign det_read_data[chain] = det_port.read_data[chain];
    assign cfo_read_data[chain] = cfo_port.read_data[chain];
    assign burst_read_data[chain] = burst_port.read_data[chain];
  end

  kd_ring #(
      .CHAINS(CHAINS),
      .RING_LOG2(RING_LOG2)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .unit(unit),
      .samples(samples),
      .det_port(det_port),
      .cfo_port(cfo_port),
      .burst_port(burst_port)
  );

endmodule
