bind sid_dp sid_dp_checker u_sid_dp_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .issue(job.issue),
    .busy(job.busy),
    .done(job.done),
    .isolate_dp(pm.isolate_dp),
    .vref_valid(vref_valid_q),
    .rec_valid(rec_valid_q),
    .hold(hold_q),
    .running(running),
    .issue_op(issue_op),
    .instr(instr),
    .op_a_high(op_a_high_q),
    .op_a_low(op_a_low_q),
    .op_b(op_b_q),
    .write_valid(ad_valid_q)
);
