  localparam int DEADBEAT_JOBS = 10000;
  localparam real DEADBEAT_SUM_BOUND = 200.0;
  localparam real DEADBEAT_PREDICT_BOUND = 24.0;

  // filter share field of OSR 50, divider 20 and a 2000-cycle interval: 13 OSR D / (64 N)
  localparam logic [15:0] DEADBEAT_BENCH_SHARE = 16'd6656;

  // share of random jobs drawn in field weakening: negative d current above base speed on a low
  // dc link, where the cross-coupling voltages exceed the dc link
  localparam real DEADBEAT_WEAKENING = 0.3;

  // cross-coupling voltages at or above the guarded dc link
  function automatic bit deadbeat_coupled(sid_ref_result_t r, sid_prm_words_t prm);
    sid_ref_machine_t m;
    m = machine_of(prm);
    return abs_real(r.speed * m.ind_d * r.id) >= r.vdc_guarded ||
        abs_real(r.speed * m.ind_q * r.iq) >= r.vdc_guarded;
  endfunction

  // the accuracy conditions of the deadbeat law, with margin
  function automatic bit deadbeat_in_bounds(sid_ref_result_t r, sid_prm_words_t prm,
                                            sid_ref_job_t job);
    sid_ref_machine_t m;
    real w;
    real gain;
    real terms[10];
    bit ok;
    m = machine_of(prm);
    w = r.speed;
    gain = 2.0 - m.resistance * m.interval / m.ind_d - m.resistance * m.interval / m.ind_q;
    ok = prm_q15(prm[PRM_VLIMIT]) * r.vdc_guarded >= 0.125;
    ok &= abs_real(w) < DEADBEAT_PREDICT_BOUND;
    ok &= abs_real(w * m.ind_d * gain) < DEADBEAT_SUM_BOUND;
    ok &= abs_real(w * m.ind_q * gain) < DEADBEAT_SUM_BOUND;
    ok &= abs_real(r.applied_in_d - m.resistance * r.id + w * m.ind_q * r.iq) < DEADBEAT_PREDICT_BOUND;
    ok &= abs_real(r.applied_in_q - m.resistance * r.iq - w * m.ind_d * r.id - w * m.flux) <
        DEADBEAT_PREDICT_BOUND;
    ok &= abs_real(r.before_in_d) < DEADBEAT_PREDICT_BOUND &&
        abs_real(r.before_in_q) < DEADBEAT_PREDICT_BOUND;
    ok &= abs_real(r.applied_in_d - r.before_in_d) < DEADBEAT_PREDICT_BOUND &&
        abs_real(r.applied_in_q - r.before_in_q) < DEADBEAT_PREDICT_BOUND;
    ok &= abs_real(r.correction_d) < DEADBEAT_PREDICT_BOUND &&
        abs_real(r.correction_q) < DEADBEAT_PREDICT_BOUND;
    ok &= abs_real(r.next_id) < DEADBEAT_PREDICT_BOUND && abs_real(r.next_iq) < DEADBEAT_PREDICT_BOUND;
    terms[0] = m.resistance * r.next_id;
    terms[1] = w * m.ind_q * r.next_iq;
    terms[2] = m.ind_d / m.interval * (q15_value(job.id_ref) - r.next_id);
    terms[3] = m.ind_d / m.interval * (q15_value(job.id_ref) - r.id);
    terms[4] = m.resistance * r.next_iq + w * m.ind_d * r.next_id + w * m.flux;
    terms[5] = m.ind_q / m.interval * (q15_value(job.iq_ref) - r.next_iq);
    terms[6] = m.ind_q / m.interval * (q15_value(job.iq_ref) - r.iq);
    terms[7] = terms[0] - terms[1];
    terms[8] = 2.0 * w * m.ind_d * r.id;
    terms[9] = 2.0 * w * m.ind_q * r.iq;
    foreach (terms[k]) ok &= abs_real(terms[k]) < DEADBEAT_SUM_BOUND;
    ok &= abs_real(r.volt_d) < DEADBEAT_SUM_BOUND && abs_real(r.volt_q) < DEADBEAT_SUM_BOUND;
    return ok;
  endfunction

  // references that put the deadbeat voltage at a target, as a fraction of the dc link
  function automatic bit aim_deadbeat(ref sid_ref_job_t job, input sid_prm_words_t prm,
                                      real target_d, real target_q);
    sid_ref_result_t probe;
    sid_ref_machine_t m;
    real ref_d;
    real ref_q;
    m = machine_of(prm);
    job.id_ref = '0;
    job.iq_ref = '0;
    probe = model.predict(job, prm);
    ref_d = (target_d * probe.vdc_guarded - probe.volt_d) * m.interval / m.ind_d;
    ref_q = (target_q * probe.vdc_guarded - probe.volt_q) * m.interval / m.ind_q;
    if (ref_d < -1.0 || ref_d > 0.9999 || ref_q < -1.0 || ref_q > 0.9999) return 1'b0;
    job.id_ref = q15_encode(ref_d);
    job.iq_ref = q15_encode(ref_q);
    return deadbeat_in_bounds(model.predict(job, prm), prm, job);
  endfunction

  // filter share field: off, around the shares of usual filters, or anywhere in the field
  function automatic logic [15:0] draw_share_field();
    if (chance(0.2)) return '0;
    if (chance(0.6)) return 16'($urandom_range(0, 20000));
    return 16'($urandom_range(0, 65535));
  endfunction

  function automatic axis_setup_t draw_deadbeat_setup();
    axis_setup_t s;
    sid_prm_mode_t mode;
    s = draw_setup();
    draw_machine(s);
    mode = sid_prm_mode_t'(s.prm[PRM_MODE]);
    mode.law = LAW_DEADBEAT;
    s.prm[PRM_MODE] = sid_word_t'(mode);
    s.prm[PRM_VLIMIT][31:16] = draw_share_field();
    return s;
  endfunction

  // one random deadbeat job; restart and hold jobs among them
  function automatic sid_ref_job_t draw_deadbeat_job(int unsigned axis, real on_circle = 0.45);
    sid_ref_job_t job;
    real magnitude;
    real direction;
    real radius;
    real vdc;
    real vdc_min;
    real speed;
    bit ok;
    axis_setup_t s;

    s = setup[axis];
    radius = prm_q15(s.prm[PRM_VLIMIT]);
    vdc_min = prm_q15(s.prm[PRM_VDC_MIN]);
    for (int attempt = 0; attempt < 200; attempt++) begin
      job = empty_job(axis);
      job.law = LAW_DEADBEAT;
      job.coef_bank = coef_active[axis];
      if (chance(DEADBEAT_WEAKENING)) begin
        vdc = chance(0.2) ? uniform(-0.2, vdc_min) : uniform(vdc_min, 0.7);
        speed = chance(0.5) ? uniform(0.8, 2.5) : -uniform(0.8, 2.5);
        operating_point(job, s, -uniform(0.2, 1.0), uniform(-0.9, 0.9), uniform(0.0, 1.0), vdc,
                        speed);
      end else begin
        magnitude = $sqrt(uniform(0.0, 1.0));
        direction = uniform(0.0, TWO_PI);
        vdc = chance(0.05) ? uniform(-0.2, vdc_min) : uniform(0.5, 1.2);
        operating_point(job, s, magnitude * $cos(direction), magnitude * $sin(direction),
                        uniform(0.0, 1.0), vdc, uniform(-1.2, 1.2));
      end
      if (chance(0.04)) begin
        job.restart = 1'b1;
        job.init = 1'b1;
      end else if (chance(0.03)) begin
        job.init = 1'b1;
      end else if (chance(0.03)) begin
        job.hold = 1'b1;
      end
      if (!chance(on_circle)) magnitude = radius * 0.97 * $sqrt(uniform(0.0, 1.0));
      else if (chance(0.8)) magnitude = radius * uniform(1.03, 3.0);
      else magnitude = radius * log_uniform(3.0, 80.0);
      direction = uniform(0.0, TWO_PI);
      ok = aim_deadbeat(job, s.prm, magnitude * $cos(direction), magnitude * $sin(direction));
      if (ok) return job;
    end
    $fatal(1, "no deadbeat operating point inside the format for axis %0d", axis);
    return job;
  endfunction

  // fixed deadbeat set: Ld/Ts = 60, Lq/Ts = 80
  function automatic axis_setup_t plain_deadbeat_setup();
    axis_setup_t   s;
    sid_prm_mode_t mode;
    s = plain_setup();
    mode = sid_prm_mode_t'(s.prm[PRM_MODE]);
    mode.law = LAW_DEADBEAT;
    mode.ff_enable = 1'b0;
    s.prm[PRM_MODE] = sid_word_t'(mode);
    s.prm[PRM_TS] = coef_encode(0.005);
    s.prm[PRM_LD] = coef_encode(0.3);
    s.prm[PRM_LQ] = coef_encode(0.4);
    s.prm[PRM_R] = coef_encode(0.02);
    s.prm[PRM_PSI] = coef_encode(0.8);
    s.prm[PRM_VLIMIT] = q15_word(0.9);
    s.prm[PRM_VLIMIT][31:16] = DEADBEAT_BENCH_SHARE;
    return s;
  endfunction

  function automatic sid_ref_job_t deadbeat_job(int unsigned axis, axis_setup_t s, real id,
                                                real iq, real id_ref, real iq_ref, real vdc,
                                                real speed = 0.3);
    sid_ref_job_t job;
    job = empty_job(axis);
    job.law = LAW_DEADBEAT;
    job.coef_bank = coef_active[axis];
    operating_point(job, s, id, iq, 0.3, vdc, speed);
    job.id_ref = q15_encode(id_ref);
    job.iq_ref = q15_encode(iq_ref);
    return job;
  endfunction

  // derived coefficients of the active bank against double precision
  real coef_max_error[COEF_WORDS];
  real coef_max_ratio[COEF_WORDS];
  int coef_checks;
  int coef_out_of_range;

  // words of the observer, held to their bounds while 2^7 <= W Ts < 2^22 and |c| < 32
  int obs_words_out_of_range;

  function automatic void observer_words(sid_prm_words_t prm, ref sid_ref_coef_t expected);
    sid_ref_machine_t m;
    real wts;
    m = machine_of(prm);
    wts = coef_value(prm[PRM_WSCALE]) * m.interval;
    expected.value[COEF_OBS_SALIENCY] = (m.ind_d - m.ind_q) * m.interval / m.ind_d;
    expected.value[COEF_OBS_WTS] = wts;
    expected.tolerance[COEF_OBS_SALIENCY] = pow2(-16);
    expected.tolerance[COEF_OBS_WTS] = pow2(-16);
    expected.floor[COEF_OBS_SALIENCY] = pow2(-24);
    expected.floor[COEF_OBS_WTS] = 0.0;
    if (abs_real(expected.value[COEF_OBS_SALIENCY]) >= 32.0) begin
      expected.used[COEF_OBS_SALIENCY] = 1'b0;
      obs_words_out_of_range++;
    end
    if (wts < pow2(7) || wts >= pow2(22)) begin
      expected.used[COEF_OBS_WTS] = 1'b0;
      obs_words_out_of_range++;
    end
  endfunction

  task automatic check_coefficients_body(int unsigned axis);
    sid_ref_coef_t expected;
    sid_prm_words_t source;
    sid_coef_words_t words;
    sid_ref_machine_t m;
    real seen[COEF_WORDS];
    real error;
    real allowed;
    bit bank;
    repeat (COEF_SWITCH_CYCLES) begin
      tick();
      check_idle();
      scramble_job();
    end
    bank = coef_active[axis];
    words = cfg_bus.dp_coef[axis];
    if (model.bank_clear[axis][bank]) begin
      if (words !== '0) fail($sformatf("cleared bank %0d of axis %0d reads non-zero", bank, axis));
      return;
    end
    if (!model.bank_valid[axis][bank]) return;
    for (int w = 0; w < COEF_WORDS; w++) begin
      if ($isunknown(words[w]) || (words[w] & 32'hC0FC_0000) != 0)
        fail($sformatf("COEF%0d of axis %0d is not a well-formed word: %h", w, axis, words[w]));
      seen[w] = coef_value(words[w]);
    end
    source = model.bank_set[axis][bank];

    // the values are held to their bounds by the preparation test alone
    if (test_name != "prepare") return;
    if (!sid_ref_model::prepare_in_range(source)) begin
      coef_out_of_range++;
      return;
    end
    m = machine_of(source);
    expected = sid_ref_model::derive(source, seen[COEF_GD_HI], seen[COEF_GQ_HI]);
    observer_words(source, expected);
    coef_checks++;
    for (int w = 0; w < COEF_WORDS; w++) begin
      if (!expected.used[w]) continue;
      if (w == COEF_GD_LO || w == COEF_GQ_LO) begin
        // the rounded gain and its remainder together
        error = abs_real(seen[w] + seen[w-2] - expected.value[w-2]);
        allowed = pow2(-20) * abs_real(expected.value[w-2]);
      end else begin
        error = abs_real(seen[w] - expected.value[w]);
        allowed = expected.tolerance[w] * abs_real(expected.value[w]);
        if (expected.floor[w] > allowed) allowed = expected.floor[w];
        allowed += expected.extra[w];
      end
      if (words[w][OPERAND_W-1:0] == '0 && words[w] !== '0)
        fail($sformatf("COEF%0d of axis %0d: zero value reads %h", w, axis, words[w]));
      if (expected.value[w] != 0.0 && error / abs_real(expected.value[w]) > coef_max_error[w])
        coef_max_error[w] = error / abs_real(expected.value[w]);
      if (allowed > 0.0 && error / allowed > coef_max_ratio[w]) coef_max_ratio[w] = error / allowed;
      if (error > allowed)
        fail($sformatf(
             "COEF%0d of axis %0d: expected %.9g, seen %h = %.9g (error %.3g, allowed %.3g); Ts %.6g Ld %.6g Lq %.6g R %.6g psi %.6g",
             w,
             axis,
             expected.value[w],
             words[w],
             seen[w],
             error,
             allowed,
             m.interval,
             m.ind_d,
             m.ind_q,
             m.resistance,
             m.flux
             ));
    end
  endtask

  function automatic void report_coefficients();
    $display("derived coefficients checked on %0d prepared sets (%0d more outside the ranges)",
             coef_checks, coef_out_of_range);
    $display("observer words left unchecked outside their ranges: %0d", obs_words_out_of_range);
    for (int w = 0; w < COEF_WORDS; w++) begin
      $display("COEF%0d: max relative error %.3g, %.3f of its bound", w, coef_max_error[w],
               coef_max_ratio[w]);
    end
  endfunction

  // a step in iq from rest, then saturation on the circle
  task automatic test_deadbeat_directed();
    sid_ref_result_t result;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    apply_reset(2);
    s = plain_deadbeat_setup();
    prepare_axis(1, s.prm);
    check_coefficients(1);
    run_job(deadbeat_job(1, s, 0.0, 0.0, 0.0, 0.0, 1.0, 0.0), s.prm, 0, result);
    if (result.limited) fail("model: zero reference at rest reaches the limit");
    run_job(deadbeat_job(1, s, 0.0, 0.0, 0.0, 0.005, 1.0, 0.0), s.prm, 0, result);
    run_job(deadbeat_job(1, s, 0.0, 0.003, 0.0, 0.005, 1.0, 0.0), s.prm, 0, result);
    report_directed("deadbeat: small step at rest, inside the circle", errors_before);

    // a large step: on the circle, and the next prediction uses the limited voltage
    errors_before = errors;
    for (int k = 0; k < 4; k++) begin
      run_job(deadbeat_job(1, s, 0.0, 0.05 * k, 0.0, 0.5, 0.8, 0.2), s.prm, 0, result);
      if (!result.limited) fail("model: large step stays inside the circle");
    end
    run_job(deadbeat_job(1, s, 0.0, 0.45, 0.0, 0.5, 0.8, 0.2), s.prm, 0, result);
    report_directed("deadbeat: large step on the circle, prediction from the limited voltage",
                    errors_before);

    // speed terms with ff_enable clear
    errors_before = errors;
    run_job(deadbeat_job(1, s, 0.2, 0.3, 0.2, 0.3, 1.0, 0.9), s.prm, 0, result);
    run_job(deadbeat_job(1, s, 0.2, 0.3, 0.2, 0.3, 1.0, -0.9), s.prm, 1, result);
    report_directed("deadbeat: cross-coupling and back-EMF at +-0.9 speed", errors_before);

    // sample correction: a step from rest leaves U - P = U for the next job, which the share
    // takes off its currents; a restart clears P with U, and a field of 0 turns it off
    errors_before = errors;
    job = deadbeat_job(1, s, 0.0, 0.0, 0.0, 0.0, 1.0, 0.0);
    job.restart = 1'b1;
    job.init = 1'b1;
    run_job(job, s.prm, 0, result);
    run_job(deadbeat_job(1, s, 0.0, 0.0, 0.005, 0.008, 1.0, 0.0), s.prm, 0, result);
    if (result.limited) fail("model: the step for the correction reaches the limit");
    run_job(deadbeat_job(1, s, 0.004, 0.007, 0.005, 0.008, 1.0, 0.0), s.prm, 0, result);
    if (abs_real(result.correction_d) * Q15_SCALE < 8.0 ||
        abs_real(result.correction_q) * Q15_SCALE < 8.0)
      fail($sformatf("model: correction %.5f %.5f after a step too small to tell",
                     result.correction_d, result.correction_q));
    run_job(deadbeat_job(1, s, 0.005, 0.008, 0.005, 0.008, 1.0, 0.0), s.prm, 0, result);
    job = deadbeat_job(1, s, 0.005, 0.008, 0.005, 0.008, 1.0, 0.0);
    job.restart = 1'b1;
    job.init = 1'b1;
    run_job(job, s.prm, 0, result);
    if (result.correction_d != 0.0 || result.correction_q != 0.0)
      fail("model: a restart job corrects its sample");
    run_job(deadbeat_job(1, s, 0.005, 0.008, 0.005, 0.008, 1.0, 0.0), s.prm, 0, result);
    s.prm[PRM_VLIMIT][31:16] = '0;
    run_job(deadbeat_job(1, s, 0.0, 0.0, 0.005, -0.008, 1.0, 0.0), s.prm, 0, result);
    run_job(deadbeat_job(1, s, 0.004, -0.007, 0.005, -0.008, 1.0, 0.0), s.prm, 0, result);
    if (result.correction_d != 0.0 || result.correction_q != 0.0)
      fail("model: a share of 0 corrects the sample");
    report_directed("deadbeat: sample correction by the filter share, cleared by a restart, off at 0",
                    errors_before);
  endtask

  // jobs read the bank they name: two sets prepared into the two banks of one axis
  task automatic test_deadbeat_banks();
    sid_ref_result_t result;
    axis_setup_t set_a;
    axis_setup_t set_b;
    sid_ref_job_t job;
    int errors_before;
    errors_before = errors;
    apply_reset(2);
    set_a = draw_deadbeat_setup();
    set_b = draw_deadbeat_setup();
    prepare_axis(2, set_a.prm);
    prepare_axis(2, set_b.prm);
    for (int k = 0; k < 8; k++) begin
      setup[2] = (k % 2 == 0) ? set_b : set_a;
      job = draw_deadbeat_job(2, 0.3);
      job.coef_bank = (k % 2 == 0) ? coef_active[2] : !coef_active[2];
      run_job(job, setup[2].prm, 0, result);
    end
    report_directed("deadbeat: each job reads the coefficient bank it names", errors_before);
  endtask

  // hold jobs under deadbeat leave the reference and the last voltage alone
  task automatic test_deadbeat_hold();
    sid_ref_result_t result;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = plain_deadbeat_setup();
    prepare_axis(0, s.prm);
    run_job(deadbeat_job(0, s, 0.1, 0.1, 0.1, 0.12, 0.9), s.prm, 0, result);
    for (int k = 0; k < 3; k++) begin
      job = deadbeat_job(0, s, uniform(-0.5, 0.5), uniform(-0.5, 0.5), 0.0, 0.0, 0.9);
      job.hold = 1'b1;
      run_job(job, s.prm, 0, result);
    end
    run_job(deadbeat_job(0, s, 0.1, 0.12, 0.1, 0.12, 0.9), s.prm, 0, result);
    report_directed("deadbeat: hold jobs", errors_before);
  endtask

  // random samples on four axes; new sets are prepared chunk by chunk between jobs
  task automatic test_deadbeat_random();
    sid_ref_result_t result;
    sid_ref_job_t job;
    axis_setup_t pending_setup[NUM_AXES];
    bit pending[NUM_AXES];
    int next_chunk[NUM_AXES];
    int unsigned axis;
    int unsigned other;
    int errors_before;
    int limited_before;
    int unlimited_before;
    int restart_before;
    int new_sets;
    int corrected;
    real largest_correction;
    errors_before = errors;
    apply_reset(3);
    foreach (setup[a]) begin
      setup[a] = draw_deadbeat_setup();
      prepare_axis(a, setup[a].prm);
      check_coefficients(a);
      pending[a] = 1'b0;
    end
    foreach (test_max_error[k]) test_max_error[k] = 0.0;
    foreach (test_over_count[k]) test_over_count[k] = 0;
    foreach (coupled_max_error[k]) coupled_max_error[k] = 0.0;
    coupled_jobs = 0;
    coupled_limited = 0;
    limited_before = law_limited[LAW_DEADBEAT];
    unlimited_before = law_unlimited[LAW_DEADBEAT];
    restart_before = law_restart[LAW_DEADBEAT];
    new_sets = 0;
    corrected = 0;
    largest_correction = 0.0;
    for (int n = 0; n < DEADBEAT_JOBS; n++) begin
      axis = $urandom_range(NUM_AXES - 1);

      // a commit starts a preparation, whose chunks fill the gaps between jobs
      other = $urandom_range(NUM_AXES - 1);
      if (!pending[other] && chance(0.01)) begin
        pending_setup[other] = draw_deadbeat_setup();
        pending[other] = 1'b1;
        next_chunk[other] = 0;
        shadow_set[other] = pending_setup[other].prm;
      end
      if (pending[other] && chance(0.6)) begin
        job = empty_job(other);
        job.kind = JOB_PREPARE;
        job.chunk = next_chunk[other];
        job.coef_bank = !coef_active[other];
        run_job(job, setup[other].prm, $urandom_range(2), result);
        next_chunk[other]++;
        if (next_chunk[other] == PREP_CHUNKS) begin
          switch_bank(other);
          setup[other] = pending_setup[other];
          pending[other] = 1'b0;
          new_sets++;
        end
      end

      job = draw_deadbeat_job(axis);
      coupled_job = deadbeat_coupled(model.predict(job, setup[axis].prm), setup[axis].prm);
      run_job(job, setup[axis].prm, chance(0.3) ? 0 : $urandom_range(1, 3), result);
      if (abs_real(result.correction_d) + abs_real(result.correction_q) > 2.0 / Q15_SCALE)
        corrected++;
      if (abs_real(result.correction_d) > largest_correction)
        largest_correction = abs_real(result.correction_d);
      if (abs_real(result.correction_q) > largest_correction)
        largest_correction = abs_real(result.correction_q);
      if (coupled_job) begin
        coupled_jobs++;
        if (result.limited) coupled_limited++;
      end
      coupled_job = 1'b0;
    end
    random_max_error = test_max_error;
    random_over_count = test_over_count;
    random_limited = law_limited[LAW_DEADBEAT] - limited_before;
    random_unlimited = law_unlimited[LAW_DEADBEAT] - unlimited_before;
    $display(
        "random deadbeat jobs: %0d, %0d on the voltage circle, %0d inside it, %0d restart, %0d sets prepared between jobs",
        DEADBEAT_JOBS, random_limited, random_unlimited,
        law_restart[LAW_DEADBEAT] - restart_before, new_sets);
    foreach (random_max_error[k])
      $display("random deadbeat jobs: %s max error %.3f LSB, %0d over %.0f LSB", field_name[k],
               random_max_error[k], random_over_count[k], TOLERANCE_LSB);
    $display(
        "random deadbeat jobs with |w Ld i_d| or |w Lq i_q| at or above V: %0d, %0d on the voltage circle",
        coupled_jobs, coupled_limited);
    foreach (coupled_max_error[k])
      $display("random deadbeat jobs with |w Ld i_d| or |w Lq i_q| at or above V: %s max error %.3f LSB",
               field_name[k], coupled_max_error[k]);
    $display("random deadbeat jobs with a sample correction above 2 LSB: %0d, largest %.4f per unit",
             corrected, largest_correction);
    if (corrected < DEADBEAT_JOBS / 4)
      fail($sformatf("only %0d random deadbeat jobs with a sample correction above 2 LSB", corrected));
    if (coupled_jobs < DEADBEAT_JOBS / 10)
      fail($sformatf("only %0d random deadbeat jobs with the cross-coupling voltages above V",
                     coupled_jobs));
    report_directed($sformatf("%0d random deadbeat jobs", DEADBEAT_JOBS), errors_before);
  endtask

  task automatic run_deadbeat_tests();
    test_deadbeat_directed();
    test_deadbeat_banks();
    test_deadbeat_hold();
    test_deadbeat_random();
  endtask
