// Gain loop checker binding

bind kd_agc kd_agc_check #(
    .CHAINS (CHAINS),
    .FLOOR_W(FLOOR_W)
) u_kd_agc_check (
    .clk(clk),
    .rst_n(rst_n),
    .enable(unit.enable),
    .agc_enable(cfg.agc_enable),
    .manual_gain(cfg.manual_gain),
    .bw(cfg.bw),
    .freeze(status.freeze),
    .data_phase(status.data_phase),
    .sample_valid(samples.valid),
    .gain(status.gain),
    .energy_busy(status.energy_busy),
    .symbol_power_valid(status.symbol_power_valid),
    .noise_floor_db(status.noise_floor_db),
    .floor_average(floor_acc),
    .floor_full(&floor_blocks)
);
