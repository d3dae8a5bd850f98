// Placeholder for kd_ctl

module kd_ctl
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned MAX_MCS = 9,
    parameter int unsigned FFT_LOG2_MAX = 8,
    parameter int unsigned VIT_LAYERS = 2
)
(
    input logic clk,
    input logic rst_n,
    input  logic                    adc_valid[CHAINS],
    input  logic signed [ADC_W-1:0] adc_re[CHAINS],
    input  logic signed [ADC_W-1:0] adc_im[CHAINS],
    kd_sample_if.src samples,
    kd_apb_if.slave apb,
    kd_unit_if.ctl agc_unit,
    kd_unit_if.ctl ring_unit,
    kd_unit_if.ctl det_unit,
    kd_unit_if.ctl sync_unit,
    kd_unit_if.ctl fft_unit,
    kd_unit_if.ctl chest_unit,
    kd_unit_if.ctl eq_unit,
    kd_unit_if.ctl demap_unit,
    kd_unit_if.ctl dint_unit,
    kd_unit_if.ctl vit_unit,
    kd_unit_if.ctl sig_unit,
    kd_unit_if.ctl mpdu_unit,
    kd_agc_if.ctl agc,
    kd_det_if.sink detection,
    kd_sync_if.sink sync_status,
    kd_sig_if.sink sig_result,
    kd_eq_status_if.sink eq_status,
    kd_event_if.ctl sig_event,
    kd_event_if.ctl mpdu_event,
    kd_table_if.ctl tables,
    output kd_cfg_t cfg,
    output logic rx_start,
    output logic rx_end,
    output kd_end_e rx_end_reason,
    output logic rxv_sig_valid,
    output logic rxv_quality_valid,
    output kd_rxv_t rxv,
    output logic cca_busy,
    output logic irq
);

endmodule
