  localparam int HYST_JOBS = 10000;

  function automatic axis_setup_t draw_hyst_setup();
    axis_setup_t s;
    sid_prm_mode_t mode;
    s = draw_setup();
    draw_machine(s);
    mode = sid_prm_mode_t'(s.prm[PRM_MODE]);
    mode.law = chance(0.5) ? LAW_HYST_VAR : LAW_HYST_LIM;
    s.prm[PRM_MODE] = sid_word_t'(mode);
    return s;
  endfunction

  // on-times of the last interval, each at most the interval
  function automatic void draw_ontimes(ref sid_ref_job_t job, input sid_prm_words_t prm,
                                       real centre = 0.5, real swing = 0.5);
    longint cycles;
    real duty;
    cycles = longint'($floor(sid_ref_model::interval_cycles(prm)));
    if (cycles > 65535) cycles = 65535;
    for (int k = 0; k < NUM_LEGS; k++) begin
      duty = clamp(centre + uniform(-swing, swing), 0.0, 1.0);
      job.ontime[k] = int'(longint'($floor(duty * real'(cycles))));
    end
  endfunction

  function automatic sid_ref_job_t draw_hyst_job(int unsigned axis);
    sid_ref_job_t job;
    axis_setup_t s;
    real magnitude;
    real direction;
    real vdc_min;
    s = setup[axis];
    vdc_min = prm_q15(s.prm[PRM_VDC_MIN]);
    job = empty_job(axis);
    job.law = sid_law_e'(s.prm[PRM_MODE][1:0]);
    job.coef_bank = coef_active[axis];
    magnitude = $sqrt(uniform(0.0, 1.0));
    direction = uniform(0.0, TWO_PI);
    operating_point(job, s, magnitude * $cos(direction), magnitude * $sin(direction),
                    uniform(0.0, 1.0), chance(0.05) ? uniform(-0.2, vdc_min) : uniform(0.5, 1.2),
                    chance(0.7) ? uniform(-0.3, 0.3) : uniform(-1.2, 1.2));
    job.id_ref = q15_encode(uniform(-1.0, 0.9999));
    job.iq_ref = q15_encode(uniform(-1.0, 0.9999));
    draw_ontimes(job, s.prm, uniform(0.2, 0.8), uniform(0.0, 0.5));
    if (chance(0.04)) begin
      job.restart = 1'b1;
      job.init = 1'b1;
    end else if (chance(0.03)) begin
      job.hold = 1'b1;
    end
    return job;
  endfunction

  function automatic axis_setup_t plain_hyst_setup(sid_law_e law);
    axis_setup_t   s;
    sid_prm_mode_t mode;
    s = plain_both_setup();
    mode = sid_prm_mode_t'(s.prm[PRM_MODE]);
    mode.law = law;
    mode.sample_mode = SMP_PERIOD;
    s.prm[PRM_MODE] = sid_word_t'(mode);
    s.prm[PRM_PERIOD] = 32'd1000;
    s.prm[PRM_HYST_SCALE_WORD] = coef_encode(8000.0);
    return s;
  endfunction

  function automatic sid_ref_job_t hyst_job(int unsigned axis, axis_setup_t s, real id, real iq,
                                            real id_ref, real iq_ref, real vdc, int t0, int t1,
                                            int t2);
    sid_ref_job_t job;
    job = plain_job(axis, s, id, iq, id_ref, iq_ref, vdc);
    job.law = sid_law_e'(s.prm[PRM_MODE][1:0]);
    job.coef_bank = coef_active[axis];
    job.ontime[0] = t0;
    job.ontime[1] = t1;
    job.ontime[2] = t2;
    return job;
  endfunction

  // references, applied voltage and hold, then the ends of the count range
  task automatic test_hyst_directed();
    sid_ref_result_t result;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    apply_reset(2);
    s = plain_hyst_setup(LAW_HYST_VAR);
    prepare_axis(2, s.prm);
    check_coefficients(2);
    run_job(hyst_job(2, s, 0.1, 0.2, 0.1, 0.3, 1.0, 1000, 1000, 1000), s.prm, 0, result);
    run_job(hyst_job(2, s, 0.1, 0.2, 0.1, 0.3, 1.0, 2000, 0, 0), s.prm, 0, result);
    run_job(hyst_job(2, s, 0.1, 0.2, -0.7, 0.6, 0.8, 300, 1700, 1100), s.prm, 1, result);
    job = hyst_job(2, s, 0.1, 0.2, 0.5, 0.5, 0.8, 0, 2000, 0);
    job.hold = 1'b1;
    run_job(job, s.prm, 0, result);
    run_job(hyst_job(2, s, 0.1, 0.2, 0.5, 0.5, 0.8, 0, 2000, 0), s.prm, 0, result);
    report_directed("hysteresis reference: references, on-times and a hold job", errors_before);

    // counts saturate at the signed 18-bit range
    errors_before = errors;
    s.prm[PRM_HYST_SCALE_WORD] = coef_encode(200000.0);
    prepare_axis(2, s.prm);
    run_job(hyst_job(2, s, 0.0, 0.0, 0.9, 0.9, 1.0, 0, 0, 0), s.prm, 0, result);
    if (result.iref_beta != HYST_REF_MAX) fail("model: beta reference below the count range");
    run_job(hyst_job(2, s, 0.0, 0.0, -0.9, -0.9, 1.0, 0, 0, 0), s.prm, 0, result);
    if (result.iref_beta != HYST_REF_MIN) fail("model: beta reference above the count range");
    s.prm[PRM_HYST_SCALE_WORD] = coef_encode(131071.0);
    prepare_axis(2, s.prm);
    run_job(hyst_job(2, s, 0.0, 0.0, 0.99, -0.99, 1.0, 0, 0, 0), s.prm, 0, result);
    report_directed("hysteresis reference: counts at the ends of their range", errors_before);

    // the interval follows the sample mode
    errors_before = errors;
    for (int mode = 0; mode < 4; mode++) begin
      sid_prm_mode_t fields;
      fields = sid_prm_mode_t'(s.prm[PRM_MODE]);
      fields.sample_mode = sid_sample_mode_e'(mode);
      fields.law = LAW_HYST_LIM;
      s.prm[PRM_MODE] = sid_word_t'(fields);
      s.prm[PRM_HYST_SCALE_WORD] = coef_encode(3000.0);
      prepare_axis(2, s.prm);
      job = hyst_job(2, s, 0.2, -0.1, 0.3, 0.1, 1.0, 0, 0, 0);
      draw_ontimes(job, s.prm);
      run_job(job, s.prm, 0, result);
    end
    report_directed("hysteresis reference: interval of every sample mode", errors_before);
  endtask

  // the hold voltage of the last hysteresis job, at the same DC link, is the first PI output
  function automatic void expect_hold_voltage(sid_word_t status[ST_DP_WORDS],
                                              sid_ref_result_t earlier, string what);
    if (q15_error(earlier.scale * earlier.norm_d, status[2][15:0]) > TOLERANCE_LSB ||
        q15_error(earlier.scale * earlier.norm_q, status[3][15:0]) > TOLERANCE_LSB)
      fail($sformatf(
           "%s: vd %0d vq %0d, hold voltage %.3f %.3f LSB",
           what,
           $signed(status[2][15:0]),
           $signed(status[3][15:0]),
           earlier.scale * earlier.norm_d * Q15_SCALE,
           earlier.scale * earlier.norm_q * Q15_SCALE
           ));
  endfunction

  // a change to PI starts from the hold voltage, a change to deadbeat predicts with it and
  // so predicts no change of the currents
  task automatic test_hyst_law_change();
    sid_ref_result_t result;
    sid_ref_result_t earlier;
    sid_ref_job_t job;
    axis_setup_t s;
    axis_setup_t pi_set;
    int errors_before;
    errors_before = errors;
    apply_reset(2);
    s = plain_hyst_setup(LAW_HYST_VAR);

    // share 0: the first deadbeat job would otherwise correct its currents by the change from
    // the measured voltage to the hold, and the model check on the hold below would not apply
    s.prm[PRM_VLIMIT][31:16] = '0;
    pi_set = s;
    pi_set.prm[PRM_MODE][1:0] = LAW_PI;
    prepare_axis(3, s.prm);
    for (int k = 0; k < 3; k++) run_job(plain_job(3, pi_set, 0.1, 0.3, 0.1, 0.3, 1.0), pi_set.prm, 0, result);
    run_job(hyst_job(3, s, 0.1, 0.3, 0.1, 0.35, 1.0, 1300, 800, 900), s.prm, 0, earlier);
    job = plain_job(3, pi_set, 0.1, 0.33, 0.1, 0.35, 1.0);
    job.init = 1'b1;
    run_job(job, pi_set.prm, 0, result);
    expect_hold_voltage(status_seen[3], earlier, "first PI job after hysteresis");
    report_directed("hysteresis to PI: first output equals the hold voltage", errors_before);

    errors_before = errors;
    job = hyst_job(3, s, 0.25, -0.4, 0.1, 0.35, 0.9, 1200, 700, 1000);
    job.omega = omega_encode(0.2 / coef_value(s.prm[PRM_WSCALE]));
    run_job(job, s.prm, 0, earlier);
    job.law = LAW_DEADBEAT;
    run_job(job, s.prm, 0, result);
    if (result.applied_in_d != earlier.next.applied_d || result.applied_in_q != earlier.next.applied_q)
      fail("model: deadbeat after hysteresis does not predict with the hold voltage");
    if (abs_real(result.next_id - result.id) > 1.0e-9 || abs_real(result.next_iq - result.iq) > 1.0e-9)
      fail("model: the hold voltage moves the predicted currents");
    run_job(hyst_job(3, s, 0.1, 0.34, 0.1, 0.35, 1.0, 1000, 1000, 1000), s.prm, 0, result);
    run_job(deadbeat_job(3, s, 0.1, 0.34, 0.1, 0.35, 1.0), s.prm, 0, result);
    report_directed("hysteresis to deadbeat and back", errors_before);

    // at speed on a low DC link the hold lies outside the circle and is limited like a PI or
    // deadbeat voltage, and the next prediction uses the limited value
    errors_before = errors;
    job = hyst_job(3, s, 0.1, 0.3, 0.1, 0.35, 0.5, 1000, 1000, 1000);
    job.omega = omega_encode(1.2 / coef_value(s.prm[PRM_WSCALE]));
    run_job(job, s.prm, 0, earlier);
    if (!earlier.limited) fail("stimulus: the hold voltage lies inside the circle");
    run_job(deadbeat_job(3, s, 0.1, 0.3, 0.1, 0.35, 0.5), s.prm, 0, result);
    if (result.applied_in_d != earlier.volt_d_limited || result.applied_in_q != earlier.volt_q_limited)
      fail("model: deadbeat after hysteresis does not predict with the limited hold voltage");
    report_directed("hysteresis hold voltage on the circle", errors_before);
  endtask

  // random hysteresis-reference jobs mixed with deadbeat jobs
  task automatic test_hyst_random();
    sid_ref_result_t result;
    sid_ref_job_t job;
    int unsigned axis;
    int errors_before;
    int hyst_jobs;
    int deadbeat_jobs;
    errors_before = errors;
    apply_reset(3);
    foreach (setup[a]) begin
      setup[a] = draw_hyst_setup();
      prepare_axis(a, setup[a].prm);
      check_coefficients(a);
    end
    foreach (test_max_error[k]) test_max_error[k] = 0.0;
    foreach (hyst_max_error[k]) hyst_max_error[k] = 0.0;
    hyst_count_max_error = 0.0;
    hyst_count_checks = 0;
    hyst_jobs = 0;
    deadbeat_jobs = 0;
    while (hyst_jobs < HYST_JOBS) begin
      axis = $urandom_range(NUM_AXES - 1);
      if (chance(0.01)) begin
        setup[axis] = draw_hyst_setup();
        prepare_axis(axis, setup[axis].prm);
        check_coefficients(axis);
      end
      job = draw_hyst_job(axis);
      if (chance(0.15)) begin
        job.law = LAW_DEADBEAT;
        void'(aim_deadbeat(job, setup[axis].prm, 0.0, 0.0));
        if (!deadbeat_in_bounds(model.predict(job, setup[axis].prm), setup[axis].prm, job))
          job = draw_hyst_job(axis);
      end
      hyst_tally = job.law != LAW_DEADBEAT;
      run_job(job, setup[axis].prm, chance(0.3) ? 0 : $urandom_range(1, 3), result);
      hyst_tally = 1'b0;
      if (job.law == LAW_DEADBEAT) deadbeat_jobs++;
      else hyst_jobs++;
    end
    $display("random hysteresis-reference jobs: %0d, with %0d deadbeat jobs among them", hyst_jobs,
             deadbeat_jobs);
    foreach (hyst_max_error[k])
      $display("random hysteresis-reference jobs: %s max error %.3f LSB", field_name[k],
               hyst_max_error[k]);
    $display("random hysteresis-reference jobs: comparator-count references %0d checked, max error %.3f counts",
             hyst_count_checks, hyst_count_max_error);
    report_directed($sformatf("%0d random hysteresis-reference jobs and %0d deadbeat jobs", hyst_jobs,
                              deadbeat_jobs), errors_before);
  endtask

  task automatic run_hyst_tests();
    test_hyst_directed();
    test_hyst_law_change();
    test_hyst_random();
  endtask
