// Sample ring checker binding

bind kd_ring kd_ring_check #(
    .WORD_ADDR_W(WORD_ADDR_W)
) u_kd_ring_check (
    .clk(clk),
    .rst_n(rst_n),
    .enable(unit.enable),
    .sample_valid(samples.valid),
    .write_pending(write_pending),
    .det_request(det_port.request),
    .det_grant(det_port.grant),
    .det_read_valid(det_port.read_valid),
    .cfo_request(cfo_port.request),
    .cfo_address(cfo_port.word_address),
    .cfo_grant(cfo_port.grant),
    .cfo_read_valid(cfo_port.read_valid),
    .burst_request(burst_port.request),
    .burst_address(burst_port.word_address),
    .burst_grant(burst_port.grant),
    .burst_read_valid(burst_port.read_valid)
);
