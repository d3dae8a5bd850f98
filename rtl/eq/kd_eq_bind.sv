// Equalizer checker binding

bind kd_eq kd_eq_check #(
    .OUT_W(2 * kd_pkg::EQ_W + kd_pkg::CSI_W + kd_pkg::SCALE_W + 2)
) u_kd_eq_check (
    .clk(clk),
    .rst_n(rst_n),
    .enable(unit.enable),
    .flush(unit.flush),
    .symbol_start(u_combine.symbol_start),
    .pipeline_busy(pipeline_busy),
    .buffer_write(unit.enable && scaled_valid),
    .buffer_last(scaled_last),
    .write_bank(write_bank),
    .fit_busy(u_schedule.fit_busy),
    .fit_bank(fit_bank),
    .pending(u_schedule.pending),
    .pending_bank(pending_bank),
    .reorder_busy(reorder_busy),
    .reorder_bank(reorder_bank),
    .pass_in_flight(u_reorder.in_flight != '0),
    .data_fit_start(pilot_start && !fit_sig),
    .context_known(u_schedule.context_known),
    .context_match(sig_result.ctx.tag == fit_tag.tag),
    .read_enable(weights.read_enable),
    .estimate_ready(weights.estimate_ready),
    .queue_fit(queue_fit),
    .queue_sig(fit_sig),
    .scale_ready(u_schedule.scale_ready),
    .pass_start(reorder_start),
    .scale_load(scale_load),
    .beat_push(u_reorder.fifo_push),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_payload({out.re, out.im, out.csi, out.scale, out.sig_mode, out.symbol_last})
);
