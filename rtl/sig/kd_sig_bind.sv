// SIG parser checker binding

bind kd_sig kd_sig_check u_kd_sig_check (
    .clk(clk),
    .rst_n(rst_n),
    .enable(unit.enable),
    .flush(unit.flush),
    .idle(unit.idle),
    .offset_seen(offset_seen),
    .offset(offset),
    .offset_tag(offset_tag),
    .done(result.done),
    .crc_ok(result.crc_ok),
    .supported(result.supported),
    .id_match(result.id_match),
    .end_valid(result.end_valid),
    .ctx_tag(result.ctx.tag),
    .ctx_n_sym(result.ctx.n_sym),
    .ctx_n_dbps(result.ctx.n_dbps),
    .ctx_n_data_bits(result.ctx.n_data_bits),
    .ctx_ldpc(result.ctx.ldpc),
    .ctx_rate(result.ctx.rate),
    .ldpc_params(result.ctx.ldpc_params),
    .event_valid(event_out.valid),
    .event_code(event_out.event_code),
    .event_tag(event_out.tag)
);
