// Detector layout block, access point build
// Written by syn/gen_blocks.py from rtl/top/kd_rx_core.sv, not by hand

module kd_det_ap_pnr
  import kd_pkg::*;
#(
    localparam int unsigned CHAINS = 2,
    localparam kd_bw_e MAX_BW = BW_8MHZ,
    localparam int unsigned RING_LOG2 = 10,
    localparam int unsigned RING_WORD_ADDR_W = RING_LOG2 - 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        unit_enable,
    input  logic                        unit_flush,
    input  logic [TAG_W-1:0]            unit_tag,
    output logic                        unit_idle,
    input  kd_cfg_t                     cfg,
    input  logic                        samples_valid,
    input  logic signed [ADC_W-1:0]     samples_re[CHAINS],
    input  logic signed [ADC_W-1:0]     samples_im[CHAINS],
    input  logic [INDEX_W-1:0]          samples_index,
    input  logic [ GAIN_W-1:0]          agc_sample_gain_low[CHAINS],
    input  logic [ GAIN_W-1:0]          agc_sample_gain_high[CHAINS],
    output logic                        ring_request,
    output logic [RING_WORD_ADDR_W-1:0] ring_word_address,
    input  logic                        ring_grant,
    input  logic                        ring_read_valid,
    input  logic [(4 * 2 * ADC_W)-1:0]  ring_read_data[CHAINS],
    output logic                        report_detect,
    output logic [INDEX_W-1:0]          report_stf_end,
    output logic signed [CFO_W-1:0]     report_coarse_cfo,
    output logic [15:0]                 report_metric,
    output logic                        report_ready
);

  kd_unit_if unit ();
  kd_sample_if #(.CHAINS(CHAINS)) samples ();
  kd_agc_if #(.CHAINS(CHAINS)) agc ();
  kd_ring_rd_if #(
      .CHAINS(CHAINS),
      .WORD_ADDR_W(RING_WORD_ADDR_W)
  ) ring ();
  kd_det_if report ();

  // Flatten the interfaces onto the block pins
  assign unit.enable = unit_enable;
  assign unit.flush = unit_flush;
  assign unit.tag = unit_tag;
  assign unit_idle = unit.idle;

  assign samples.valid = samples_valid;
  assign samples.re = samples_re;
  assign samples.im = samples_im;
  assign samples.index = samples_index;

  assign agc.sample_gain_low = agc_sample_gain_low;
  assign agc.sample_gain_high = agc_sample_gain_high;

  assign ring_request = ring.request;
  assign ring_word_address = ring.word_address;
  assign ring.grant = ring_grant;
  assign ring.read_valid = ring_read_valid;
  assign ring.read_data = ring_read_data;

  assign report_detect = report.detect;
  assign report_stf_end = report.stf_end;
  assign report_coarse_cfo = report.coarse_cfo;
  assign report_metric = report.metric;
  assign report_ready = report.ready;

  kd_det #(
      .CHAINS(CHAINS),
      .MAX_BW(MAX_BW),
      .RING_LOG2(RING_LOG2)
  ) u_det (
      .clk(clk),
      .rst_n(rst_n),
      .unit(unit),
      .cfg(cfg),
      .samples(samples),
      .agc(agc),
      .ring(ring),
      .report(report)
  );

endmodule
