bind sid_rdc sid_rdc_checker #(
    .DEPTH(QUEUE_DEPTH),
    .LAST_STEP(LAST_STEP),
    .COUNT_W($clog2(QUEUE_DEPTH + 1))
) u_sid_rdc_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .on({obs_run, cfg.res_on}),
    .arrive({obs_take & obs_run, res.valid & cfg.res_on}),
    .push(u_service.push),
    .start(job_start),
    .start_src(job_start_src),
    .serve_valid(serve_valid),
    .serve_src(serve_src),
    .job_src(job_src),
    .scan_src(scan_q),
    .update_valid(res.update_valid),
    .update_obs(res.update_obs),
    .update_res(res.update_res),
    .queue_count(u_service.count_q),
    .queue_kept(u_service.base),
    .job_busy(job_busy),
    .res_busy(pm.res_busy),
    .exc(res_exc_o),
    .exc_en(res_exc_en_o)
);
