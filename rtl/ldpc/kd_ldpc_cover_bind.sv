// LDPC cover point binding

bind kd_ldpc kd_ldpc_cover #(
    .COLUMNS(COLUMNS)
) u_kd_ldpc_cover (
    .clk(clk),
    .rst_n(rst_n),
    .enable(unit.enable),
    .flush(unit.flush),
    .ppdu_start(ppdu_start),
    .ctx_params(sig_result.ctx.ldpc_params),
    .ctx_n_sym(sig_result.ctx.n_sym),
    .ctx_n_dbps(sig_result.ctx.n_dbps),
    .ppdu_open(ppdu_open),
    .in_valid(in.valid),
    .in_ready(in.ready),
    .bank_free(bank_free),
    .fill_write(fill_write),
    .write_beat(u_assemble.bypass),
    .write_constant(u_assemble.write_constant),
    .write_repeat(u_assemble.write_repeat),
    .decode_start(core_start),
    .length(length),
    .rate(rate),
    .slot_write(u_core.u_decode.slot_write),
    .iteration_stop(u_core.u_decode.iteration_stop),
    .iteration_ok(u_core.u_decode.iteration_ok),
    .stop_iteration(u_core.u_decode.write_iteration),
    .job_cap(u_core.u_decode.job_cap),
    .check_end(u_core.u_decode.check_end),
    .check_failed(u_core.u_decode.layer_failed)
);
