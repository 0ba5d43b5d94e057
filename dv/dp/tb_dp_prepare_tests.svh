  localparam int PREPARE_SETS = 400;

  // random sets through the preparation program, chunks between PI jobs of the other axes
  task automatic test_prepare_random();
    sid_ref_result_t result;
    sid_ref_job_t job;
    axis_setup_t candidate;
    int unsigned axis;
    int unsigned other;
    bit from_active;
    int errors_before;
    errors_before = errors;
    apply_reset(2);
    foreach (setup[a]) setup[a] = draw_setup();
    for (int n = 0; n < PREPARE_SETS; n++) begin
      axis = $urandom_range(NUM_AXES - 1);
      candidate = chance(0.7) ? draw_deadbeat_setup() : draw_setup();
      if (chance(0.5)) draw_machine(candidate);
      from_active = chance(0.2);
      if (from_active) begin
        for (int w = 0; w < PRM_WORDS; w++) shadow_set[axis][w] = random_word();
      end else begin
        shadow_set[axis] = candidate.prm;
      end
      for (int c = 0; c < PREP_CHUNKS; c++) begin
        job = empty_job(axis);
        job.kind = JOB_PREPARE;
        job.chunk = c;
        job.coef_bank = !coef_active[axis];
        job.prep_active = from_active;
        run_job(job, candidate.prm, $urandom_range(2), result);
        if (chance(0.4)) begin
          other = (axis + $urandom_range(1, NUM_AXES - 1)) % NUM_AXES;
          run_job(draw_job(other), setup[other].prm, $urandom_range(1), result);
        end
      end
      switch_bank(axis);
      check_coefficients(axis);
    end
    report_directed($sformatf("%0d random sets through the preparation program", PREPARE_SETS),
                    errors_before);
  endtask

  // the ends of the parameter ranges, and sets outside them still give well-formed words
  task automatic test_prepare_corners();
    axis_setup_t s;
    sid_prm_mode_t mode;
    real intervals[5] = '{0.001953125, 0.004, 0.03, 0.5, 1.99};
    real ratios[5] = '{0.5, 17.0, 170.0, 400.0, 511.0};
    real resistances[3] = '{0.0, 0.05, 7.9};
    int errors_before;
    errors_before = errors;
    s = plain_deadbeat_setup();
    foreach (intervals[i]) begin
      foreach (ratios[j]) begin
        s.prm[PRM_TS] = coef_encode(intervals[i]);
        s.prm[PRM_LD] = coef_encode(intervals[i] * ratios[j]);
        s.prm[PRM_LQ] = coef_encode(intervals[i] * ratios[(j+2)%5]);
        s.prm[PRM_R] = coef_encode(resistances[(i + j) % 3]);
        s.prm[PRM_PSI] = coef_encode(resistances[(i + 2 * j) % 3]);
        mode = sid_prm_mode_t'(s.prm[PRM_MODE]);
        mode.sample_mode = sid_sample_mode_e'((i + j) % 4);
        s.prm[PRM_MODE] = sid_word_t'(mode);
        s.prm[PRM_PERIOD] = (j % 2 == 0) ? 32'd64 : 32'd65535;
        prepare_axis((i + j) % NUM_AXES, s.prm);
        check_coefficients((i + j) % NUM_AXES);
      end
    end
    report_directed("preparation at the ends of the parameter ranges", errors_before);

    errors_before = errors;
    s = plain_setup();
    prepare_axis(0, s.prm);
    check_coefficients(0);
    s.prm[PRM_TS] = coef_encode(0.01);
    s.prm[PRM_LD] = coef_encode(9.0);
    s.prm[PRM_PERIOD] = 32'd0;
    prepare_axis(1, s.prm);
    check_coefficients(1);
    report_directed("sets outside the ranges (PI set with zero machine words, P = 0, Ld/Ts 900)",
                    errors_before);
  endtask

  // chunk numbers past the program write nothing
  task automatic test_prepare_stray_chunks();
    sid_ref_result_t result;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = draw_deadbeat_setup();
    prepare_axis(1, s.prm);
    check_coefficients(1);
    shadow_set[1] = draw_deadbeat_setup().prm;
    for (int c = PREP_CHUNKS; c < 2 ** PREP_CHUNK_W; c++) begin
      job = empty_job(1);
      job.kind = JOB_PREPARE;
      job.chunk = c;
      job.coef_bank = coef_active[1];
      job.prep_active = 1'($urandom);
      run_job(job, draw_setup().prm, 0, result);
    end
    shadow_set[1] = s.prm;
    check_coefficients(1);
    report_directed("chunks 8 to 15 leave the bank alone", errors_before);
  endtask

  // the readback shows the bank that coef_active names; preparation of the other bank is unseen
  task automatic test_prepare_readback();
    sid_ref_result_t result;
    sid_ref_job_t job;
    axis_setup_t set_a;
    axis_setup_t set_b;
    int errors_before;
    errors_before = errors;
    apply_reset(2);
    check_coefficients(3);
    set_a = draw_deadbeat_setup();
    set_b = draw_deadbeat_setup();
    prepare_axis(3, set_a.prm);
    check_coefficients(3);
    shadow_set[3] = set_b.prm;
    for (int c = 0; c < PREP_CHUNKS; c++) begin
      job = empty_job(3);
      job.kind = JOB_PREPARE;
      job.chunk = c;
      job.coef_bank = !coef_active[3];
      run_job(job, set_b.prm, 0, result);
    end
    check_coefficients(3);
    switch_bank(3);
    check_coefficients(3);
    switch_bank(3);
    check_coefficients(3);
    report_directed("readback of the active bank only", errors_before);

    // a core reset in the middle of a preparation clears both banks
    errors_before = errors;
    shadow_set[3] = set_a.prm;
    for (int c = 0; c < PREP_CHUNKS / 2; c++) begin
      job = empty_job(3);
      job.kind = JOB_PREPARE;
      job.chunk = c;
      job.coef_bank = !coef_active[3];
      run_job(job, set_a.prm, 0, result);
    end
    apply_reset(1);
    check_coefficients(3);
    switch_bank(3);
    check_coefficients(3);
    prepare_axis(3, set_a.prm);
    check_coefficients(3);
    report_directed("core reset clears both banks, preparation after it", errors_before);
  endtask

  task automatic run_prepare_tests();
    test_prepare_readback();
    test_prepare_corners();
    test_prepare_stray_chunks();
    test_prepare_random();
    report_coefficients();
  endtask
