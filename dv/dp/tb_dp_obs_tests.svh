  localparam int OBS_JOBS = 10000;

  // job length of an observer job, cycles from the issue to done, by law and re-seed
  localparam int PI_OBS_LAST = 120;
  localparam int PI_RESEED_LAST = 129;
  localparam int DEADBEAT_OBS_LAST = 153;
  localparam int DEADBEAT_RESEED_LAST = 162;
  localparam int HYST_OBS_LAST = 120;
  localparam int HYST_RESEED_LAST = 131;
  localparam int OBS_LENGTH_BUDGET = 4;
  // cycles from done of an observer job to obs.valid
  localparam int OBS_ENTRY_DELAY = 6;

  localparam real OBS_TOLERANCE = 2.0 / Q15_SCALE;
  localparam real OBS_SPEED_BOUND = 3.0;
  localparam real OBS_SALIENCY_BOUND = 2.0;
  localparam int OBS_FIELDS = 6;
  localparam int AGE_MAX = (1 << OBS_AGE_W) - 1;

  localparam int ENTRY_FIELDS = 2;

  string obs_field_name[OBS_FIELDS] = '{
      "i_hat alpha", "i_hat beta", "e_hat alpha", "e_hat beta", "i_prev alpha", "i_prev beta"
  };
  string entry_field_name[ENTRY_FIELDS] = '{"e_out alpha", "e_out beta"};

  // observer state of the design and the expected state of the running job
  obs_state_t obs_expected;
  obs_state_t obs_before;
  obs_param_t obs_param;
  obs_input_t obs_input;
  sid_wide_t obs_words_before[NUM_AXES][OBS_FIELDS];
  bit obs_job_running;
  int obs_entries;

  // entry of the last observer job: cycles left up to obs.valid, as the design saw done, and
  // the expected content once the job's checks have run
  bit accepted_observe;
  int entry_wait;
  // the job's axis disabled from its issue to the cycle before obs.valid, at issue and at done
  bit entry_drop_next;
  bit entry_dropped;
  int obs_dropped;
  bit entry_modelled;
  logic [AXIS_W-1:0] entry_axis;
  logic [OBS_AGE_W-1:0] entry_age;
  real entry_expected[ENTRY_FIELDS];
  real entry_phi;
  sid_law_e entry_law;

  // figures
  real obs_max_error[OBS_FIELDS];
  real obs_test_max_error[OBS_FIELDS];
  int obs_over[OBS_FIELDS];
  real entry_max_error[ENTRY_FIELDS];
  real entry_test_max_error[ENTRY_FIELDS];
  int entry_over[ENTRY_FIELDS];
  int obs_checked;
  int obs_restarts;
  int obs_reseeds;
  int obs_holds;
  int obs_length_seen[4][2];
  int obs_plain_jobs;
  real obs_max_phi;
  // largest magnitudes before a job: i_hat, e_hat, i_prev, U - P, G2 Ts/Ld, |w (Ld - Lq)| |i_prev|
  real obs_range[6];

  function automatic real obs_state_value(int unsigned axis, int field);
    return wide_value(dut.u_obs.state_q[axis][field]);
  endfunction

  function automatic obs_state_t obs_state_of(int unsigned axis);
    obs_state_t s;
    s.i_hat_a = obs_state_value(axis, 0);
    s.i_hat_b = obs_state_value(axis, 1);
    s.e_hat_a = obs_state_value(axis, 2);
    s.e_hat_b = obs_state_value(axis, 3);
    s.i_prev_a = obs_state_value(axis, 4);
    s.i_prev_b = obs_state_value(axis, 5);
    return s;
  endfunction

  function automatic real obs_field(obs_state_t s, int field);
    case (field)
      0: return s.i_hat_a;
      1: return s.i_hat_b;
      2: return s.e_hat_a;
      3: return s.e_hat_b;
      4: return s.i_prev_a;
      default: return s.i_prev_b;
    endcase
  endfunction

  // inputs of the observer model: the job's Clarke currents and dc link, U and P of the design
  function automatic obs_input_t obs_inputs(sid_ref_job_t job, sid_ref_result_t result);
    obs_input_t in;
    in.i_alpha = result.i_alpha;
    in.i_beta = result.i_beta;
    in.v_link = result.vdc_guarded;
    in.ontime0 = real'(obs_fields.ontime_obs[0]);
    in.ontime1 = real'(obs_fields.ontime_obs[1]);
    in.ontime2 = real'(obs_fields.ontime_obs[2]);
    in.omega_obs = omega_value(obs_fields.omega_obs);
    in.sin_park = trig_value(job.sin_park);
    in.cos_park = trig_value(job.cos_park);
    in.u_d = wide_value(dut.vlast_d_q[job.axis]);
    in.u_q = wide_value(dut.vlast_q_q[job.axis]);
    in.p_d = wide_value(dut.vprev_d_q[job.axis]);
    in.p_q = wide_value(dut.vprev_q_q[job.axis]);
    in.restart = job.restart;
    in.reseed = obs_fields.reseed;
    in.correct = job.law == LAW_PI || job.law == LAW_DEADBEAT;
    return in;
  endfunction

  function automatic int obs_length(sid_ref_job_t job);
    bit reseed;
    reseed = obs_fields.reseed && !job.restart;
    case (job.law)
      LAW_PI: return reseed ? PI_RESEED_LAST : PI_OBS_LAST;
      LAW_DEADBEAT: return reseed ? DEADBEAT_RESEED_LAST : DEADBEAT_OBS_LAST;
      default: return reseed ? HYST_RESEED_LAST : HYST_OBS_LAST;
    endcase
  endfunction

  // issue: the states of every axis and the expected outcome
  function automatic void obs_issue(sid_ref_job_t job, sid_prm_words_t prm,
                                    sid_ref_result_t result, inout int expect_last);
    foreach (obs_words_before[a, k]) obs_words_before[a][k] = dut.u_obs.state_q[a][k];
    obs_job_running = job.kind == JOB_CONTROL && obs_fields.observe;
    if (!obs_job_running) return;
    expect_last = obs_length(job);
    entry_drop_next = disable_from >= 0 && disable_from < expect_last + OBS_ENTRY_DELAY;
    obs_before = obs_state_of(job.axis);
    obs_param = obs_param_of(prm);
    obs_input = obs_inputs(job, result);
    obs_expected = obs_job(obs_before, obs_param, obs_input);
  endfunction

  // done of an observer job as the design takes it, sampled before the edge
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      accepted_observe = 1'b0;
      entry_wait = 0;
      entry_modelled = 1'b0;
      entry_dropped = 1'b0;
    end else begin
      if (entry_wait > 0) entry_wait--;
      if (job_bus.done === 1'b1 && accepted_observe) begin
        entry_wait = OBS_ENTRY_DELAY;
        entry_dropped = entry_drop_next;
      end
      if (job_bus.issue === 1'b1 && job_bus.busy === 1'b0)
        accepted_observe = job_bus.observe === 1'b1 && job_bus.kind == JOB_CONTROL;
    end
  end

  // one entry OBS_ENTRY_DELAY cycles after done of an observer job, none elsewhere; the
  // datapath stays busy for the power manager up to it
  function automatic void obs_monitor();
    real seen[ENTRY_FIELDS];
    real error;
    if (reset_last !== 1'b1) return;
    if (pm_bus.dp_busy !== (job_bus.busy || entry_wait != 0))
      fail($sformatf("pm.dp_busy %b with busy %b, %0d cycles before an observer entry",
                     pm_bus.dp_busy, job_bus.busy, entry_wait));
    if (obs_bus.valid !== (entry_wait == 1 && !entry_dropped)) begin
      fail($sformatf("obs.valid %b, %0d cycles before an observer entry%s", obs_bus.valid,
                     entry_wait, entry_dropped ? " of a job whose axis was disabled" : ""));
      return;
    end
    if (entry_wait == 1 && entry_dropped) begin
      obs_dropped++;
      entry_modelled = 1'b0;
    end
    if (obs_bus.valid !== 1'b1) return;
    obs_entries++;
    if (!entry_modelled) return;
    entry_modelled = 1'b0;
    if (obs_bus.axis !== entry_axis) fail("observer entry of another axis");
    if (obs_bus.age !== entry_age)
      fail($sformatf("observer entry age %0d, expected %0d", obs_bus.age, entry_age));
    seen[0] = wide_value(obs_bus.e_alpha);
    seen[1] = wide_value(obs_bus.e_beta);
    for (int k = 0; k < ENTRY_FIELDS; k++) begin
      error = abs_real(seen[k] - entry_expected[k]);
      if (error * Q15_SCALE > entry_max_error[k]) entry_max_error[k] = error * Q15_SCALE;
      if (error * Q15_SCALE > entry_test_max_error[k]) entry_test_max_error[k] = error * Q15_SCALE;
      if (error > OBS_TOLERANCE) begin
        entry_over[k]++;
        errors++;
        if (accuracy_reports < MAX_REPORTS)
          $display(
              "ERROR: cycle %0d: observer entry %s: expected %.7f, seen %.7f (error %.2f LSB); %s job, axis %0d, phi %.4f",
              cycle, entry_field_name[k], entry_expected[k], seen[k], error * Q15_SCALE,
              law_name(entry_law), entry_axis, entry_phi);
        accuracy_reports++;
      end
    end
  endfunction

  // done: states against the model, and the expected entry
  function automatic void obs_done(sid_ref_job_t job, int done_at);
    real error;
    real expected;
    longint age;
    for (int a = 0; a < NUM_AXES; a++) begin
      for (int k = 0; k < OBS_FIELDS; k++) begin
        if ((!obs_job_running || a != job.axis) &&
            dut.u_obs.state_q[a][k] !== obs_words_before[a][k])
          fail($sformatf("observer state %s of axis %0d changed by a %s job of axis %0d",
                         obs_field_name[k], a, obs_job_running ? "observer" : "plain", job.axis));
      end
    end
    if (!obs_job_running) return;
    if (entry_wait != OBS_ENTRY_DELAY)
      fail($sformatf("observer entry due in %0d cycles after done", entry_wait));
    age = longint'(obs_fields.age) + longint'(done_at) + OBS_ENTRY_DELAY;
    if (age > AGE_MAX) age = AGE_MAX;
    entry_age = OBS_AGE_W'(age);
    entry_axis = AXIS_W'(job.axis);
    entry_law = job.law;
    entry_phi = obs_param.w_scale * obs_param.ts * obs_input.omega_obs;

    // the model's e_hat turned back by phi / 2, phi from the exact parameter words
    obs_entry(obs_expected, obs_param, obs_input, entry_expected[0], entry_expected[1]);
    entry_modelled = 1'b1;
    obs_checked++;
    for (int k = 0; k < OBS_FIELDS; k++) begin
      expected = obs_field(obs_expected, k);
      error = abs_real(obs_state_value(job.axis, k) - expected);
      if (error * Q15_SCALE > obs_max_error[k]) obs_max_error[k] = error * Q15_SCALE;
      if (error * Q15_SCALE > obs_test_max_error[k]) obs_test_max_error[k] = error * Q15_SCALE;
      if (error > OBS_TOLERANCE) begin
        obs_over[k]++;
        errors++;
        if (accuracy_reports < MAX_REPORTS)
          $display(
              "ERROR: cycle %0d: observer %s: expected %.7f, seen %.7f (error %.2f LSB); %s job, axis %0d, restart %0d, re-seed %0d; before %.6f %.6f %.6f %.6f %.6f %.6f",
              cycle, obs_field_name[k], expected, obs_state_value(job.axis, k),
              error * Q15_SCALE, law_name(job.law), job.axis, job.restart, obs_fields.reseed,
              obs_before.i_hat_a, obs_before.i_hat_b, obs_before.e_hat_a, obs_before.e_hat_b,
              obs_before.i_prev_a, obs_before.i_prev_b);
        if (accuracy_reports < MAX_REPORTS) obs_explain();
        accuracy_reports++;
      end
    end

    obs_note_ranges();
    if (job.restart) obs_restarts++;
    else if (obs_fields.reseed) obs_reseeds++;
    else obs_plain_jobs++;
    if (job.hold) obs_holds++;
    obs_length_seen[job.law][obs_fields.reseed && !job.restart] = done_at;
    obs_job_running = 1'b0;
  endfunction

  function automatic void obs_note_ranges();
    real value[6];
    value[0] = $sqrt(obs_before.i_hat_a ** 2 + obs_before.i_hat_b ** 2);
    value[1] = $sqrt(obs_before.e_hat_a ** 2 + obs_before.e_hat_b ** 2);
    value[2] = $sqrt(obs_before.i_prev_a ** 2 + obs_before.i_prev_b ** 2);
    value[3] = $sqrt((obs_input.u_d - obs_input.p_d) ** 2 + (obs_input.u_q - obs_input.p_q) ** 2);
    value[4] = obs_param.g2 * obs_param.ts / obs_param.ld;
    value[5] = abs_real(obs_param.w_scale * obs_input.omega_obs * (obs_param.ld - obs_param.lq)) *
        value[2];
    foreach (value[k]) if (value[k] > obs_range[k]) obs_range[k] = value[k];
  endfunction

  // terms of the job's prediction, for a report
  function automatic void obs_explain();
    real a;
    real phi;
    real v_a;
    real v_b;
    real inv_n;
    a = obs_param.ts / obs_param.ld;
    phi = obs_param.w_scale * obs_param.ts * obs_input.omega_obs;
    inv_n = obs_param.inv_n;
    v_a = obs_input.v_link * (CLARKE_TWO_THIRDS * obs_input.ontime0 * inv_n -
                              CLARKE_ONE_THIRD * (obs_input.ontime1 + obs_input.ontime2) * inv_n);
    v_b = obs_input.v_link * CLARKE_INV_SQRT3 * (obs_input.ontime1 - obs_input.ontime2) * inv_n;
    $display(
        "  G1 %.4f, G2 %.3f, G2 Ts/Ld %.4f, Ts/Ld %.5f, phi %.4f, w (Ld-Lq) %.4f, v %.4f %.4f, N %.1f, share %.4f",
        obs_param.g1, obs_param.g2, obs_param.g2 * a, a, phi, phi / obs_param.ts * (obs_param.ld -
        obs_param.lq), v_a, v_b, 1.0 / inv_n, obs_param.share);
  endfunction

  // stimulus

  // observer gains for a double error pole z: G1 = 1 - z^2 / (1 - R Ts/Ld), G2 = (1 - z)^2 Ld/Ts,
  // so G2 Ts/Ld stays at or below the accuracy condition's 1/2
  function automatic void draw_observer_gains(ref axis_setup_t s);
    sid_ref_machine_t m;
    real z;
    m = machine_of(s.prm);
    z = uniform(1.0 - $sqrt(0.49), 0.95);
    s.prm[PRM_OBS_G1] = coef_noisy(clamp(obs_gain_g1(z, m.interval / m.ind_d,
                                                      m.resistance * m.interval / m.ind_d), 0.0,
                                         1.0));
    s.prm[PRM_OBS_G2] = coef_noisy(obs_gain_g2(z, m.interval / m.ind_d));
  endfunction

  // machine with Ts up to 0.3, so that the angle per interval reaches 0.7 rad at moderate speed
  function automatic void draw_observer_machine(ref axis_setup_t s);
    real interval;
    real ind_d;
    real ind_q;
    if (chance(0.6)) begin
      draw_machine(s);
      return;
    end
    do begin
      interval = log_uniform(0.004, 0.3);
      ind_d = interval * log_uniform(3.0, 170.0);
      ind_q = interval * log_uniform(3.0, 170.0);
    end while (ind_d > 1.5 || ind_q > 1.5 || ind_d < 0.05 || ind_q < 0.05);
    s.prm[PRM_TS] = coef_noisy(interval);
    s.prm[PRM_LD] = coef_noisy(ind_d);
    s.prm[PRM_LQ] = coef_noisy(ind_q);
    s.prm[PRM_R] = coef_noisy(log_uniform(0.004, 0.12));
    s.prm[PRM_PSI] = coef_noisy(uniform(0.3, 1.0));
  endfunction

  function automatic axis_setup_t draw_observer_setup(sid_law_e law);
    axis_setup_t s;
    sid_prm_mode_t mode;
    s = law == LAW_DEADBEAT ? draw_deadbeat_setup() : (law == LAW_PI ? draw_setup() : draw_hyst_setup());
    draw_observer_machine(s);
    mode = sid_prm_mode_t'(s.prm[PRM_MODE]);
    mode.law = law == LAW_HYST_VAR ? (chance(0.5) ? LAW_HYST_VAR : LAW_HYST_LIM) : law;
    s.prm[PRM_MODE] = sid_word_t'(mode);
    if (law != LAW_HYST_VAR) s.prm[PRM_VLIMIT][31:16] = draw_share_field();
    draw_observer_gains(s);
    return s;
  endfunction

  // samples of the alpha and beta currents with a common part
  function automatic void set_currents(ref sid_ref_job_t job, input axis_setup_t s, real i_alpha,
                                       real i_beta, real vdc);
    real zero;
    zero = uniform(-0.05, 0.05);
    job.sample[0] = tb_dp_stimulus::to_sample(s, 0, i_alpha + zero);
    job.sample[1] = tb_dp_stimulus::to_sample(s, 1, -0.5 * i_alpha + 0.5 * SQRT3 * i_beta + zero);
    job.sample[2] = tb_dp_stimulus::to_sample(s, 2, -0.5 * i_alpha - 0.5 * SQRT3 * i_beta + zero);
    job.sample[VDC_CH] = tb_dp_stimulus::to_sample(s, VDC_CH, vdc);
  endfunction

  // observer fields: speed as an angle per interval, on-times of the interval and the age; the
  // saliency voltage |w (Ld - Lq)| |i_prev| stays within OBS_SALIENCY_BOUND
  function automatic void draw_observer_fields(sid_ref_job_t job, axis_setup_t s, real prev);
    sid_ref_machine_t m;
    real wts;
    real phi;
    real largest;
    longint cycles;
    m = machine_of(s.prm);
    wts = coef_value(s.prm[PRM_WSCALE]) * m.interval;
    if (chance(0.3)) phi = uniform(-1.0, 1.0) * clamp(OBS_SPEED_BOUND * m.interval, 0.0, 0.7);
    else phi = clamp(omega_value(job.omega) * wts, -OBS_SPEED_BOUND * m.interval,
                     OBS_SPEED_BOUND * m.interval);
    largest = OBS_SALIENCY_BOUND * m.interval / (abs_real(m.ind_d - m.ind_q) * prev + 1.0e-9);
    phi = clamp(phi, -largest, largest);
    if (chance(0.02)) phi = 0.0;
    obs_fields.omega_obs = omega_encode(phi / wts);
    if (abs_real(phi) > obs_max_phi) obs_max_phi = abs_real(phi);
    cycles = longint'($floor(sid_ref_model::interval_cycles(s.prm)));
    if (cycles > 65535) cycles = 65535;
    for (int k = 0; k < NUM_LEGS; k++)
      obs_fields.ontime_obs[k] = sid_period_t'($urandom_range(0, int'(cycles)));
    obs_fields.age = chance(0.05) ? OBS_AGE_W'(AGE_MAX - $urandom_range(0, 200)) :
        OBS_AGE_W'($urandom_range(0, 4000));
    obs_fields.observe = 1'b1;
    obs_fields.reseed = chance(0.12);
  endfunction

  // A job whose measured current steers the back emf state to a random target, so that the
  // states move over their range while every innovation stays inside the format.
  function automatic sid_ref_job_t draw_observer_job(int unsigned axis, sid_law_e law);
    sid_ref_job_t job;
    sid_ref_result_t probe;
    obs_param_t p;
    obs_param_t free_run;
    obs_state_t st;
    obs_state_t predicted;
    obs_input_t in;
    axis_setup_t s;
    real target_a;
    real target_b;
    real d_a;
    real d_b;
    real i_a;
    real i_b;
    real vdc;
    real magnitude;
    real direction;
    bit ok;
    s = setup[axis];
    p = obs_param_of(s.prm);
    for (int attempt = 0; attempt < 200; attempt++) begin
      job = empty_job(axis);
      job.law = law == LAW_HYST_VAR ? sid_law_e'(s.prm[PRM_MODE][1:0]) : law;
      job.coef_bank = coef_active[axis];
      vdc = chance(0.05) ? uniform(-0.2, prm_q15(s.prm[PRM_VDC_MIN])) : uniform(0.5, 1.2);
      operating_point(job, s, 0.0, 0.0, uniform(0.0, 1.0), vdc, uniform(-1.2, 1.2));
      st = obs_state_of(axis);
      draw_observer_fields(job, s, 1.5 > $sqrt(st.i_prev_a * st.i_prev_a + st.i_prev_b *
                                                 st.i_prev_b) ? 1.5 : 2.0);
      if (chance(0.03)) begin
        job.restart = 1'b1;
        job.init = 1'b1;
      end else if (chance(0.03)) begin
        job.hold = 1'b1;
      end

      // prediction of the design's states with the gains off, then the current that moves e_hat
      // to the target
      probe = model.predict(job, s.prm);
      in = obs_inputs(job, probe);
      free_run = p;
      free_run.g1 = 0.0;
      free_run.g2 = 0.0;
      predicted = obs_job(st, free_run, in);
      magnitude = chance(0.1) ? uniform(0.0, 0.05) : uniform(0.0, 2.5);
      direction = uniform(0.0, TWO_PI);
      target_a = magnitude * $cos(direction);
      target_b = magnitude * $sin(direction);
      d_a = p.g2 > 1.0e-3 ? (predicted.e_hat_a - target_a) / p.g2 : uniform(-0.02, 0.02);
      d_b = p.g2 > 1.0e-3 ? (predicted.e_hat_b - target_b) / p.g2 : uniform(-0.02, 0.02);
      if (job.restart) begin
        i_a = uniform(-1.0, 1.0);
        i_b = uniform(-1.0, 1.0);
      end else begin
        i_a = predicted.i_hat_a + clamp(d_a, -0.5, 0.5);
        i_b = predicted.i_hat_b + clamp(d_b, -0.5, 0.5);
      end

      // back to the measured current by the correction that the job removes
      if (in.correct && !job.restart) begin
        real step_d;
        real step_q;
        step_d = p.share * p.ts / p.ld * (in.u_d - in.p_d);
        step_q = p.share * p.ts / p.lq * (in.u_q - in.p_q);
        i_a += step_d * in.cos_park - step_q * in.sin_park;
        i_b += step_d * in.sin_park + step_q * in.cos_park;
      end
      if ($sqrt(i_a * i_a + i_b * i_b) > 1.4) continue;
      set_currents(job, s, i_a, i_b, vdc);

      // references that keep the law inside its own accuracy conditions
      if (job.law == LAW_PI) begin
        if (job.hold || job.init) begin
          job.id_ref = q15_encode(uniform(-1.0, 0.99));
          job.iq_ref = q15_encode(uniform(-1.0, 0.99));
          ok = in_bounds(model.predict(job, s.prm));
        end else begin
          magnitude = prm_q15(s.prm[PRM_VLIMIT]) * (chance(0.5) ? uniform(0.0, 0.97) : uniform(1.03, 2.0));
          direction = uniform(0.0, TWO_PI);
          ok = aim(job, s.prm, magnitude * $cos(direction), magnitude * $sin(direction));
        end
      end else if (job.law == LAW_DEADBEAT) begin
        magnitude = prm_q15(s.prm[PRM_VLIMIT]) * (chance(0.5) ? uniform(0.0, 0.97) : uniform(1.03, 3.0));
        direction = uniform(0.0, TWO_PI);
        ok = aim_deadbeat(job, s.prm, magnitude * $cos(direction), magnitude * $sin(direction));
      end else begin
        job.id_ref = q15_encode(uniform(-1.0, 0.9999));
        job.iq_ref = q15_encode(uniform(-1.0, 0.9999));
        draw_ontimes(job, s.prm, uniform(0.2, 0.8), uniform(0.0, 0.5));
        ok = 1'b1;
      end
      if (ok) return job;
    end
    $fatal(1, "no observer job inside the format for axis %0d", axis);
    return job;
  endfunction

  // The law's model takes I, U and P of the design, so that each job is held to the bound of
  // one job from the same state rather than to the rounding carried over a run.
  function automatic void resync_model(int unsigned axis);
    model.state[axis].integ_d = wide_value(dut.int_d_q[axis]);
    model.state[axis].integ_q = wide_value(dut.int_q_q[axis]);
    model.state[axis].applied_d = wide_value(dut.vlast_d_q[axis]);
    model.state[axis].applied_q = wide_value(dut.vlast_q_q[axis]);
    model.state[axis].before_d = wide_value(dut.vprev_d_q[axis]);
    model.state[axis].before_q = wide_value(dut.vprev_q_q[axis]);
  endfunction

  // random observer jobs of one law on four axes, states carried over the runs, sets changed
  // between them, and plain jobs of the law among them
  task automatic test_obs_random(sid_law_e law);
    sid_ref_result_t result;
    sid_ref_job_t job;
    int unsigned axis;
    int errors_before;
    int plain_jobs;
    errors_before = errors;
    apply_reset(3);
    foreach (obs_test_max_error[k]) obs_test_max_error[k] = 0.0;
    foreach (entry_test_max_error[k]) entry_test_max_error[k] = 0.0;
    foreach (setup[a]) begin
      setup[a] = draw_observer_setup(law);
      prepare_axis(a, setup[a].prm);
    end
    plain_jobs = 0;
    for (int n = 0; n < OBS_JOBS; n++) begin
      axis = $urandom_range(NUM_AXES - 1);
      if (chance(0.005)) begin
        setup[axis] = draw_observer_setup(law);
        prepare_axis(axis, setup[axis].prm);
      end
      resync_model(axis);
      job = draw_observer_job(axis, law);
      if (chance(0.05)) begin
        obs_fields.observe = 1'b0;
        plain_jobs++;
      end
      run_job(job, setup[axis].prm, chance(0.3) ? 0 : $urandom_range(1, 3), result);
      obs_fields.observe = 1'b0;
    end
    $display(
        "random %s observer jobs: %0d checked (%0d restart, %0d re-seed, %0d hold), %0d plain jobs among them, largest |phi| %.3f",
        law_name(law), obs_checked, obs_restarts, obs_reseeds, obs_holds, plain_jobs, obs_max_phi);
    foreach (obs_test_max_error[k])
      $display("random %s observer jobs: %s max error %.3f LSB, %0d over 2 LSB", law_name(law),
               obs_field_name[k], obs_test_max_error[k], obs_over[k]);
    foreach (entry_test_max_error[k])
      $display("random %s observer jobs: %s max error %.3f LSB, %0d over 2 LSB", law_name(law),
               entry_field_name[k], entry_test_max_error[k], entry_over[k]);
    if (obs_restarts == 0 || obs_reseeds == 0 || plain_jobs == 0)
      fail("random observer jobs without restart, re-seed or plain jobs");
    report_directed($sformatf("%0d random %s observer jobs", OBS_JOBS, law_name(law)),
                    errors_before);
  endtask

  // lengths with and without the observer, against the spec figures and the budget
  task automatic test_obs_length();
    sid_ref_result_t result;
    sid_ref_job_t job;
    sid_law_e laws[3] = '{LAW_PI, LAW_DEADBEAT, LAW_HYST_VAR};
    int plain_last;
    int errors_before;
    errors_before = errors;
    apply_reset(2);
    foreach (laws[l]) begin
      setup[l] = draw_observer_setup(laws[l]);
      prepare_axis(l, setup[l].prm);
      job = draw_observer_job(l, laws[l]);
      job.restart = 1'b1;
      job.init = 1'b1;
      job.hold = 1'b0;
      obs_fields.reseed = 1'b0;
      run_job(job, setup[l].prm, 0, result);
      for (int variant = 0; variant < 3; variant++) begin
        job = draw_observer_job(l, laws[l]);
        job.restart = 1'b0;
        job.init = 1'b0;
        job.hold = 1'b0;
        obs_fields.observe = variant != 0;
        obs_fields.reseed = variant == 2;
        run_job(job, setup[l].prm, 0, result);
        obs_fields.observe = 1'b0;
      end
    end
    foreach (laws[l]) begin
      case (laws[l])
        LAW_PI: plain_last = PI_LAST;
        LAW_DEADBEAT: plain_last = DEADBEAT_LAST;
        default: plain_last = HYST_LAST;
      endcase
      for (int reseed = 0; reseed < 2; reseed++) begin
        int seen;
        string variant;
        seen = obs_length_seen[setup[l].prm[PRM_MODE][1:0]][reseed];
        variant = reseed ? "the observer and a re-seed" : "the observer";
        $display("%s job: %0d cycles with a sensor, %0d with %s (+%0d), obs.valid at cycle %0d",
                 law_name(laws[l]), plain_last, seen, variant, seen - plain_last,
                 seen + OBS_ENTRY_DELAY);
        if (seen - plain_last > OBS_LENGTH_BUDGET)
          fail($sformatf("%s job with %s %0d cycles longer than with a sensor, budget %0d",
                         law_name(laws[l]), variant, seen - plain_last, OBS_LENGTH_BUDGET));
      end
    end
    report_directed("job lengths with and without the observer", errors_before);
    test_obs_reset();
  endtask

  // a core reset inside an observer job or its entry wait clears the states of every axis and
  // drops the entry
  task automatic test_obs_reset();
    sid_ref_result_t result;
    sid_ref_job_t job;
    int errors_before;
    int points[6] = '{1, 30, PI_VREF, PI_OBS_LAST - 1, PI_OBS_LAST, PI_OBS_LAST + 3};
    errors_before = errors;
    foreach (points[k]) begin
      apply_reset(2);
      setup[k % NUM_AXES] = draw_observer_setup(LAW_PI);
      prepare_axis(k % NUM_AXES, setup[k % NUM_AXES].prm);
      for (int j = 0; j < 3; j++) begin
        job = draw_observer_job(k % NUM_AXES, LAW_PI);
        obs_fields.reseed = 1'b0;
        run_job(job, setup[k % NUM_AXES].prm, 0, result);
      end

      // issue, then reset asserted in cycle points[k]
      request = 1'b1;
      job = draw_observer_job(k % NUM_AXES, LAW_PI);
      cfg_bus.prm[job.axis] = setup[job.axis].prm;
      drive_job(job);
      for (int r = 1; r < points[k]; r++) begin
        tick();
        scramble_job();
      end
      tick();
      scramble_job();
      request = 1'b0;
      obs_fields.observe = 1'b0;
      apply_reset(1 + k % 3);
      for (int a = 0; a < NUM_AXES; a++)
        for (int f = 0; f < OBS_FIELDS; f++)
          if (dut.u_obs.state_q[a][f] !== '0)
            fail($sformatf("observer state %s of axis %0d not cleared by reset",
                           obs_field_name[f], a));
      if (obs_bus.valid !== 1'b0 || obs_bus.e_alpha !== '0 || obs_bus.age !== '0)
        fail("observer entry not cleared by reset");
      idle_cycles(3);
      if (obs_bus.valid !== 1'b0) fail("observer entry after a reset");
    end
    report_directed("core reset inside an observer job", errors_before);
  endtask

  function automatic void report_observer();
    if (obs_checked == 0) return;
    $display("observer jobs checked %0d, entries %0d", obs_checked, obs_entries);
    $display(
        "observer ranges before a job: |i_hat| %.3f, |e_hat| %.3f, |i_prev| %.3f, |U - P| %.3f, G2 Ts/Ld %.3f, |w (Ld - Lq)| |i_prev| %.3f, |phi| %.3f",
        obs_range[0], obs_range[1], obs_range[2], obs_range[3], obs_range[4], obs_range[5],
        obs_max_phi);
    foreach (obs_max_error[k])
      $display("observer %s max error %.3f LSB, %0d over 2 LSB", obs_field_name[k],
               obs_max_error[k], obs_over[k]);
    foreach (entry_max_error[k])
      $display("observer entry %s max error %.3f LSB, %0d over 2 LSB", entry_field_name[k],
               entry_max_error[k], entry_over[k]);
  endfunction
