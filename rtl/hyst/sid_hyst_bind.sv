bind sid_hyst sid_hyst_checker u_sid_hyst_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .armed(armed_q),
    .disarm(disarm),
    .law(mode.law),
    .sample_event(events.sample_event[AXIS]),
    .valid(sw.valid[AXIS]),
    .state(sw.state[AXIS]),
    .dwell(dwell),
    .rate_period(rate_period),
    .burst(burst),
    .status_tokens(cfg.hyst_status[AXIS][0][23:16]),
    .status_limited(cfg.hyst_status[AXIS][0][4]),
    .level_alpha(level_alpha_q),
    .level_beta(level_beta_q)
);
