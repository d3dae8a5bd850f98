// Deinterleaver checker binding

bind kd_dint kd_dint_check #(
    .STEPS(STEPS),
    .DEPTH(DEPTH),
    .COLUMN_W(COLUMN_W),
    .FIFO_COUNT_W(FIFO_COUNT_W)
) u_kd_dint_check (
    .clk(clk),
    .rst_n(rst_n),
    .enable(unit.enable),
    .flush(unit.flush),
    .in_valid(in.valid),
    .in_ready(in.ready),
    .in_count(in.count),
    .in_symbol_last(in.symbol_last),
    .in_sig_mode(in.sig_mode),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_count(out.count),
    .out_sig_mode(out.sig_mode),
    .out_symbol_last(out.symbol_last),
    .out_payload({>>{out.llr_a, out.llr_b}}),
    .write_half_full(half_full[write_half]),
    .write_column(write_column),
    .group_columns(current_group.columns),
    .queue_count(queue_count),
    .beat_loaded(unit.enable && load_out && beat_ready),
    .beat_symbol_last(beat_symbol_last)
);
