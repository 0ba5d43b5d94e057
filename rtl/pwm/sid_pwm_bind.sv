bind sid_pwm sid_pwm_checker u_sid_pwm_checker (
    .clk_i(clk_i),
    .clk_axis_i(clk_axis_i),
    .rst_ni(rst_ni),
    .en_axis(pm.en_axis[AXIS]),
    .request(gate_request),
    .running(running_q),
    .dead_high(u_out.dead_high_q),
    .dead_low(u_out.dead_low_q),
    .vref_valid(vref.valid[AXIS]),
    .compares_ready(compares_ready),
    .count(count_q),
    .period(period_q),
    .rising(rising_q),
    .turning(turning_q),
    .changeover(u_out.changeover_q),
    .hyst(u_out.hyst_q)
);
