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
  endtask
