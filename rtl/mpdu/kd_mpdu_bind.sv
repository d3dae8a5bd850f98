// MPDU unit checker binding

bind kd_mpdu kd_mpdu_check u_kd_mpdu_check (
    .clk(clk),
    .rst_n(rst_n),
    .enable(unit.enable),
    .flush(unit.flush),
    .idle(unit.idle),
    .tvalid(axis.tvalid),
    .tready(axis.tready),
    .tdata(axis.tdata),
    .tkeep(axis.tkeep),
    .tlast(axis.tlast),
    .tuser(axis.tuser),
    .ppdu_start(ppdu_start),
    .framer_active(u_deagg.ppdu_active),
    .write_valid(write_valid),
    .write_last(write_beat.last),
    .rollback(rollback),
    .write_pointer(u_buffer.write_pointer),
    .commit_pointer(u_buffer.commit_pointer),
    .read_pointer(u_buffer.read_pointer),
    .fifo_push(u_buffer.read_returning),
    .fifo_full(u_buffer.fifo_full),
    .event_valid(event_out.valid),
    .event_code(event_out.event_code),
    .event_tag(event_out.tag),
    .ppdu_tag(u_deagg.ppdu_tag)
);
