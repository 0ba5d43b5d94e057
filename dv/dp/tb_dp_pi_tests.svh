  localparam real QUANTITY_BOUND = 2.4;
  localparam int INSIDE_JOBS = 150;
  localparam int RANDOM_JOBS = 10000;

  // every quantity of the law inside the format with margin
  function automatic bit in_bounds(sid_ref_result_t r);
    return $sqrt(r.volt_d * r.volt_d + r.volt_q * r.volt_q) <= QUANTITY_BOUND &&
        $sqrt(r.norm_d * r.norm_d + r.norm_q * r.norm_q) <= QUANTITY_BOUND &&
        abs_real(r.next.integ_d) <= QUANTITY_BOUND && abs_real(r.next.integ_q) <= QUANTITY_BOUND;
  endfunction

  // references that put the unlimited voltage at a target, as a fraction of the dc link
  function automatic bit aim(ref sid_ref_job_t job, input sid_prm_words_t prm, real target_d,
                             real target_q);
    sid_ref_result_t probe;
    real error_d;
    real error_q;
    real ref_d;
    real ref_q;
    job.id_ref = '0;
    job.iq_ref = '0;
    probe = model.predict(job, prm);
    error_d =
        (target_d * probe.vdc_guarded - (probe.prop_d - coef_value(prm[PRM_KP_D]) * probe.error_d) -
         model.state[job.axis].integ_d) / coef_value(prm[PRM_KP_D]);
    error_q =
        (target_q * probe.vdc_guarded - (probe.prop_q - coef_value(prm[PRM_KP_Q]) * probe.error_q) -
         model.state[job.axis].integ_q) / coef_value(prm[PRM_KP_Q]);
    ref_d = probe.id + error_d;
    ref_q = probe.iq + error_q;
    if (ref_d < -1.0 || ref_d > 0.9999 || ref_q < -1.0 || ref_q > 0.9999) return 1'b0;
    job.id_ref = q15_encode(ref_d);
    job.iq_ref = q15_encode(ref_q);
    return in_bounds(model.predict(job, prm));
  endfunction

  // one random PI job on a random axis
  function automatic sid_ref_job_t draw_job(int unsigned axis);
    sid_ref_job_t job;
    real magnitude;
    real direction;
    real radius;
    real vdc;
    real vdc_min;
    real id;
    real iq;
    bit ok;
    axis_setup_t s;

    s = setup[axis];
    radius = prm_q15(s.prm[PRM_VLIMIT]);
    vdc_min = prm_q15(s.prm[PRM_VDC_MIN]);
    for (int attempt = 0; attempt < 100; attempt++) begin
      job = empty_job(axis);
      magnitude = $sqrt(uniform(0.0, 1.0));
      direction = uniform(0.0, TWO_PI);
      id = magnitude * $cos(direction);
      iq = magnitude * $sin(direction);
      vdc = chance(0.05) ? uniform(-0.2, vdc_min) : uniform(0.5, 1.2);
      operating_point(job, s, id, iq, uniform(0.0, 1.0), vdc, uniform(-1.2, 1.2));

      if (chance(0.04)) begin
        job.init = 1'b1;
        job.id_ref = q15_encode(uniform(-1.0, 0.99));
        job.iq_ref = q15_encode(uniform(-1.0, 0.99));
        ok = in_bounds(model.predict(job, s.prm));
      end else if (chance(0.04)) begin
        job.hold = 1'b1;
        job.id_ref = q15_encode(uniform(-1.0, 0.99));
        job.iq_ref = q15_encode(uniform(-1.0, 0.99));
        ok = in_bounds(model.predict(job, s.prm));
      end else begin
        if (chance(0.55)) magnitude = radius * 0.97 * $sqrt(uniform(0.0, 1.0));
        else magnitude = radius * uniform(1.03, 2.2);
        direction = uniform(0.0, TWO_PI);
        ok = aim(job, s.prm, magnitude * $cos(direction), magnitude * $sin(direction));
      end
      if (ok) return job;
    end
    $fatal(1, "no operating point inside the format for axis %0d", axis);
    return job;
  endfunction

  // directed tests

  // fixed parameter set with round values
  function automatic axis_setup_t plain_setup();
    axis_setup_t   s;
    sid_prm_mode_t mode;
    s.prm = '0;
    s.full_scale = 64'd1 << 23;
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      s.prm[PRM_GAIN0+c] = coef_encode(2.0 / real'(s.full_scale));
      s.gain[c] = coef_value(s.prm[PRM_GAIN0+c]);
      s.offset[c] = 0;
    end
    mode = '0;
    mode.law = LAW_PI;
    mode.ff_enable = 1'b1;
    s.prm[PRM_MODE] = sid_word_t'(mode);
    s.prm[PRM_VLIMIT] = q15_word(0.55);
    s.prm[PRM_KP_D] = coef_encode(1.0);
    s.prm[PRM_KI_D] = coef_encode(0.1);
    s.prm[PRM_KP_Q] = coef_encode(1.0);
    s.prm[PRM_KI_Q] = coef_encode(0.1);
    s.prm[PRM_KB] = coef_encode(0.5);
    s.prm[PRM_LD] = coef_encode(0.3);
    s.prm[PRM_LQ] = coef_encode(0.4);
    s.prm[PRM_PSI] = coef_encode(0.8);
    s.prm[PRM_WSCALE] = coef_encode(400.0e6 / 1000.0);
    s.prm[PRM_VDC_MIN] = q15_word(0.4);
    return s;
  endfunction

  function automatic sid_ref_job_t plain_job(int unsigned axis, axis_setup_t s, real id, real iq,
                                             real id_ref, real iq_ref, real vdc);
    sid_ref_job_t job;
    job = empty_job(axis);
    operating_point(job, s, id, iq, 0.125, vdc, 0.3);
    job.id_ref = q15_encode(id_ref);
    job.iq_ref = q15_encode(iq_ref);
    return job;
  endfunction

  task automatic test_after_reset();
    sid_ref_result_t result;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = plain_setup();
    apply_reset(4);
    run_job(plain_job(2, s, 0.2, -0.1, 0.0, 0.3, 1.0), s.prm, 0, result);
    report_directed("issue in the first cycle after reset", errors_before);
  endtask

  task automatic test_short_jobs();
    sid_ref_result_t result;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = plain_setup();
    run_job(plain_job(1, s, 0.1, 0.2, 0.0, 0.4, 0.9), s.prm, 1, result);
    prepare_axis(1, s.prm);
    prepare_axis(2, s.prm);
    run_job(plain_job(1, s, 0.1, 0.2, 0.0, 0.4, 0.9), s.prm, 2, result);
    report_directed("preparation between PI jobs: no output, PI state kept", errors_before);
  endtask

  task automatic test_init();
    sid_ref_result_t result;
    sid_ref_result_t previous;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = plain_setup();
    s.prm[PRM_VLIMIT] = q15_word(0.9);
    for (int k = 0; k < 6; k++)
      run_job(plain_job(3, s, 0.1, 0.2, 0.05, 0.35, 1.0), s.prm, 0, previous);

    // changed error, same dc link: output equals the last applied voltage
    job = plain_job(3, s, -0.4, 0.6, 0.3, -0.2, 1.0);
    job.init = 1'b1;
    run_job(job, s.prm, 0, result);
    if (abs_real(result.vd - previous.vd) > 1.0e-9 || abs_real(result.vq - previous.vq) > 1.0e-9)
      fail("model: init output differs from the last applied voltage");
    if (q15_error(
            previous.vd, status_seen[3][2][15:0]
        ) > TOLERANCE_LSB || q15_error(
            previous.vq, status_seen[3][3][15:0]
        ) > TOLERANCE_LSB)
      fail("init job output is not the last applied voltage");

    // unchanged error afterwards moves the output by the integral step only
    run_job(plain_job(3, s, -0.4, 0.6, 0.3, -0.2, 1.0), s.prm, 0, result);

    // lower dc link: the preload is limited by the circle at the present voltage
    s.prm[PRM_VLIMIT] = q15_word(0.5);
    job = plain_job(3, s, 0.0, 0.0, 0.0, 0.0, 0.6);
    job.init = 1'b1;
    run_job(job, s.prm, 0, result);
    run_job(plain_job(3, s, 0.0, 0.0, 0.0, 0.0, 0.6), s.prm, 0, result);
    report_directed("init: bumpless preload from the last applied voltage", errors_before);
  endtask

  task automatic test_hold();
    sid_ref_result_t result;
    sid_ref_result_t applied;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = plain_setup();
    for (int k = 0; k < 4; k++)
      run_job(plain_job(0, s, 0.1, 0.1, 0.2, 0.5, 0.8), s.prm, 0, applied);
    for (int k = 0; k < 5; k++) begin
      job = plain_job(0, s, uniform(-0.8, 0.8), uniform(-0.8, 0.8), uniform(-0.9, 0.9),
                      uniform(-0.9, 0.9), 0.8);
      job.hold = 1'b1;
      run_job(job, s.prm, k % 2, result);
      if (q15_error(
              applied.vd, status_seen[0][2][15:0]
          ) > TOLERANCE_LSB || q15_error(
              applied.vq, status_seen[0][3][15:0]
          ) > TOLERANCE_LSB)
        fail("hold job does not reproduce the preload");
    end
    job = plain_job(0, s, 0.3, -0.3, 0.0, 0.0, 0.8);
    job.init = 1'b1;
    run_job(job, s.prm, 0, result);
    if (q15_error(
            applied.vd, status_seen[0][2][15:0]
        ) > TOLERANCE_LSB || q15_error(
            applied.vq, status_seen[0][3][15:0]
        ) > TOLERANCE_LSB)
      fail("init job after hold does not start from the last applied voltage");
    report_directed("hold: no reference, integrators and last voltage kept", errors_before);
  endtask

  // constant error into the circle, then reversed; returns saturated jobs after the reversal
  task automatic windup_run(real back_gain, int push, output int recovery);
    sid_ref_result_t result;
    axis_setup_t s;
    s = plain_setup();
    s.prm[PRM_KB] = coef_encode(back_gain);
    s.prm[PRM_KI_Q] = coef_encode(0.08);
    apply_reset(2);
    for (int k = 0; k < push; k++) begin
      run_job(plain_job(2, s, 0.0, 0.0, 0.0, 0.9, 1.0), s.prm, 0, result);
      if (!status_seen[2][6][0]) fail("saturated job without the limit flag");
    end
    recovery = -1;
    for (int k = 0; k < 30; k++) begin
      run_job(plain_job(2, s, 0.0, 0.3, 0.0, 0.0, 1.0), s.prm, 0, result);
      if (recovery < 0 && $signed(status_seen[2][3]) < 0.9 * 0.55 * Q15_SCALE) recovery = k;
    end
  endtask

  task automatic test_windup();
    int with_back;
    int without_back;
    int errors_before;
    errors_before = errors;
    windup_run(0.5, 40, with_back);
    windup_run(0.0, 15, without_back);
    $display(
        "anti-windup: jobs on the limit after the error reversal: %0d with Kb = 0.5, %0d with Kb = 0",
        with_back, without_back);
    if (with_back != 0) fail("back-calculation does not leave the limit at once");
    if (without_back <= with_back + 5) fail("no windup seen without back-calculation");
    report_directed("anti-windup over 40 saturated jobs", errors_before);
  endtask

  // inside the circle k is one, so the back-calculation gain must not change any output
  task automatic inside_run(real back_gain, output sid_q15_t volts[2][INSIDE_JOBS]);
    sid_ref_result_t result;
    axis_setup_t s;
    s = plain_setup();
    s.prm[PRM_KB] = coef_encode(back_gain);
    s.prm[PRM_VLIMIT] = q15_word(0.98);
    apply_reset(2);
    for (int k = 0; k < INSIDE_JOBS; k++) begin
      run_job(plain_job(0, s, 0.0, 0.0, 0.01, -0.01, 0.5), s.prm, 0, result);
      if (result.limited) fail("inside-circle run reached the limit");
      volts[0][k] = status_seen[0][2][15:0];
      volts[1][k] = status_seen[0][3][15:0];
    end
  endtask

  task automatic test_inside_circle();
    sid_q15_t with_back[2][INSIDE_JOBS];
    sid_q15_t without_back[2][INSIDE_JOBS];
    int difference;
    int first;
    int errors_before;
    errors_before = errors;
    inside_run(0.0, without_back);
    inside_run(0.5, with_back);
    difference = 0;
    first = -1;
    for (int k = 0; k < INSIDE_JOBS; k++) begin
      for (int x = 0; x < 2; x++) begin
        if (with_back[x][k] != without_back[x][k]) begin
          if (first < 0) first = k;
          if (int'(with_back[x][k]) - int'(without_back[x][k]) > difference)
            difference = int'(with_back[x][k]) - int'(without_back[x][k]);
          if (int'(without_back[x][k]) - int'(with_back[x][k]) > difference)
            difference = int'(without_back[x][k]) - int'(with_back[x][k]);
        end
      end
    end
    $display(
        "inside the circle, Kb = 0.5 against Kb = 0: outputs differ by up to %0d LSB, first at job %0d",
        difference, first);
    if (difference != 0) fail("back-calculation moves the integrators while the limit is inactive");
    report_directed($sformatf("%0d jobs inside the circle, back-calculation idle", INSIDE_JOBS),
                    errors_before);
  endtask

  // an issue while busy is high is ignored, done cycle included
  task automatic stray_run(real rate, bit at_done, string name);
    sid_ref_result_t result;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = plain_setup();
    stray_issues = 0;
    stray_rate = rate;
    stray_at_done = at_done;
    for (int k = 0; k < 12; k++) begin
      run_job(plain_job(
              k % NUM_AXES,
              s,
              uniform(
                  -0.5, 0.5
              ),
              uniform(
                  -0.5, 0.5
              ),
              uniform(
                  -0.5, 0.5
              ),
              uniform(
                  -0.5, 0.5
              ),
              0.9
              ), s.prm, 0, result);
    end
    stray_rate = 0.0;
    stray_at_done = 1'b0;
    report_directed($sformatf("%s (%0d stray issues)", name, stray_issues), errors_before);
    apply_reset(2);
  endtask

  task automatic test_stray_issue();
    stray_run(0.1, 1'b0, "issue while busy ignored, cycles before done");
    stray_run(0.0, 1'b1, "issue while busy ignored, done cycle");
  endtask

  task automatic test_guard();
    sid_ref_result_t result;
    axis_setup_t s;
    int errors_before;
    real values[5] = '{0.2, -0.3, 0.0, 0.399, 0.41};
    errors_before = errors;
    s = plain_setup();
    foreach (values[k]) begin
      run_job(plain_job(1, s, 0.2, 0.3, 0.1, 0.5, values[k]), s.prm, 0, result);
      if (status_seen[1][6][1] !== (values[k] < 0.4)) fail("guard flag");
    end
    report_directed("dc-link guard", errors_before);
  endtask

  task automatic test_current_saturation();
    sid_ref_result_t result;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = plain_setup();
    run_job(plain_job(0, s, 1.2, -1.2, 0.5, -0.5, 1.0), s.prm, 0, result);
    if (status_seen[0][0][15:0] !== 16'sd32767 || status_seen[0][1][15:0] !== -16'sd32768)
      fail("currents beyond one are not saturated in Q1.15");
    report_directed("currents beyond one saturate", errors_before);
  endtask

  task automatic test_reset_in_job();
    sid_ref_result_t result;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    int points[6] = '{1, 2, 40, PI_VREF - 1, PI_VREF, PI_LAST - 1};
    errors_before = errors;
    s = plain_setup();
    foreach (points[k]) begin
      for (int j = 0; j < 3; j++)
      run_job(plain_job(j, s, 0.2, 0.1, 0.4, 0.6, 0.9), s.prm, 0, result);

      // issue, then reset asserted in cycle points[k]
      request = 1'b1;
      job = plain_job(k % NUM_AXES, s, 0.1, 0.1, 0.5, 0.5, 0.9);
      drive_job(job);
      for (int r = 1; r < points[k]; r++) begin
        tick();
        scramble_job();
        if (r == PRM_FIRST_READ) cfg_bus.prm[job.axis] = s.prm;
        if (vref_bus.valid !== '0 && r != PI_VREF) fail("vref.valid before the reset");
      end
      tick();
      scramble_job();
      request = 1'b0;
      apply_reset(1 + k % 3);

      // state cleared: an init job starts from zero volts
      job = plain_job(k % NUM_AXES, s, 0.4, -0.2, 0.1, 0.2, 0.9);
      job.init = 1'b1;
      run_job(job, s.prm, 0, result);
      if (q15_error(
              0.0, status_seen[k%NUM_AXES][2][15:0]
          ) > TOLERANCE_LSB || q15_error(
              0.0, status_seen[k%NUM_AXES][3][15:0]
          ) > TOLERANCE_LSB)
        fail("voltage state not cleared by reset");
      if (status_seen[k%NUM_AXES][7] !== 32'd1) fail("job count not cleared by reset");
    end
    report_directed("core reset in mid-job", errors_before);
  endtask

  // random jobs

  task automatic test_random();
    sid_ref_result_t result;
    sid_ref_job_t job;
    int unsigned axis;
    int errors_before;
    int limited_before;
    int unlimited_before;
    errors_before = errors;
    limited_before = law_limited[LAW_PI];
    unlimited_before = law_unlimited[LAW_PI];
    apply_reset(3);
    foreach (setup[a]) setup[a] = draw_setup();
    for (int n = 0; n < RANDOM_JOBS; n++) begin
      axis = $urandom_range(NUM_AXES - 1);
      if (chance(0.02)) begin
        setup[axis] = draw_setup();
        prepare_axis(axis, setup[axis].prm);
      end
      job = draw_job(axis);
      run_job(job, setup[axis].prm, chance(0.3) ? 0 : $urandom_range(1, 3), result);
    end
    random_max_error = test_max_error;
    random_over_count = test_over_count;
    random_limited = law_limited[LAW_PI] - limited_before;
    random_unlimited = law_unlimited[LAW_PI] - unlimited_before;
    $display("random PI jobs: %0d on the voltage circle, %0d inside it", random_limited,
             random_unlimited);
    foreach (random_max_error[k])
      $display("random PI jobs: %s max error %.3f LSB, %0d over %.0f LSB", field_name[k],
               random_max_error[k], random_over_count[k], TOLERANCE_LSB);
    report_directed($sformatf("%0d random PI jobs", RANDOM_JOBS), errors_before);
  endtask

  task automatic run_pi_tests();
    test_after_reset();
    test_short_jobs();
    test_init();
    test_hold();
    test_windup();
    test_inside_circle();
    test_guard();
    test_current_saturation();
    test_reset_in_job();
    test_random();
    test_stray_issue();
  endtask

