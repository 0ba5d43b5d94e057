bind sid_rdc sid_rdc_checker #(
    .DEPTH  (QUEUE_DEPTH),
    .COUNT_W($clog2(QUEUE_DEPTH + 1))
) u_sid_rdc_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .res_on(cfg.res_on),
    .res_valid(res.valid),
    .serve_valid(serve_valid),
    .serve_res(serve_res),
    .update_valid(res.update_valid),
    .update_res(res.update_res),
    .queue_count(u_service.count_q),
    .queue_kept(u_service.base),
    .job_busy(job_busy),
    .res_busy(pm.res_busy),
    .exc(res_exc_o),
    .exc_en(res_exc_en_o)
);
