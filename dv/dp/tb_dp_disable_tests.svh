  // a disable of the job's axis from the issue up to the cycle before vref.valid drops the reference
  task automatic test_disable();
    sid_ref_result_t result;
    axis_setup_t s;
    sid_law_e laws[3] = '{LAW_PI, LAW_DEADBEAT, LAW_HYST_VAR};
    int vref_at;
    int last;
    int errors_before;
    apply_reset(2);
    foreach (laws[l]) begin
      errors_before = errors;
      s = (laws[l] == LAW_HYST_VAR) ? plain_hyst_setup(laws[l]) : plain_both_setup();
      prepare_axis(l, s.prm);
      program_timing(laws[l] == LAW_HYST_VAR ? hyst_job(l, s, 0.1, 0.2, 0.1, 0.3, 1.0, 300, 500, 400) :
                     deadbeat_job(l, s, 0.1, 0.2, 0.1, 0.3, 1.0), vref_at, last);
      for (int from = -1; from <= vref_at + 1; from++) begin
        // every cycle near both ends of the job, and a few inside
        if (from > 3 && from < vref_at - 3 && from % 17 != 0) continue;
        disable_from = from;
        disable_length = (from % 3 == 0) ? 1 : 2 + from % 5;
        case (laws[l])
          LAW_PI: run_job(plain_job(l, s, 0.1, 0.2, 0.1, 0.3, 1.0), s.prm, 0, result);
          LAW_DEADBEAT: run_job(deadbeat_job(l, s, 0.1, 0.2, 0.1, 0.3, 1.0), s.prm, 0, result);
          default: run_job(hyst_job(l, s, 0.1, 0.2, 0.1, 0.3, 1.0, 300, 500, 400), s.prm, 0, result);
        endcase
        disable_from = -1;
        run_job(plain_job(l, s, 0.1, 0.2, 0.1, 0.3, 1.0), s.prm, 0, result);
      end
      report_directed($sformatf("%s job with its axis disabled while it runs: no reference",
                                law_name(laws[l])), errors_before);
    end
    test_disable_observer();
  endtask

  // enables of the job's axis through the entry wait, up to the cycle after obs.valid
  task automatic entry_wait_enables(int unsigned axis, int last);
    for (int r = last + 2; r <= last + OBS_ENTRY_DELAY + 1; r++) begin
      tick();
      request = 1'b1;
      scramble_job();
      scramble_ontime(NUM_AXES);
      drive_enables(axis, r);
    end
  endtask

  // an observer job without restart, re-seed or hold, drawn whole so that its current still
  // steers e_hat inside the format
  function automatic sid_ref_job_t next_observer_job(int unsigned axis, sid_law_e law);
    sid_ref_job_t job;
    resync_model(axis);
    do job = draw_observer_job(axis, law); while (job.restart || job.hold || obs_fields.reseed);
    return job;
  endfunction

  // a disable from the issue up to the cycle before obs.valid drops the observer entry
  task automatic test_disable_observer();
    sid_ref_result_t result;
    sid_ref_job_t job;
    sid_law_e laws[3] = '{LAW_PI, LAW_DEADBEAT, LAW_HYST_VAR};
    int vref_at;
    int last;
    int entries_before;
    int dropped_before;
    int dropped_expected;
    int errors_before;
    apply_reset(2);
    foreach (laws[l]) begin
      errors_before = errors;
      entries_before = obs_entries;
      dropped_before = obs_dropped;
      dropped_expected = 0;
      setup[l] = draw_observer_setup(laws[l]);
      prepare_axis(l, setup[l].prm);
      job = draw_observer_job(l, laws[l]);
      job.restart = 1'b1;
      job.init = 1'b1;
      job.hold = 1'b0;
      obs_fields.reseed = 1'b0;
      run_job(job, setup[l].prm, 0, result);
      obs_fields.observe = 1'b0;

      for (int from = -1; from <= DEADBEAT_RESEED_LAST + 2 * OBS_ENTRY_DELAY; from++) begin
        job = next_observer_job(l, laws[l]);
        program_timing(job, vref_at, last);
        last = obs_length(job);

        // near the issue, vref.valid and done, every cycle of the wait, and a few inside
        if (from > 3 && (from < vref_at - 2 || from > vref_at + 1) && from < last - 4 &&
            from % 23 != 0)
          continue;
        if (from > last + OBS_ENTRY_DELAY + 1) break;
        disable_from = from;
        disable_length = (from % 3 == 0) ? 1 : 2 + from % 5;
        if (from >= 0 && from < last + OBS_ENTRY_DELAY) dropped_expected++;
        run_job(job, setup[l].prm, 0, result);
        entry_wait_enables(l, last);
        obs_fields.observe = 1'b0;

        // the next observer job of the axis gives its entry as before, and the next disable
        // comes after it
        disable_from = -1;
        job = next_observer_job(l, laws[l]);
        last = obs_length(job);
        run_job(job, setup[l].prm, 0, result);
        entry_wait_enables(l, last);
        obs_fields.observe = 1'b0;
      end
      idle_cycles(OBS_ENTRY_DELAY + 1);
      $display("%s observer jobs with a disable: %0d entries, %0d dropped, %0d drops expected",
               law_name(laws[l]), obs_entries - entries_before, obs_dropped - dropped_before,
               dropped_expected);
      if (obs_dropped - dropped_before != dropped_expected)
        fail($sformatf("%0d observer entries dropped, expected %0d",
                       obs_dropped - dropped_before, dropped_expected));
      if (obs_entries - entries_before == 0 || dropped_expected == 0)
        fail("no observer entry or no dropped entry");
      report_directed($sformatf(
                      "%s observer job with its axis disabled up to its entry: no entry",
                      law_name(laws[l])), errors_before);
    end
  endtask
