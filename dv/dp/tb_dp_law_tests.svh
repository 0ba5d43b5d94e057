  // PI and deadbeat on one set, so the law can change at any job
  function automatic axis_setup_t plain_both_setup();
    axis_setup_t s;
    s = plain_deadbeat_setup();
    s.prm[PRM_KP_D] = coef_encode(0.8);
    s.prm[PRM_KP_Q] = coef_encode(0.8);
    return s;
  endfunction

  function automatic void expect_same_voltage(sid_word_t status[ST_DP_WORDS],
                                              sid_ref_result_t earlier, string what);
    if (q15_error(earlier.vd, status[2][15:0]) > TOLERANCE_LSB ||
        q15_error(earlier.vq, status[3][15:0]) > TOLERANCE_LSB)
      fail($sformatf(
           "%s: vd %0d vq %0d, last applied %.3f %.3f LSB",
           what,
           $signed(status[2][15:0]),
           $signed(status[3][15:0]),
           earlier.vd * Q15_SCALE,
           earlier.vq * Q15_SCALE
           ));
  endfunction

  // PI to deadbeat and back, with an unchanged error at each change
  task automatic test_law_change();
    sid_ref_result_t result;
    sid_ref_result_t earlier;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    apply_reset(2);
    s = plain_both_setup();
    prepare_axis(1, s.prm);
    for (int k = 0; k < 5; k++) run_job(plain_job(1, s, 0.1, 0.2, 0.1, 0.3, 1.0), s.prm, 0, earlier);

    // the first deadbeat job predicts with the last PI voltage
    job = deadbeat_job(1, s, 0.1, 0.2, 0.1, 0.21, 1.0);
    run_job(job, s.prm, 0, result);
    if (result.applied_in_d != earlier.next.applied_d || result.applied_in_q != earlier.next.applied_q)
      fail("model: deadbeat after PI does not start from the last PI voltage");
    for (int k = 0; k < 3; k++) run_job(deadbeat_job(1, s, 0.1, 0.21, 0.1, 0.21, 1.0), s.prm, 0, earlier);
    report_directed("PI to deadbeat: prediction from the last PI voltage", errors_before);

    // back to PI with init: the first output is the last applied voltage
    errors_before = errors;
    job = plain_job(1, s, 0.1, 0.21, 0.1, 0.21, 1.0);
    job.init = 1'b1;
    run_job(job, s.prm, 0, result);
    expect_same_voltage(status_seen[1], earlier, "first PI job after deadbeat");
    run_job(plain_job(1, s, 0.1, 0.21, 0.1, 0.21, 1.0), s.prm, 0, result);
    report_directed("deadbeat to PI: first output equals the last applied voltage",
                    errors_before);

    // a change in the middle of a step, both ways, with the voltage on the circle
    errors_before = errors;
    for (int k = 0; k < 3; k++) run_job(plain_job(1, s, 0.0, 0.1 * k, 0.0, 0.6, 0.8), s.prm, 0, earlier);
    run_job(deadbeat_job(1, s, 0.0, 0.3, 0.0, 0.6, 0.8), s.prm, 0, earlier);
    job = plain_job(1, s, 0.0, 0.45, 0.0, 0.6, 0.8);
    job.init = 1'b1;
    run_job(job, s.prm, 0, result);
    expect_same_voltage(status_seen[1], earlier, "PI init after a limited deadbeat job");
    run_job(plain_job(1, s, 0.0, 0.5, 0.0, 0.6, 0.8), s.prm, 0, result);
    report_directed("law changes during a step on the voltage circle", errors_before);
  endtask

  // restart jobs: the applied voltage and the integrators start from zero
  task automatic test_restart();
    sid_ref_result_t result;
    sid_ref_result_t reference;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    apply_reset(2);
    s = plain_both_setup();
    prepare_axis(0, s.prm);
    for (int k = 0; k < 6; k++) run_job(plain_job(0, s, 0.1, 0.2, 0.1, 0.4, 1.0), s.prm, 0, result);

    // PI restart: a step from rest plus the feedforward terms
    job = plain_job(0, s, 0.0, 0.0, 0.1, 0.3, 1.0);
    job.init = 1'b1;
    job.restart = 1'b1;
    run_job(job, s.prm, 0, result);
    if (abs_real(result.volt_q - (0.8 * 0.3 + result.speed * coef_value(s.prm[PRM_PSI]))) > 1.0e-3)
      fail("model: PI restart is not the proportional step plus feedforward");
    run_job(plain_job(0, s, 0.05, 0.1, 0.1, 0.3, 1.0), s.prm, 0, result);
    report_directed("PI restart from rest", errors_before);

    // deadbeat restart predicts with zero voltage
    errors_before = errors;
    for (int k = 0; k < 4; k++)
      run_job(deadbeat_job(0, s, 0.1, 0.3, 0.1, 0.35, 1.0), s.prm, 0, result);
    job = deadbeat_job(0, s, 0.0, 0.0, 0.0, 0.05, 1.0);
    job.init = 1'b1;
    job.restart = 1'b1;
    run_job(job, s.prm, 0, result);
    if (result.applied_in_d != 0.0 || result.applied_in_q != 0.0)
      fail("model: deadbeat restart predicts with a voltage");
    run_job(deadbeat_job(0, s, 0.0, 0.04, 0.0, 0.05, 1.0), s.prm, 0, result);

    // a restart of the other law afterwards, then init without restart
    job = plain_job(0, s, 0.0, 0.05, 0.0, 0.05, 1.0);
    job.init = 1'b1;
    job.restart = 1'b1;
    run_job(job, s.prm, 0, reference);
    job = plain_job(0, s, 0.0, 0.05, 0.0, 0.05, 1.0);
    job.init = 1'b1;
    run_job(job, s.prm, 0, result);
    expect_same_voltage(status_seen[0], reference, "init without restart after a restart");
    report_directed("deadbeat restart, restart then init", errors_before);
  endtask

  // the loop counter counts every control job of its axis, whatever the law
  task automatic test_loop_counter();
    sid_ref_result_t result;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    int counted[NUM_AXES];
    errors_before = errors;
    apply_reset(2);
    s = plain_hyst_setup(LAW_HYST_VAR);
    foreach (counted[a]) begin
      prepare_axis(a, s.prm);
      counted[a] = 0;
    end
    for (int n = 0; n < 120; n++) begin
      if (n % 3 == 0) job = plain_job(n % NUM_AXES, s, 0.1, 0.1, 0.1, 0.12, 0.9);
      else if (n % 5 == 0)
        job = hyst_job(n % NUM_AXES, s, 0.1, 0.1, 0.1, 0.12, 0.9, 900, 1100, 1000);
      else job = deadbeat_job(n % NUM_AXES, s, 0.1, 0.1, 0.1, 0.11, 0.9);
      if (n % 7 == 0) job.hold = 1'b1;
      if (n % 11 == 0) job.init = 1'b1;
      run_job(job, s.prm, n % 2, result);
      counted[job.axis]++;
      if (status_seen[job.axis][7] !== sid_word_t'(counted[job.axis]))
        fail($sformatf("STATUS word 55 of axis %0d: %0d after %0d control jobs", job.axis,
                       status_seen[job.axis][7], counted[job.axis]));
      if (n % 13 == 0) prepare_axis((n + 1) % NUM_AXES, s.prm);
    end
    report_directed("loop counter over PI, deadbeat, hysteresis, hold and preparation jobs",
                    errors_before);
  endtask

  // a core reset stops a deadbeat job; the next restart job starts from zero volts
  task automatic test_deadbeat_reset();
    sid_ref_result_t result;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    int points[4] = '{1, 30, 70, 95};
    errors_before = errors;
    s = plain_both_setup();
    foreach (points[k]) begin
      apply_reset(1);
      prepare_axis(k % NUM_AXES, s.prm);
      for (int j = 0; j < 3; j++)
        run_job(deadbeat_job(k % NUM_AXES, s, 0.2, 0.1, 0.2, 0.11, 0.9), s.prm, 0, result);
      request = 1'b1;
      job = deadbeat_job(k % NUM_AXES, s, 0.1, 0.1, 0.1, 0.12, 0.9);
      drive_job(job);
      for (int r = 1; r < points[k]; r++) begin
        tick();
        scramble_job();
        if (r == PRM_FIRST_READ) cfg_bus.prm[job.axis] = s.prm;
        if (job_bus.done === 1'b1) break;
      end
      tick();
      scramble_job();
      request = 1'b0;
      apply_reset(1 + k % 3);
      prepare_axis(k % NUM_AXES, s.prm);
      job = deadbeat_job(k % NUM_AXES, s, 0.0, 0.0, 0.0, 0.02, 0.9);
      job.init = 1'b1;
      job.restart = 1'b1;
      run_job(job, s.prm, 0, result);
      if (status_seen[k%NUM_AXES][7] !== 32'd1) fail("loop counter not cleared by reset");
    end
    report_directed("core reset in a deadbeat job", errors_before);
  endtask

  task automatic run_law_tests();
    test_law_change();
    test_restart();
    test_loop_counter();
    test_deadbeat_reset();
  endtask
