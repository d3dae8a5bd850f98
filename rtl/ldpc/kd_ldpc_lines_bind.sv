// LDPC bank column group checker binding

bind kd_ldpc_lines kd_ldpc_lines_check u_kd_ldpc_lines_check (
    .clk(clk),
    .enable(enable),
    .decoding(decoding),
    .write(write),
    .write_line(write_line),
    .line_a(line_a),
    .line_b(line_b)
);
