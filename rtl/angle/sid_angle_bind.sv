bind sid_angle sid_angle_checker u_sid_angle_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid(angle.req_valid),
    .req_wake(angle.req_wake),
    .req_ready(angle.req_ready),
    .req_axis(angle.req_axis),
    .req_pair(angle.req_pair),
    .req_tag(angle.req_tag),
    .req_angle(angle.req_angle),
    .div_start(div_start),
    .div_busy(div_busy),
    .div_done(div_done),
    .sample_event(events.sample_event),
    .job_event(events.job_event),
    .encoder_fault(encoder_fault),
    .busy(angle.busy),
    .parked(pm.parked)
);

bind sid_angle_axis sid_angle_axis_checker #(
    .CPR_W  (CPR_W),
    .EXTRA_W(EXTRA_W)
) u_sid_angle_axis_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ready(ready_q),
    .cpr(cpr_used_q),
    .position(position_q),
    .remaining(remaining_q),
    .one_count(einc_extra_q),
    .count_up(count_up),
    .count_down(count_down),
    .illegal(illegal),
    .illegal_check(illegal_check_i),
    .illegal_flag(illegal_flag_q),
    .restart(restart),
    .index_edge(index_edge),
    .index_seen(index_seen),
    .check_pass(check_pass),
    .check_fail(check_fail),
    .speed_grant(speed_grant_i),
    .speed_inflight(inflight_q),
    .speed_done(speed_done_i),
    .einc_grant(einc_grant_i),
    .einc_pending(einc_pending_q)
);

bind sid_cordic sid_cordic_checker u_sid_cordic_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .en_cordic(pm.en_cordic),
    .cordic_busy(pm.cordic_busy),
    .req_valid(angle.req_valid),
    .req_ready(angle.req_ready),
    .req_axis(angle.req_axis),
    .req_pair(angle.req_pair),
    .req_tag(angle.req_tag),
    .res_valid(angle.res_valid),
    .res_axis(angle.res_axis),
    .res_pair(angle.res_pair),
    .res_tag(angle.res_tag),
    .count(count_q),
    .pop(pop),
    .core_busy(core_busy_q),
    .last_step(last_step),
    .corr_valid(corr_valid_q)
);

bind sid_angle_resolver sid_angle_resolver_checker #(
    .POLE_W(POLE_W)
) u_sid_angle_resolver_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .source(source_i),
    .observe(observe_i),
    .select(select_i),
    .on(on_i),
    .pole_pairs(pole_pairs_i),
    .offset_step(offset_step_q),
    .angle_valid(res.angle_valid),
    .clear(clear),
    .write(write),
    .write_axis(travel_axis_q),
    .theta(theta_o),
    .omega(omega_q),
    .valid(valid_q)
);

bind sid_angle_sensorless sid_angle_sensorless_checker u_sid_angle_sensorless_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .active(active_i),
    .rearm(rearm_i),
    .sample_event(sample_event_i),
    .mode(mode_q),
    .run(run_q),
    .valid(valid_o),
    .lost(lost_q),
    .evt_mode(evt_mode_o),
    .evt_lost(evt_lost_o),
    .offset(offset_q),
    .forced_omega(forced_omega_q)
);
