// Clock gate checker binding

bind kd_clock_gate kd_clock_gate_check u_kd_clock_gate_check (
    .clk(clk),
    .enable(enable)
);
