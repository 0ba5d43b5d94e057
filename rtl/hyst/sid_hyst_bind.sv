bind sid_hyst sid_hyst_checker u_sid_hyst_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .armed(armed_q),
    .disarm(disarm),
    .limited(limited),
    .sample_event(events.sample_event[AXIS]),
    .valid(sw.valid[AXIS]),
    .state(sw.state[AXIS]),
    .dwell(dwell),
    .rate_period(rate_period),
    .tokens(u_limit.tokens),
    .capacity(u_limit.capacity),
    .level_alpha(level_alpha_q),
    .level_beta(level_beta_q)
);
