bind sid_pm sid_pm_checker u_sid_pm_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .presetn_i(presetn_i),
    .en_dp(pm.en_dp),
    .en_cordic(pm.en_cordic),
    .en_axis(pm.en_axis),
    .en_cap(pm.en_cap),
    .dp_request(pm.dp_request),
    .dp_busy(pm.dp_busy),
    .parked(pm.parked),
    .park_stop(pm.park_stop),
    .parked_state(state_q == PARK_PARKED),
    .evt_parked(cfg.evt_parked),
    .req_valid(angle.req_valid),
    .cordic_busy(pm.cordic_busy),
    .cap_busy(pm.cap_busy)
);
