module sid_sched
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    sid_cfg_if.sched cfg,
    sid_pm_if.sched pm,
    sid_event_if.sched events,
    sid_sample_if.sched sample,
    sid_angle_if.sched angle,
    sid_switch_if.sched sw,
    sid_job_if.sched job,
    sid_vref_if.sched vref,
    sid_trip_if.unit trip,
    sid_fault_if.sched fault
);

  localparam int COUNT_W = 16;
  localparam int LIMIT_W = 8;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int PREP_COUNT_W = PREP_CHUNK_W + 1;
  localparam logic [PREP_COUNT_W-1:0] PREP_TOTAL = PREP_COUNT_W'(PREP_CHUNKS);

  localparam int ST_JOBS = 0;
  localparam int ST_OVERRUN = 1;
  localparam int ST_SKIPPED = 2;
  localparam int ST_LATENCY = 3;
  localparam int ST_APPLY = 4;
  localparam int ST_STATE = 5;
  localparam int ST_GATE_SKIPS = 6;
  localparam int EVENT_DELAY_WORD = CFG_PWM_FIRST + 1;

  typedef struct packed {
    logic [14:0] reserved;
    logic stats_clear;
    logic [CH_PER_AXIS-1:0] ch_ignore;
    logic [3:0] reserved_prep;
    logic [LIMIT_W-1:0] missed_limit;
  } sched_ctrl_t;

  function automatic logic [COUNT_W-1:0] saturating_inc(input logic [COUNT_W-1:0] value);
    return (value == COUNT_MAX) ? value : value + 1'b1;
  endfunction

  // configuration views
  sched_ctrl_t   ctrl[NUM_AXES];
  sid_prm_mode_t mode[NUM_AXES];

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      ctrl[n] = sched_ctrl_t'(cfg.cfg[n][CFG_SCHED_FIRST]);
      mode[n] = sid_prm_mode_t'(cfg.prm[n][PRM_MODE]);
    end
  end

  // free-running time base
  sid_time_t time_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  // slot state
  logic [NUM_AXES-1:0] slot_trig;
  logic [NUM_AXES-1:0] slot_samples;
  logic [NUM_AXES-1:0] slot_park;
  logic [NUM_AXES-1:0] slot_out;
  logic [NUM_AXES-1:0] slot_late;
  logic [NUM_AXES-1:0] slot_async;
  sid_time_t slot_deadline[NUM_AXES];
  logic [EVENT_TAG_W-1:0] tag_count_q[NUM_AXES];
  logic [EVENT_TAG_W-1:0] event_tag_q[NUM_AXES];

  sid_sample_t sample_data[NUM_AXES][CH_PER_AXIS];
  logic [NUM_AXES-1:0] sample_bad;
  sid_trig_t park_sin[NUM_AXES];
  sid_trig_t park_cos[NUM_AXES];
  sid_trig_t out_sin[NUM_AXES];
  sid_trig_t out_cos[NUM_AXES];

  // running control job
  logic run_valid;
  logic [AXIS_W-1:0] run_axis;

  // issue and apply state
  logic issue_q;
  logic [NUM_AXES-1:0] apply_q;
  logic [NUM_AXES-1:0] apply_hold_q;
  logic reserve_valid;
  logic [AXIS_W-1:0] reserve_axis;
  logic [PREP_COUNT_W-1:0] prep_count[NUM_AXES];

  // coefficient banks
  logic [NUM_AXES-1:0] coef_bank_q;
  logic [NUM_AXES-1:0] coef_valid_q;

  // integrator flag state
  logic [NUM_AXES-1:0] init_request;
  logic [NUM_AXES-1:0] restart_request;
  logic [NUM_AXES-1:0] axis_enable_q;
  logic [NUM_AXES-1:0] angle_valid_q;
  logic parked_q;
  sid_law_e law_prev[NUM_AXES];

  // statistics
  logic [WIDE_W-1:0] job_count[NUM_AXES];
  logic [COUNT_W-1:0] refill_count[NUM_AXES];
  logic [COUNT_W-1:0] late_count[NUM_AXES];
  logic [COUNT_W-1:0] skip_count[NUM_AXES];
  logic [COUNT_W-1:0] gate_skip_count[NUM_AXES];
  logic [COUNT_W-1:0] miss_run[NUM_AXES];
  logic [COUNT_W-1:0] apply_job_count[NUM_AXES];
  logic [COUNT_W-1:0] apply_free_count[NUM_AXES];
  logic [COUNT_W-1:0] latency_last[NUM_AXES];
  logic [COUNT_W-1:0] latency_max[NUM_AXES];

  // slot events
  logic [NUM_AXES-1:0] trigger;
  logic [NUM_AXES-1:0] slot_clear;
  logic [NUM_AXES-1:0] complete;
  logic [NUM_AXES-1:0] skip;
  logic [NUM_AXES-1:0] gate_skip;
  logic [NUM_AXES-1:0] check_skip;
  logic [NUM_AXES-1:0] ready;
  logic [NUM_AXES-1:0] result_here;
  logic [NUM_AXES-1:0] pair_stale;
  logic [NUM_AXES-1:0] pair_park;
  logic [NUM_AXES-1:0] pair_out;
  logic [NUM_AXES-1:0] completing;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      trigger[n] = events.job_event[n] && cfg.axis_enable[n] && !pm.parked;
      slot_clear[n] = !cfg.axis_enable[n] || pm.parked;
      complete[n] = slot_trig[n] && slot_samples[n] && slot_park[n] && slot_out[n];
      skip[n] = complete[n] && (sample_bad[n] || !coef_valid_q[n] || !angle.valid[n]);
      ready[n] = complete[n] && !sample_bad[n] && coef_valid_q[n] && angle.valid[n];
      // A slot that waits for its angle is a gate skip whatever its samples. It neither counts
      // toward the missed cause nor pulses evt_skipped, so a loss of the angle raises one cause.
      gate_skip[n] = skip[n] && !angle.valid[n];
      check_skip[n] = skip[n] && angle.valid[n];
      result_here[n] = angle.res_valid && (angle.res_axis == AXIS_W'(unsigned'(n)));
      pair_stale[n] = result_here[n] && (angle.res_tag != event_tag_q[n]);
      pair_park[n] = result_here[n] && !pair_stale[n] && (angle.res_pair == PAIR_PARK);
      pair_out[n] = result_here[n] && !pair_stale[n] && (angle.res_pair == PAIR_OUT);
      completing[n] = slot_trig[n] && !complete[n] && !trigger[n] && !slot_clear[n] &&
          (slot_samples[n] || sample.valid[n]) && (slot_park[n] || pair_park[n]) &&
          (slot_out[n] || pair_out[n]);
    end
  end

  // Deadline order is registered. A deadline is written at its trigger, at least two cycles before
  // the slot can be ready, so the order is always current when it is used. Slots are ordered by their
  // signed slack, not by the difference of two deadlines: deadlines up to two carrier periods apart
  // can be more than half the time range apart, where pairwise differences stop being an order.
  logic [NUM_AXES-1:0] earlier_q[NUM_AXES];

  logic [NUM_AXES-1:0] earlier[NUM_AXES];
  logic signed [TIME_W-1:0] slack[NUM_AXES];

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      slack[n] = $signed(slot_deadline[n] - time_q);
    end
    for (int i = 0; i < NUM_AXES; i++) begin
      for (int j = 0; j < NUM_AXES; j++) begin
        if (i == j) begin
          earlier[i][j] = 1'b1;
        end else if (slack[i] == slack[j]) begin
          earlier[i][j] = (i < j);
        end else begin
          earlier[i][j] = slack[i] < slack[j];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        earlier_q[n] <= '1;
      end
    end else begin
      earlier_q <= earlier;
    end
  end

  // Commits and re-preparation. An axis without valid coefficients prepares its active set first;
  // a commit pending meanwhile is prepared once the active set is valid again.
  logic [NUM_AXES-1:0] commit_live;
  logic [NUM_AXES-1:0] prep_done;
  logic [NUM_AXES-1:0] prep_want;
  logic [NUM_AXES-1:0] apply_ready;
  logic [NUM_AXES-1:0] apply_free_cond;
  logic [NUM_AXES-1:0] apply_due;
  logic [NUM_AXES-1:0] reprep_finish;
  logic [NUM_AXES-1:0] armed_q;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      commit_live[n] = cfg.commit_pending[n] && !apply_q[n] && !apply_hold_q[n];
      prep_done[n] = prep_count[n] >= PREP_TOTAL;
      prep_want[n] = (commit_live[n] || !coef_valid_q[n]) && !prep_done[n] && !cfg.host_reset;
      apply_ready[n] = commit_live[n] && coef_valid_q[n] && prep_done[n];
      // a run of missed events applies the set only for an event that the modulator marked, so
      // that no job changes its law after its carrier point while the gates run
      apply_free_cond[n] = !cfg.axis_enable[n] || trip.tripped[n] || pm.parked ||
          (armed_q[n] && (miss_run[n] != '0));
      apply_due[n] = apply_ready[n] && (armed_q[n] || apply_free_cond[n]);
      reprep_finish[n] = !coef_valid_q[n] && prep_done[n] && !job.busy && !issue_q;
    end
  end

  // pick
  logic can_pick;
  logic [NUM_AXES-1:0] candidate;
  logic [NUM_AXES-1:0] winner;
  logic [AXIS_W-1:0] winner_axis;
  logic [AXIS_W-1:0] prep_axis;
  logic pick_control;
  logic pick_apply;
  logic pick_prep;
  logic issue_now;
  logic [AXIS_W-1:0] issue_axis;
  logic [NUM_AXES-1:0] issue_control;
  logic [NUM_AXES-1:0] apply_now;
  logic reserve_drop;

  always_comb begin
    can_pick = pm.en_dp && !job.busy && !pm.park_stop && !issue_q && !(|apply_q) && !(|apply_hold_q);

    for (int n = 0; n < NUM_AXES; n++) begin
      candidate[n] = ready[n] && (!reserve_valid || (reserve_axis == AXIS_W'(unsigned'(n))));
    end

    for (int i = 0; i < NUM_AXES; i++) begin
      winner[i] = candidate[i];
      for (int j = 0; j < NUM_AXES; j++) begin
        if (candidate[j] && !earlier_q[i][j]) begin
          winner[i] = 1'b0;
        end
      end
    end

    winner_axis = '0;
    for (int n = NUM_AXES - 1; n >= 0; n--) begin
      if (winner[n]) begin
        winner_axis = AXIS_W'(unsigned'(n));
      end
    end

    // A started sequence runs to its end before another axis starts, and re-preparations go
    // ahead of commits.
    prep_axis = '0;
    for (int n = NUM_AXES - 1; n >= 0; n--) begin
      if (prep_want[n]) begin
        prep_axis = AXIS_W'(unsigned'(n));
      end
    end
    for (int n = NUM_AXES - 1; n >= 0; n--) begin
      if (prep_want[n] && !coef_valid_q[n]) begin
        prep_axis = AXIS_W'(unsigned'(n));
      end
    end
    for (int n = NUM_AXES - 1; n >= 0; n--) begin
      if (prep_want[n] && (prep_count[n] != '0)) begin
        prep_axis = AXIS_W'(unsigned'(n));
      end
    end

    pick_control = can_pick && (|winner) && !apply_due[winner_axis];
    pick_apply = can_pick && (|winner) && apply_ready[winner_axis] && armed_q[winner_axis] &&
        !apply_free_cond[winner_axis];
    pick_prep = can_pick && !(|ready) && !reserve_valid && (|prep_want);
    issue_now = pick_control || pick_prep;
    issue_axis = pick_control ? winner_axis : prep_axis;

    for (int n = 0; n < NUM_AXES; n++) begin
      issue_control[n] = pick_control && (winner_axis == AXIS_W'(unsigned'(n)));
      apply_now[n] = apply_ready[n] && !job.busy && !issue_q &&
          (apply_free_cond[n] || (pick_apply && (winner_axis == AXIS_W'(unsigned'(n)))));
    end

    reserve_drop = reserve_valid && !ready[reserve_axis] && !(|apply_q) && !(|apply_hold_q);
  end

  // late detection; an issued job is followed to its write point in its axis's tracker
  logic [NUM_AXES-1:0] slot_passed;
  logic [NUM_AXES-1:0] late_slot;
  logic [NUM_AXES-1:0] late_run;
  logic [NUM_AXES-1:0] refill;
  logic [NUM_AXES-1:0] overrun_now;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      sid_time_t slot_difference;
      slot_difference = time_q - slot_deadline[n];
      slot_passed[n] = !slot_difference[TIME_W-1];
      late_slot[n] = slot_trig[n] && !slot_late[n] && slot_passed[n] && !slot_clear[n];
      refill[n] = trigger[n] && slot_trig[n] && !issue_control[n] && !skip[n];
      overrun_now[n] = late_slot[n] || late_run[n] || refill[n];
    end
  end

  // slots
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_trig <= '0;
      slot_samples <= '0;
      slot_park <= '0;
      slot_out <= '0;
      slot_late <= '0;
      slot_async <= '0;
      for (int n = 0; n < NUM_AXES; n++) begin
        slot_deadline[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (slot_clear[n]) begin
          slot_trig[n] <= 1'b0;
          slot_samples[n] <= 1'b0;
          slot_park[n] <= 1'b0;
          slot_out[n] <= 1'b0;
          slot_late[n] <= 1'b0;
        end else if (trigger[n]) begin
          slot_trig[n] <= 1'b1;
          slot_samples[n] <= mode[n].async_enable;
          slot_async[n] <= mode[n].async_enable;
          slot_park[n] <= 1'b0;
          slot_out[n] <= 1'b0;
          slot_late[n] <= 1'b0;
          slot_deadline[n] <= time_q + events.deadline[n];
        end else if (issue_control[n] || skip[n]) begin
          slot_trig[n] <= 1'b0;
          slot_samples[n] <= 1'b0;
          slot_park[n] <= 1'b0;
          slot_out[n] <= 1'b0;
          slot_late[n] <= 1'b0;
        end else if (slot_trig[n]) begin
          if (sample.valid[n]) begin
            slot_samples[n] <= 1'b1;
          end
          if (pair_park[n]) begin
            slot_park[n] <= 1'b1;
          end
          if (pair_out[n]) begin
            slot_out[n] <= 1'b1;
          end
          if (late_slot[n]) begin
            slot_late[n] <= 1'b1;
          end
        end
      end
    end
  end

  // Event tags, counted as the angle unit counts them. A pair is taken only with the tag of the
  // latest job event of its axis, so a pair still in flight for a replaced event is dropped.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        tag_count_q[n] <= '0;
        event_tag_q[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (events.job_event[n]) begin
          tag_count_q[n] <= tag_count_q[n] + 1'b1;
          event_tag_q[n] <= tag_count_q[n];
        end
      end
    end
  end

  // slot inputs
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sample_bad <= '1;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (sample.valid[n]) begin
          sample_bad[n] <= |((~sample.settled[n] | sample.fault[n]) & cfg.ch_enable[n]
                                 & ~ctrl[n].ch_ignore);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      if (sample.valid[n]) begin
        for (int c = 0; c < CH_PER_AXIS; c++) begin
          sample_data[n][c] <= sample.data[n][c];
        end
      end
      if (pair_park[n]) begin
        park_sin[n] <= angle.res_sin;
        park_cos[n] <= angle.res_cos;
      end
      if (pair_out[n]) begin
        out_sin[n] <= angle.res_sin;
        out_cos[n] <= angle.res_cos;
      end
    end
  end

  // running job
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_valid <= 1'b0;
      run_axis  <= '0;
    end else if (pick_control) begin
      run_valid <= 1'b1;
      run_axis  <= winner_axis;
    end else if (job.done) begin
      run_valid <= 1'b0;
    end
  end

  // Deadline and latency of each axis, judged at the write of its compares into the modulator's
  // shadow, at the reference write under a hysteresis law, and at done for a hold job, which
  // writes no reference.
  logic [NUM_AXES-1:0] law_hyst;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      law_hyst[n] = (mode[n].law == LAW_HYST_VAR) || (mode[n].law == LAW_HYST_LIM);
    end
  end

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_track
    sid_sched_track #(
        .COUNT_W(COUNT_W)
    ) u_track (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .time_i(time_q),
        .clear_i(slot_clear[n]),
        .push_i(issue_control[n]),
        .push_deadline_i(slot_deadline[n]),
        .push_late_i(slot_late[n] || late_slot[n]),
        .push_hold_i(trip.override[n]),
        .push_hyst_i(law_hyst[n]),
        .compares_ready_i(events.compares_ready[n]),
        .vref_valid_i(vref.valid[n]),
        .done_i(job.done && run_valid && (run_axis == AXIS_W'(unsigned'(n)))),
        .sample_valid_i(sample.valid[n]),
        .stats_clear_i(ctrl[n].stats_clear),
        .late_o(late_run[n]),
        .latency_last_o(latency_last[n]),
        .latency_max_o(latency_max[n])
    );
  end

  // integrator flags
  logic [NUM_AXES-1:0] law_to_pi;
  logic [NUM_AXES-1:0] restart_set;
  logic [NUM_AXES-1:0] init_set;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      law_to_pi[n] = (mode[n].law == LAW_PI) && (law_prev[n] != LAW_PI);
      restart_set[n] = trip.released[n] || trip.override[n] ||
          (cfg.axis_enable[n] && !axis_enable_q[n]) || (parked_q && !pm.parked) ||
          (angle.valid[n] && !angle_valid_q[n]);
      init_set[n] = restart_set[n] || law_to_pi[n];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_request <= '1;
      restart_request <= '1;
      axis_enable_q <= '0;
      angle_valid_q <= '0;
      parked_q <= 1'b0;
      for (int n = 0; n < NUM_AXES; n++) begin
        law_prev[n] <= LAW_PI;
      end
    end else begin
      axis_enable_q <= cfg.axis_enable;
      angle_valid_q <= angle.valid;
      parked_q <= pm.parked;
      for (int n = 0; n < NUM_AXES; n++) begin
        law_prev[n] <= mode[n].law;
        // a request raised in the issue cycle is served by that job
        if (issue_control[n] && !trip.override[n]) begin
          init_request[n] <= 1'b0;
        end else if (init_set[n]) begin
          init_request[n] <= 1'b1;
        end
        if (issue_control[n] && !trip.override[n]) begin
          restart_request[n] <= 1'b0;
        end else if (restart_set[n]) begin
          restart_request[n] <= 1'b1;
        end
      end
    end
  end

  // job outputs
  logic issue_hold;
  logic issue_init;
  logic issue_restart;

  // A request raised in the pick cycle is carried by the picked job, because the issue clears it.
  // A slot can be picked in the cycle in which angle.valid rises.
  always_comb begin
    issue_hold = pick_control && trip.override[issue_axis];
    issue_init = pick_control && !issue_hold && (init_request[issue_axis] || init_set[issue_axis]);
    issue_restart = issue_init && (restart_request[issue_axis] || restart_set[issue_axis]);
  end

  // observer inputs of each axis
  logic [OBS_AGE_W-1:0] obs_age[NUM_AXES];
  sid_period_t obs_ontime[NUM_AXES][NUM_LEGS];
  logic [NUM_AXES-1:0] obs_observe;
  logic [NUM_AXES-1:0] obs_reseed;

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_obs
    sid_sched_obs u_obs (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .sample_event_i(events.sample_event[n]),
        .event_delay_i(cfg.cfg[n][EVENT_DELAY_WORD][PERIOD_W-1:0]),
        .sample_valid_i(sample.valid[n]),
        .ontime_i(sw.ontime_obs[n]),
        .missed_i(skip[n] || refill[n]),
        .sensorless_i(cfg.sensorless[n]),
        .slot_async_i(slot_async[n]),
        .issue_i(issue_control[n]),
        .issue_restart_i(issue_restart),
        .age_o(obs_age[n]),
        .ontime_o(obs_ontime[n]),
        .observe_o(obs_observe[n]),
        .reseed_o(obs_reseed[n])
    );
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      job.kind <= JOB_CONTROL;
      job.axis <= '0;
      job.law <= LAW_PI;
      job.init <= 1'b0;
      job.hold <= 1'b0;
      job.restart <= 1'b0;
      job.coef_bank <= 1'b0;
      job.chunk <= '0;
      job.prep_active <= 1'b0;
      job.observe <= 1'b0;
      job.reseed <= 1'b0;
    end else begin
      issue_q <= issue_now;
      if (issue_now) begin
        job.kind <= pick_control ? JOB_CONTROL : JOB_PREPARE;
        job.axis <= issue_axis;
        job.law <= mode[issue_axis].law;
        job.init <= issue_init;
        job.hold <= issue_hold;
        job.restart <= issue_restart;
        // control jobs read the active bank, chunks write the other one
        job.coef_bank <= pick_control ? coef_bank_q[issue_axis] : !coef_bank_q[issue_axis];
        job.chunk <= pick_control ? '0 : prep_count[issue_axis][PREP_CHUNK_W-1:0];
        job.prep_active <= !pick_control && !coef_valid_q[issue_axis];
        job.observe <= pick_control && obs_observe[issue_axis];
        job.reseed <= pick_control && obs_reseed[issue_axis];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_now) begin
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        job.sample[c] <= sample_data[issue_axis][c];
      end
      job.sin_park <= park_sin[issue_axis];
      job.cos_park <= park_cos[issue_axis];
      job.sin_out <= out_sin[issue_axis];
      job.cos_out <= out_cos[issue_axis];
      job.omega <= angle.omega[issue_axis];
      job.id_ref <= sid_q15_t'(cfg.ref_dq[issue_axis][Q15_W-1:0]);
      job.iq_ref <= sid_q15_t'(cfg.ref_dq[issue_axis][2*Q15_W-1:Q15_W]);
      job.omega_obs <= angle.omega_obs[issue_axis];
      job.age <= obs_age[issue_axis];
      job.ontime_obs <= obs_ontime[issue_axis];
    end
  end

  assign job.issue = issue_q;

  // The request is raised with a slot's last input, so the datapath clock runs when the slot
  // is first ready and the pick is not held back by the clock start.
  assign pm.dp_request = issue_q ||
      (!pm.park_stop && ((|completing) || (|ready) || (|prep_want) || reserve_valid));

  // apply and preparation
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      apply_q <= '0;
      apply_hold_q <= '0;
      reserve_valid <= 1'b0;
      reserve_axis <= '0;
      for (int n = 0; n < NUM_AXES; n++) begin
        prep_count[n] <= '0;
      end
    end else begin
      apply_q <= apply_now;
      apply_hold_q <= apply_q;

      // The active set changes two cycles after apply, so the applied axis keeps the datapath
      // reserved until it can issue with the new law.
      if (pick_apply) begin
        reserve_valid <= 1'b1;
        reserve_axis  <= winner_axis;
      end else if (pick_control || reserve_drop) begin
        reserve_valid <= 1'b0;
      end

      for (int n = 0; n < NUM_AXES; n++) begin
        if (apply_q[n] || reprep_finish[n] || cfg.host_reset ||
            (coef_valid_q[n] && !cfg.commit_pending[n])) begin
          prep_count[n] <= '0;
        end else if (pick_prep && (prep_axis == AXIS_W'(unsigned'(n)))) begin
          prep_count[n] <= prep_count[n] + 1'b1;
        end
      end
    end
  end

  // The bank flips with the host's copy of the shadow set, one cycle after apply, so that law,
  // gains and coefficients change in the same cycle. A re-preparation flips it on its own.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      coef_bank_q  <= '0;
      coef_valid_q <= '0;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (apply_hold_q[n] || reprep_finish[n]) begin
          coef_bank_q[n] <= !coef_bank_q[n];
        end
        // the active sets return to their reset values with the host, so they are prepared again
        if (cfg.host_reset) begin
          coef_valid_q[n] <= 1'b0;
        end else if (reprep_finish[n]) begin
          coef_valid_q[n] <= 1'b1;
        end
      end
    end
  end

  assign cfg.apply = apply_q;
  assign events.apply_next = apply_ready;

  // the set is applied for the job event whose carrier point saw it ready
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q <= '0;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (apply_now[n] || !apply_ready[n]) begin
          armed_q[n] <= 1'b0;
        end else if (trigger[n]) begin
          armed_q[n] <= events.job_apply[n];
        end
      end
    end
  end
  assign cfg.coef_active = coef_bank_q;
  assign cfg.coef_valid  = coef_valid_q;

  // events and faults
  logic [NUM_AXES-1:0] overrun_q;
  logic [NUM_AXES-1:0] skipped_q;
  logic [NUM_AXES-1:0] missed_q;
  logic [NUM_AXES-1:0] missed_now;
  logic [ COUNT_W-1:0] miss_run_next[NUM_AXES];

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      miss_run_next[n] = saturating_inc(miss_run[n]);
      missed_now[n] = (check_skip[n] || refill[n]) && (ctrl[n].missed_limit != '0) &&
          (miss_run_next[n] == COUNT_W'(ctrl[n].missed_limit)) && (miss_run[n] != COUNT_MAX);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      overrun_q <= '0;
      skipped_q <= '0;
      missed_q  <= '0;
      for (int n = 0; n < NUM_AXES; n++) begin
        miss_run[n] <= '0;
      end
    end else begin
      overrun_q <= overrun_now;
      skipped_q <= check_skip;
      missed_q  <= missed_now;
      for (int n = 0; n < NUM_AXES; n++) begin
        if (slot_clear[n] || issue_control[n]) begin
          miss_run[n] <= '0;
        end else if (check_skip[n] || refill[n]) begin
          miss_run[n] <= miss_run_next[n];
        end
      end
    end
  end

  assign fault.overrun = overrun_q;
  assign fault.missed = missed_q;
  assign cfg.evt_overrun = overrun_q;
  assign cfg.evt_skipped = skipped_q;

  // counters
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        job_count[n] <= '0;
        refill_count[n] <= '0;
        late_count[n] <= '0;
        skip_count[n] <= '0;
        gate_skip_count[n] <= '0;
        apply_job_count[n] <= '0;
        apply_free_count[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (ctrl[n].stats_clear) begin
          job_count[n] <= '0;
          refill_count[n] <= '0;
          late_count[n] <= '0;
          skip_count[n] <= '0;
          gate_skip_count[n] <= '0;
          apply_job_count[n] <= '0;
          apply_free_count[n] <= '0;
        end else begin
          if (issue_control[n]) begin
            job_count[n] <= job_count[n] + 1'b1;
          end
          if (refill[n]) begin
            refill_count[n] <= saturating_inc(refill_count[n]);
          end
          if (late_slot[n] || late_run[n]) begin
            late_count[n] <= saturating_inc(late_count[n]);
          end
          if (check_skip[n]) begin
            skip_count[n] <= saturating_inc(skip_count[n]);
          end
          if (gate_skip[n]) begin
            gate_skip_count[n] <= saturating_inc(gate_skip_count[n]);
          end
          if (apply_now[n] && apply_free_cond[n]) begin
            apply_free_count[n] <= saturating_inc(apply_free_count[n]);
          end else if (apply_now[n]) begin
            apply_job_count[n] <= saturating_inc(apply_job_count[n]);
          end
        end
      end
    end
  end

  // status words
  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      for (int w = 0; w < ST_SCHED_WORDS; w++) begin
        cfg.sched_status[n][w] = '0;
      end
      cfg.sched_status[n][ST_JOBS] = job_count[n];
      cfg.sched_status[n][ST_OVERRUN] = {late_count[n], refill_count[n]};
      cfg.sched_status[n][ST_SKIPPED] = {miss_run[n], skip_count[n]};
      cfg.sched_status[n][ST_LATENCY] = {latency_max[n], latency_last[n]};
      cfg.sched_status[n][ST_APPLY] = {apply_free_count[n], apply_job_count[n]};
      cfg.sched_status[n][ST_STATE][0] = slot_trig[n];
      cfg.sched_status[n][ST_STATE][1] = slot_samples[n];
      cfg.sched_status[n][ST_STATE][2] = slot_park[n];
      cfg.sched_status[n][ST_STATE][3] = slot_out[n];
      cfg.sched_status[n][ST_STATE][4] = run_valid && (run_axis == AXIS_W'(unsigned'(n)));
      cfg.sched_status[n][ST_STATE][5] = init_request[n];
      cfg.sched_status[n][ST_STATE][6] = restart_request[n];
      cfg.sched_status[n][ST_STATE][7] = coef_bank_q[n];
      cfg.sched_status[n][ST_STATE][8+:PREP_COUNT_W] = prep_count[n];
      cfg.sched_status[n][ST_STATE][13] = coef_valid_q[n];
      cfg.sched_status[n][ST_GATE_SKIPS][COUNT_W-1:0] = gate_skip_count[n];
    end
  end

endmodule
