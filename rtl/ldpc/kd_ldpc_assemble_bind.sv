// LDPC assembly checker binding

bind kd_ldpc_assemble kd_ldpc_assemble_check #(
    .LINES(LINES)
) u_kd_ldpc_assemble_check (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .flush(flush),
    .ppdu_open(ppdu_open),
    .place(place),
    .hold_count(beat_count),
    .placed_count(chain_used[SEGMENTS]),
    .placed_to_end(chain[SEGMENTS].done),
    .next_range_info(!chain[SEGMENTS].next || chain[SEGMENTS].range == '0),
    .later_runs_at_lane_zero((!segment[1].valid || segment[1].lane == '0) &&
                             (!segment[2].valid || segment[2].lane == '0) &&
                             (!segment[3].valid || segment[3].lane == '0)),
    .place_info(counts.info),
    .place_parity(counts.parity),
    .place_repeat(counts.repeats),
    .bank_free(bank_free),
    .sealed(sealed),
    .fill_write(fill_write),
    .write_repeated(write_repeat),
    .fill_lanes(fill_lanes),
    .fill_read(fill_read),
    .line_value(write_value),
    .codeword_complete(codeword_complete),
    .constants_done(constants_done)
);
