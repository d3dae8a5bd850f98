// Detector checker binding

bind kd_det kd_det_check #(
    .WORD_ADDR_W  (WORD_ADDR_W),
    .WORD_NUMBER_W(WORD_NUMBER_W),
    .RISE_W       (RISE_W)
) u_kd_det_check (
    .clk(clk),
    .rst_n(rst_n),
    .enable(unit.enable),
    .restart(restart),
    .detect(report.detect),
    .ready(report.ready),
    .sum_valid(sum_valid),
    .sum_complete(sum_complete),
    .early_valid(early_valid),
    .sums_known(!$isunknown({corr_re, corr_im, power})),
    .rise_known(!$isunknown(early_reference)),
    .early_reference(early_reference),
    .qualified(u_peak.check_valid && u_peak.check_correlated),
    .qualified_power_low(u_peak.check_power < u_peak.least_power),
    .peak_power_low(u_peak.peak_power < u_peak.least_power),
    .request(ring.request),
    .word_address(ring.word_address),
    .grant(ring.grant),
    .read_valid(ring.read_valid),
    .return_expected(return2_valid),
    .read_distance(newest_word - (fetch_word - tap_offset[request_tap])),
    .angle_start(u_peak.cordic_start),
    .angle_valid(u_peak.cordic_valid)
);
