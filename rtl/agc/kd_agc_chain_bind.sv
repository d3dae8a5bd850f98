// Gain loop checker binding of one chain

bind kd_agc_chain kd_agc_chain_check u_kd_agc_chain_check (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .flush(flush),
    .agc_enable(agc_enable),
    .freeze(freeze),
    .decide(decide),
    .backoff(backoff_due),
    .acquiring(acquire_count != '0),
    .starting(start_active),
    .gain(gain),
    .next_gain(next_gain),
    .sample_gain_low(sample_gain_low),
    .sample_gain_high(sample_gain_high)
);
