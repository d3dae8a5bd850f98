// LDPC bank handoff checker binding

bind kd_ldpc kd_ldpc_handoff_check #(
    .COLUMNS(COLUMNS)
) u_kd_ldpc_handoff_check (
    .clk(clk),
    .rst_n(rst_n),
    .enable(unit.enable),
    .flush(unit.flush),
    .bank_free(bank_free),
    .fill_write(fill_write),
    .fill_bank(fill_bank),
    .fill_group(fill_group),
    .complete(codeword_complete),
    .start(core_start),
    .start_bank(start_bank),
    .busy(core_busy),
    .done(core_done),
    .decode_bank(u_core.decode_bank),
    .slot_write({<<{u_core.slot_write}}),
    .drain_ready(drain_ready),
    .drain_bank(drain_bank),
    .drain_load(u_output.load),
    .drained(drained)
);
