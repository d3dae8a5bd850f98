// Viterbi decoder checker binding

bind kd_vit kd_vit_check #(
    .LAYERS(LAYERS),
    .WORD_W(WORD_W),
    .RING_WORDS(RING_WORDS)
) u_kd_vit_check (
    .clk(clk),
    .rst_n(rst_n),
    .flush(unit.flush),
    .in_valid(in.valid),
    .in_ready(in.ready),
    .in_count(in.count),
    .out_valid(out.valid),
    .out_count(out.count),
    .out_sig_mode(out.sig_mode),
    .out_last(out.last),
    .starting(starting),
    .accept(accept),
    .stream_sig(in.sig_mode),
    .ctx_data_bits(sig_result.ctx.n_data_bits),
    .survivor_write(unit.enable && group_valid && !unit.flush),
    .words_written(words_written),
    .survivor_read(read_enable),
    .read_word(u_traceback.issue_word),
    .job_base(u_traceback.job_base),
    .decoded_words(decoded_words),
    .out_words(out_words),
    .clear(unit.enable && clear),
    .narrow_sig(narrow_sig),
    .hold_group(hold_group),
    .group_upper(group_index[0]),
    .write_address(write_address),
    .read_address(read_address)
);
