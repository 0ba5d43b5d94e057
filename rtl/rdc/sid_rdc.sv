module sid_rdc
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    output logic res_exc_o,
    output logic res_exc_en_o,
    sid_cfg_if.rdc cfg,
    sid_pm_if.rdc pm,
    sid_res_if.rdc res,
    sid_obs_if.rdc obs
);

  localparam int QUEUE_DEPTH = RDC_QUEUE_DEPTH;
  localparam int LAST_STEP = 30;
  localparam int STEP_W = $clog2(LAST_STEP + 1);
  localparam int DT_W = 24;
  localparam logic [RDC_SRC_W-1:0] LAST_SRC = RDC_SRC_W'(NUM_SRC - 1);

  logic running;
  logic [31:0] time_now;
  logic [NUM_RES-1:0] mark;
  logic [31:0] mark_stamp[NUM_RES];
  logic [NUM_RES-1:0] mark_positive;

  // excitation and marks
  sid_rdc_exc u_exc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .res_on_i(cfg.res_on),
      .tick_i(res.tick),
      .div_i(res.div),
      .ampl_i(cfg.res_ampl),
      .period_i(cfg.res_period),
      .period_shadow_i(cfg.res_period_shadow),
      .set_i(cfg.res_set),
      .set_shadow_i(cfg.res_set_shadow),
      .commit_pending_i(cfg.res_commit_pending),
      .apply_o(cfg.res_apply),
      .running_o(running),
      .time_o(time_now),
      .mark_o(mark),
      .mark_stamp_o(mark_stamp),
      .mark_positive_o(mark_positive),
      .exc_o(res_exc_o),
      .exc_en_o(res_exc_en_o)
  );

  assign res.mark = mark;

  // observer entries: the sample scaled to 2^-19 per unit, the stamp from the age
  localparam int OBS_SHIFT = WIDE_W - SAMPLE_W;

  logic [NUM_OBS-1:0] obs_on;
  logic [NUM_OBS-1:0] obs_take;
  logic [31:0] obs_stamp[NUM_OBS];
  sid_sample_t obs_sin_q[NUM_OBS];
  sid_sample_t obs_cos_q[NUM_OBS];

  // The angle unit registers obs_run, so it falls a cycle after its axis stops being active. The
  // slot stops with the sensorless enable condition itself, in a cycle that en_res still clocks
  // from the cycle before, and that edge clears its VALID.
  assign obs_on = res.obs_run & cfg.sensorless & cfg.axis_enable & ~{NUM_OBS{pm.parked}};

  always_comb begin
    for (int s = 0; s < NUM_OBS; s++) begin
      obs_take[s]  = obs.valid && (obs.axis == AXIS_W'(s));
      obs_stamp[s] = time_now - 32'(obs.age);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_OBS; s++) begin
        obs_sin_q[s] <= '0;
        obs_cos_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_OBS; s++) begin
        if (obs_take[s] && obs_on[s]) begin
          obs_sin_q[s] <= SAMPLE_W'(obs.e_beta >>> OBS_SHIFT);
          obs_cos_q[s] <= SAMPLE_W'(obs.e_alpha >>> OBS_SHIFT);
        end
      end
    end
  end

  // arrival queue and job control
  logic job_start;
  logic [RDC_SRC_W-1:0] job_start_src;
  logic job_busy;
  logic [STEP_W-1:0] job_step;
  logic [RDC_SRC_W-1:0] job_src;
  logic [31:0] job_stamp;
  logic job_positive;
  logic [1:0] job_rail;
  logic job_finish;
  logic serve_valid;
  logic serve_update;
  logic [RDC_SRC_W-1:0] serve_src;
  logic service_busy;
  logic service_obs_busy;

  sid_rdc_service #(
      .NUM_MARKED(NUM_RES),
      .NUM_DIRECT(NUM_OBS),
      .DEPTH(QUEUE_DEPTH),
      .STAMP_W(32),
      .LAST_STEP(LAST_STEP)
  ) u_service (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .on_i({obs_on, cfg.res_on}),
      .mark_i(mark),
      .mark_stamp_i(mark_stamp),
      .mark_positive_i(mark_positive),
      .valid_i(res.valid),
      .settled_i(res.settled),
      .rail_i(res.rail),
      .direct_valid_i(obs_take),
      .direct_stamp_i(obs_stamp),
      .job_start_o(job_start),
      .job_start_src_o(job_start_src),
      .job_busy_o(job_busy),
      .job_step_o(job_step),
      .job_src_o(job_src),
      .job_stamp_o(job_stamp),
      .job_positive_o(job_positive),
      .job_rail_o(job_rail),
      .job_finish_o(job_finish),
      .serve_valid_o(serve_valid),
      .serve_update_o(serve_update),
      .serve_src_o(serve_src),
      .busy_o(service_busy),
      .direct_busy_o(service_obs_busy)
  );

  // The job copies its observer sample when it starts, because an entry of the same slot can
  // arrive in that cycle and overwrite the slot's sample before the engine takes it.
  sid_sample_t job_obs_sin_q;
  sid_sample_t job_obs_cos_q;
  logic [AXIS_W-1:0] start_slot;

  assign start_slot = AXIS_W'(job_start_src - RDC_SRC_W'(NUM_RES));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      job_obs_sin_q <= '0;
      job_obs_cos_q <= '0;
    end else if (job_start && (job_start_src >= RDC_SRC_W'(NUM_RES))) begin
      job_obs_sin_q <= obs_sin_q[start_slot];
      job_obs_cos_q <= obs_cos_q[start_slot];
    end
  end

  // per-source state; pairs for the DC check exist for resolvers only
  sid_angle_t theta[NUM_SRC];
  sid_omega_t omega[NUM_SRC];
  logic [31:0] last_stamp[NUM_SRC];
  logic [NUM_SRC-1:0] stale;
  logic [NUM_SRC-1:0] first;
  logic [NUM_SRC-1:0] restart;
  logic [NUM_RES-1:0] slot_busy;
  logic [NUM_SRC-1:0] stale_set;
  logic [NUM_RES-1:0] pair_open;
  sid_sample_t pair_sin[NUM_RES];
  sid_sample_t pair_cos[NUM_RES];
  logic [NUM_RES-1:0] angle_valid;
  logic [NUM_RES-1:0] fault_level;
  logic [NUM_RES-1:0] evt_valid;
  logic [NUM_OBS-1:0] obs_valid;

  // tracking arithmetic
  sid_angle_t result_theta;
  sid_omega_t result_omega;
  sid_angle_t result_psi;
  logic [SAMPLE_W-1:0] result_mag;
  sid_wide_t result_error;
  logic [RES_FAULT_W-1:0] result_fail;
  logic result_track_over;
  logic result_dc_check;
  sid_word_t result_dc;
  logic [RES_AGE_W-1:0] result_age;
  sid_sample_t result_sin;
  sid_sample_t result_cos;

  sid_rdc_engine #(
      .LAST_STEP(LAST_STEP)
  ) u_engine (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_busy_i(job_busy),
      .job_step_i(job_step),
      .job_src_i(job_src),
      .job_stamp_i(job_stamp),
      .job_positive_i(job_positive),
      .job_rail_i(job_rail),
      .time_i(time_now),
      .data_sin_i(res.data_sin),
      .data_cos_i(res.data_cos),
      .obs_sin_i(job_obs_sin_q),
      .obs_cos_i(job_obs_cos_q),
      .res_cfg_i(cfg.res_cfg),
      .obs_cfg_i(cfg.obs_cfg),
      .theta_i(theta),
      .omega_i(omega),
      .last_stamp_i(last_stamp),
      .stale_i(stale),
      .first_i(first),
      .restart_i(restart),
      .pair_open_i(pair_open),
      .pair_sin_i(pair_sin),
      .pair_cos_i(pair_cos),
      .theta_o(result_theta),
      .omega_o(result_omega),
      .psi_o(result_psi),
      .mag_o(result_mag),
      .error_o(result_error),
      .fail_o(result_fail),
      .track_over_o(result_track_over),
      .dc_check_o(result_dc_check),
      .dc_o(result_dc),
      .age_o(result_age),
      .sin_o(result_sin),
      .cos_o(result_cos)
  );

  // result of the finished job, held from the cycle of its update
  sid_angle_t update_theta_q;
  sid_omega_t update_omega_q;
  sid_angle_t update_psi_q;
  logic [SAMPLE_W-1:0] update_mag_q;
  sid_wide_t update_error_q;
  logic [RES_FAULT_W-1:0] update_fail_q;
  logic update_track_over_q;
  logic update_dc_check_q;
  sid_word_t update_dc_q;
  logic [RES_AGE_W-1:0] update_age_q;
  sid_sample_t update_sin_q;
  sid_sample_t update_cos_q;
  logic update_positive_q;
  logic [31:0] update_stamp_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      update_theta_q <= '0;
      update_omega_q <= '0;
      update_psi_q <= '0;
      update_mag_q <= '0;
      update_error_q <= '0;
      update_fail_q <= '0;
      update_track_over_q <= 1'b0;
      update_dc_check_q <= 1'b0;
      update_dc_q <= '0;
      update_age_q <= '0;
      update_sin_q <= '0;
      update_cos_q <= '0;
      update_positive_q <= 1'b0;
      update_stamp_q <= '0;
    end else if (job_finish) begin
      update_theta_q <= result_theta;
      update_omega_q <= result_omega;
      update_psi_q <= result_psi;
      update_mag_q <= result_mag;
      update_error_q <= result_error;
      update_fail_q <= result_fail;
      update_track_over_q <= result_track_over;
      update_dc_check_q <= result_dc_check;
      update_dc_q <= result_dc;
      update_age_q <= result_age;
      update_sin_q <= result_sin;
      update_cos_q <= result_cos;
      update_positive_q <= job_positive;
      update_stamp_q <= job_stamp;
    end
  end

  // A stamp older than the dt range marks its source stale, so that a dt across a long run of
  // skips saturates instead of wrapping with the 32-bit time.
  logic [RDC_SRC_W-1:0] scan_q;
  logic scan_stale;

  assign scan_stale = (scan_q <= LAST_SRC) && (time_now - last_stamp[scan_q] >= (1 << DT_W));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (scan_q == RDC_SRC_W'(NUM_SRC - 1))) begin
      scan_q <= '0;
    end else begin
      scan_q <= scan_q + 1'b1;
    end
  end

  always_comb begin
    stale_set = '0;
    stale_set[scan_q] = scan_stale;
  end

  for (genvar r = 0; r < NUM_RES; r++) begin : g_slot
    sid_rdc_slot u_slot (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .on_i(cfg.res_on[r]),
        .channel_fault_i(res.channel_fault[r]),
        .valid_count_i(cfg.res_cfg[r][RES_CFG_TRACK][23:16]),
        .acq_limit_i(cfg.res_cfg[r][RES_CFG_ACQ][15:0]),
        .serve_i(serve_valid && (serve_src == RDC_SRC_W'(r))),
        .update_i(serve_update),
        .positive_i(update_positive_q),
        .stamp_i(update_stamp_q),
        .theta_i(update_theta_q),
        .omega_i(update_omega_q),
        .psi_i(update_psi_q),
        .mag_i(update_mag_q),
        .error_i(update_error_q),
        .fail_i(update_fail_q),
        .track_over_i(update_track_over_q),
        .dc_check_i(update_dc_check_q),
        .dc_i(update_dc_q),
        .sin_i(update_sin_q),
        .cos_i(update_cos_q),
        .stale_set_i(stale_set[r]),
        .theta_o(theta[r]),
        .omega_o(omega[r]),
        .last_stamp_o(last_stamp[r]),
        .stale_o(stale[r]),
        .first_o(first[r]),
        .restart_o(restart[r]),
        .pair_open_o(pair_open[r]),
        .pair_sin_o(pair_sin[r]),
        .pair_cos_o(pair_cos[r]),
        .valid_o(angle_valid[r]),
        .fault_o(fault_level[r]),
        .status_o(cfg.res_status[r]),
        .evt_fault_o(cfg.evt_res_fault[r]),
        .evt_valid_o(evt_valid[r]),
        .busy_o(slot_busy[r])
    );
  end

  // observer slots: no channel fault, no fault level and no events
  for (genvar o = 0; o < NUM_OBS; o++) begin : g_obs
    localparam int SRC = NUM_RES + o;

    logic unused_fault;
    logic [RES_FAULT_W-1:0] unused_evt_fault;
    logic unused_evt_valid;
    logic unused_busy;
    logic unused_pair_open;
    sid_sample_t unused_pair_sin;
    sid_sample_t unused_pair_cos;

    sid_rdc_slot #(
        .OBSERVER(1'b1)
    ) u_slot (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .on_i(obs_on[o]),
        .channel_fault_i(1'b0),
        .valid_count_i(cfg.obs_cfg[o][RES_CFG_TRACK][23:16]),
        .acq_limit_i(cfg.obs_cfg[o][RES_CFG_ACQ][15:0]),
        .serve_i(serve_valid && (serve_src == RDC_SRC_W'(SRC))),
        .update_i(serve_update),
        .positive_i(update_positive_q),
        .stamp_i(update_stamp_q),
        .theta_i(update_theta_q),
        .omega_i(update_omega_q),
        .psi_i(update_psi_q),
        .mag_i(update_mag_q),
        .error_i(update_error_q),
        .fail_i(update_fail_q),
        .track_over_i(update_track_over_q),
        .dc_check_i(1'b0),
        .dc_i('0),
        .sin_i(update_sin_q),
        .cos_i(update_cos_q),
        .stale_set_i(stale_set[SRC]),
        .theta_o(theta[SRC]),
        .omega_o(omega[SRC]),
        .last_stamp_o(last_stamp[SRC]),
        .stale_o(stale[SRC]),
        .first_o(first[SRC]),
        .restart_o(restart[SRC]),
        .pair_open_o(unused_pair_open),
        .pair_sin_o(unused_pair_sin),
        .pair_cos_o(unused_pair_cos),
        .valid_o(obs_valid[o]),
        .fault_o(unused_fault),
        .status_o(cfg.obs_status[o]),
        .evt_fault_o(unused_evt_fault),
        .evt_valid_o(unused_evt_valid),
        .busy_o(unused_busy)
    );
  end

  // updates to the angle unit
  logic serve_obs;
  logic [NUM_SRC-1:0] source_on;

  // the source can turn off in the cycle of its serve pulse, which then gives no update
  assign source_on = {obs_on, cfg.res_on};
  assign serve_obs = serve_src >= RDC_SRC_W'(NUM_RES);
  assign res.update_valid = serve_valid && serve_update &&
      ((serve_src <= LAST_SRC) && source_on[serve_src]);
  assign res.update_obs = serve_obs;
  assign res.update_res = serve_obs ? RES_W'(serve_src - RDC_SRC_W'(NUM_RES)) : RES_W'(serve_src);
  assign res.update_angle = update_theta_q;
  assign res.update_speed = update_omega_q;
  assign res.update_age = update_age_q;
  assign res.angle_valid = angle_valid;
  assign res.fault = fault_level;
  assign res.obs_valid = obs_valid;

  always_comb begin
    cfg.res_state = '0;
    cfg.res_state[RES_STATE_ON_LSB+:NUM_RES] = cfg.res_on;
    cfg.res_state[RES_STATE_VALID_LSB+:NUM_RES] = angle_valid;
    cfg.res_state[RES_STATE_RUNNING] = running;
  end

  assign cfg.evt_res_valid = evt_valid;

  // While a resolver is on the domain runs anyway. After the last one turns off, the clock is kept
  // until its VALID has cleared and the events have pulsed. Observer slots need no term, because a
  // slot stops in a cycle that en_res clocks.
  assign pm.res_busy = service_busy || ((cfg.res_on == '0) && (slot_busy != '0));

  // Work that the park entry waits for. With a resolver on the domain runs in park anyway, so only
  // observer work counts then.
  assign pm.res_work = (obs_take != '0) || service_obs_busy || ((cfg.res_on == '0) && service_busy);

endmodule
