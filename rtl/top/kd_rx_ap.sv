// Access-point receiver

module kd_rx_ap
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ADC chain 0
    input  logic              adc0_valid,
    input  logic [ADC_W-1:0]  adc0_i,
    input  logic [ADC_W-1:0]  adc0_q,
    output logic [GAIN_W-1:0] gain0_index,

    // ADC chain 1
    input  logic              adc1_valid,
    input  logic [ADC_W-1:0]  adc1_i,
    input  logic [ADC_W-1:0]  adc1_q,
    output logic [GAIN_W-1:0] gain1_index,

    // MPDU stream
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [AXIS_DATA_W-1:0] m_axis_tdata,
    output logic [AXIS_KEEP_W-1:0] m_axis_tkeep,
    output logic                   m_axis_tlast,
    output logic [    TUSER_W-1:0] m_axis_tuser,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Receive events
    output logic       rx_start,
    output logic       rx_end,
    output logic [2:0] rx_end_reason,
    output logic       cca_busy,
    output logic       irq,

    // Receive vector
    output logic                rxv_sig_valid,
    output logic                rxv_quality_valid,
    output logic [   TAG_W-1:0] rxv_seq,
    output logic [         1:0] rxv_format,
    output logic [         1:0] rxv_bw,
    output logic [   MCS_W-1:0] rxv_mcs,
    output logic [LENGTH_W-1:0] rxv_length,
    output logic                rxv_aggregated,
    output logic                rxv_short_gi,
    output logic [    ID_W-1:0] rxv_id,
    output logic                rxv_uplink,
    output logic                rxv_smoothing,
    output logic                rxv_traveling_pilots,
    output logic [         1:0] rxv_response,
    output logic [  RSSI_W-1:0] rxv_rssi,
    output logic [   CFO_W-1:0] rxv_cfo,
    output logic [   SNR_W-1:0] rxv_snr,
    output logic [   SFO_W-1:0] rxv_sfo
);

  localparam int unsigned CHAINS = 2;

  logic                    adc_valid [CHAINS];
  logic signed [ADC_W-1:0] adc_re    [CHAINS];
  logic signed [ADC_W-1:0] adc_im    [CHAINS];
  logic [GAIN_W-1:0]       gain_index[CHAINS];
  kd_end_e                 end_reason;
  kd_rxv_t                 rxv;

  kd_axis_if axis ();
  kd_apb_if apb ();

  // Map chains
  assign adc_valid[0] = adc0_valid;
  assign adc_re[0] = adc0_i;
  assign adc_im[0] = adc0_q;
  assign gain0_index = gain_index[0];
  assign adc_valid[1] = adc1_valid;
  assign adc_re[1] = adc1_i;
  assign adc_im[1] = adc1_q;
  assign gain1_index = gain_index[1];

  // Map stream
  assign m_axis_tvalid = axis.tvalid;
  assign axis.tready = m_axis_tready;
  assign m_axis_tdata = axis.tdata;
  assign m_axis_tkeep = axis.tkeep;
  assign m_axis_tlast = axis.tlast;
  assign m_axis_tuser = axis.tuser;

  // Map register port
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.paddr = paddr;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  // Map receive vector
  assign rx_end_reason = end_reason;
  assign rxv_seq = rxv.seq;
  assign rxv_format = rxv.sig.fmt;
  assign rxv_bw = rxv.sig.bw;
  assign rxv_mcs = rxv.sig.mcs;
  assign rxv_length = rxv.sig.length;
  assign rxv_aggregated = rxv.sig.aggregation;
  assign rxv_short_gi = rxv.sig.sgi;
  assign rxv_id = rxv.sig.id;
  assign rxv_uplink = rxv.sig.uplink;
  assign rxv_smoothing = rxv.sig.smoothing;
  assign rxv_traveling_pilots = rxv.sig.traveling;
  assign rxv_response = rxv.sig.response;
  assign rxv_rssi = rxv.rssi;
  assign rxv_cfo = rxv.cfo;
  assign rxv_snr = rxv.snr;
  assign rxv_sfo = rxv.sfo;

  kd_rx_core #(
      .CHAINS(CHAINS),
      .MAX_BW(BW_8MHZ),
      .MAX_MCS(9),
      .FFT_LOG2_MAX(8),
      .VIT_LAYERS(2),
      .RING_LOG2(10),
      .LDPC_COLUMNS(4)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_re(adc_re),
      .adc_im(adc_im),
      .gain_index(gain_index),
      .axis(axis),
      .apb(apb),
      .rx_start(rx_start),
      .rx_end(rx_end),
      .rx_end_reason(end_reason),
      .rxv_sig_valid(rxv_sig_valid),
      .rxv_quality_valid(rxv_quality_valid),
      .rxv(rxv),
      .cca_busy(cca_busy),
      .irq(irq)
  );

endmodule
