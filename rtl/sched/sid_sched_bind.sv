bind sid_sched sid_sched_checker u_sid_sched_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .job_issue(job.issue),
    .job_kind(job.kind),
    .job_init(job.init),
    .job_hold(job.hold),
    .job_busy(job.busy),
    .en_dp(pm.en_dp),
    .park_stop(pm.park_stop),
    .parked(pm.parked),
    .job_event(events.job_event),
    .axis_enable(cfg.axis_enable),
    .issue_control(issue_control),
    .skip(skip),
    .refill(refill),
    .apply(cfg.apply)
);
