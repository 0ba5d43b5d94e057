bind sid_host sid_host_checker u_sid_host_checker (
    .clk_i(clk_i),
    .presetn_i(presetn_i),
    .take(take),
    .ax_ctrl(ax_ctrl),
    .ax_sl_cfg(ax_sl_cfg),
    .commit_write(u_res.commit_write),
    .set_ok(u_res.set_ok_q),
    .set_in_range(u_res.set_in_range),
    .period(cfg.res_period_shadow),
    .set_shadow(cfg.res_set_shadow),
    .sdm_div(sdm_div_q),
    .div_times3(u_res.div_times3_q)
);
