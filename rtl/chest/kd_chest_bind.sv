// Channel estimator checker binding

bind kd_chest kd_chest_check u_kd_chest_check (
    .clk(clk),
    .rst_n(rst_n),
    .enable(unit.enable),
    .flush(unit.flush),
    .read_enable(weights.read_enable),
    .read_valid(weights.read_valid),
    .estimate_ready(weights.estimate_ready),
    .offset_valid(timing_offset.valid),
    .weights_write(weights_busy),
    .vector_start(u_front.vector_start),
    .vector_valid(u_front.vector_valid),
    .rotate_start(u_weights.read_q),
    .rotate_valid(u_weights.rotate_valid[0]),
    .recip_start(u_weights.recip_in_valid),
    .recip_valid(u_weights.recip_out_valid)
);
