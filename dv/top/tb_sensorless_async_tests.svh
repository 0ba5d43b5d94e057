// asynchronous sampling on a sensorless axis: timer jobs on the latest samples of the bank, and
// one observer step per sample

localparam int SLA_RING = 8;
localparam int SLA_AGE_MAX = 65535;
localparam real SLA_EMF = 0.3;

// the watched axis: its deliveries with the sample event of each, its control jobs against the
// delivery whose samples they carry, its observer entries and slot updates
int sla_axis = 0;
int sla_delay = 1500;
bit sla_watch = 1'b0;
longint sla_event_at = -1;
int sla_event_total = 0;
int sla_deliveries = 0;
sid_sample_t sla_ring_data[SLA_RING][CH_PER_AXIS];
longint sla_ring_event[SLA_RING];
bit sla_ring_paired[SLA_RING];
logic [63:0] sla_ring_pair[SLA_RING];
int sla_last_observed = -1;
bit sla_restart_lost = 1'b0;
longint sla_last_update_at = -1;
bit sla_slot_q = 1'b0;

// counts of a window
longint sla_open_at;
int sla_events;
int sla_jobs;
int sla_observe_jobs;
int sla_stale_jobs;
int sla_reseed_jobs;
int sla_lost_samples;
int sla_older;
int sla_unmatched;
int sla_unknown_pairs;
int sla_pair_splits;
int sla_age_errors;
int sla_observe_errors;
int sla_reseed_errors;
int sla_entries;
int sla_updates;
int sla_valid_drops;
int sla_missed;
int sla_angle_count;
real sla_angle_sum;
real sla_angle_square;
real sla_angle_worst;
real sla_speed_sum;
real sla_speed_true;
real sla_speed_worst;
int sla_age_least;
int sla_age_most;

function automatic void sla_clear();
  sla_open_at = cycle;
  sla_events = 0;
  sla_jobs = 0;
  sla_observe_jobs = 0;
  sla_stale_jobs = 0;
  sla_reseed_jobs = 0;
  sla_lost_samples = 0;
  sla_older = 0;
  sla_unmatched = 0;
  sla_unknown_pairs = 0;
  sla_pair_splits = 0;
  sla_age_errors = 0;
  sla_observe_errors = 0;
  sla_reseed_errors = 0;
  sla_entries = 0;
  sla_updates = 0;
  sla_valid_drops = 0;
  sla_missed = 0;
  sla_angle_count = 0;
  sla_angle_sum = 0.0;
  sla_angle_square = 0.0;
  sla_angle_worst = 0.0;
  sla_speed_sum = 0.0;
  sla_speed_true = 0.0;
  sla_speed_worst = 0.0;
  sla_age_least = SLA_AGE_MAX;
  sla_age_most = 0;
endfunction

initial begin
  sla_clear();
  for (int k = 0; k < SLA_RING; k++) begin
    sla_ring_event[k] = -1;
    sla_ring_paired[k] = 1'b0;
  end
end

// the latest delivery whose four samples the job carries, or -1
function automatic int sla_find_delivery();
  for (int k = sla_deliveries - 1; k >= 0 && k >= sla_deliveries - SLA_RING; k--) begin
    bit same;
    same = 1'b1;
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      if (u_dut.job.sample[c] !== sla_ring_data[k%SLA_RING][c]) same = 1'b0;
    end
    if (same) return k;
  end
  return -1;
endfunction

function automatic void sla_score_job();
  int used;
  bit fresh;
  bit observe;
  longint centre;
  longint expected_age;
  used = sla_find_delivery();
  observe = u_dut.job.observe === 1'b1;
  if (sla_watch) begin
    sla_jobs++;
    if (observe) sla_observe_jobs++;
    else sla_stale_jobs++;
    if (observe && u_dut.job.reseed === 1'b1 && u_dut.job.restart !== 1'b1) sla_reseed_jobs++;
  end
  if (sla_watch && $isunknown({u_dut.job.sin_park, u_dut.job.cos_park, u_dut.job.sin_out,
                               u_dut.job.cos_out})) begin
    sla_unknown_pairs++;
    if (sla_unknown_pairs <= 3) begin
      check(1'b0, $sformatf("axis %0d: job at cycle %0d carries the pairs %h %h, %h %h", sla_axis,
                            cycle, u_dut.job.sin_park, u_dut.job.cos_park, u_dut.job.sin_out,
                            u_dut.job.cos_out));
    end
  end
  if (used < 0) begin
    if (sla_watch) begin
      sla_unmatched++;
      if (sla_unmatched <= 3) begin
        check(1'b0, $sformatf("axis %0d: job at cycle %0d carries samples of no recent delivery",
                              sla_axis, cycle));
      end
    end
    return;
  end

  if (sla_watch && sla_last_observed >= 0) begin
    // the job's age from the window centre of the samples it carries
    centre = sla_ring_event[used%SLA_RING] - longint'(sla_delay);
    expected_age = cycle - centre;
    if (expected_age > SLA_AGE_MAX) expected_age = SLA_AGE_MAX;
    if (sla_ring_event[used%SLA_RING] >= 0 && longint'(u_dut.job.age) != expected_age) begin
      sla_age_errors++;
      if (sla_age_errors <= 3) begin
        check(1'b0, $sformatf(
              "axis %0d: job at cycle %0d has age %0d, its samples' window centre lies %0d cycles back",
              sla_axis, cycle, u_dut.job.age, expected_age));
      end
    end
    if (int'(expected_age) < sla_age_least) sla_age_least = int'(expected_age);
    if (int'(expected_age) > sla_age_most) sla_age_most = int'(expected_age);
    if (used != sla_deliveries - 1) sla_older++;

    // observe on fresh samples only, re-seed after a lost sample
    fresh = used > sla_last_observed;
    if (observe != fresh) begin
      sla_observe_errors++;
      if (sla_observe_errors <= 3) begin
        check(1'b0, $sformatf(
              "axis %0d: job at cycle %0d on delivery %0d has observe %0b, the last observing job took delivery %0d",
              sla_axis, cycle, used, observe, sla_last_observed));
      end
    end
    if (fresh) begin
      sla_lost_samples += used - sla_last_observed - 1;
      if (observe && u_dut.job.restart !== 1'b1
          && (u_dut.job.reseed === 1'b1) != (used - sla_last_observed > 1 || sla_restart_lost)) begin
        sla_reseed_errors++;
        if (sla_reseed_errors <= 3) begin
          check(1'b0, $sformatf(
                "axis %0d: observing job at cycle %0d has reseed %0b after %0d deliveries since the last one",
                sla_axis, cycle, u_dut.job.reseed, used - sla_last_observed));
        end
      end
    end

    // every job on the same samples takes the Park pair of their one vertex
    if (!sla_ring_paired[used%SLA_RING]) begin
      sla_ring_paired[used%SLA_RING] = 1'b1;
      sla_ring_pair[used%SLA_RING] = {u_dut.job.sin_park, u_dut.job.cos_park};
    end else if (sla_ring_pair[used%SLA_RING] !== {u_dut.job.sin_park, u_dut.job.cos_park}) begin
      sla_pair_splits++;
    end

    // the Park angle against the rotor at the window centre
    if (cycle - centre < SL_ROTOR_HISTORY - 4 && centre >= 0) begin
      real park;
      real error;
      park = res_turns_of(real'(u_dut.job.cos_park), real'(u_dut.job.sin_park));
      error = 360.0 * sl_wrap(park - sl_rotor_history[sla_axis][centre%SL_ROTOR_HISTORY]);
      sla_angle_count++;
      sla_angle_sum += error;
      sla_angle_square += error * error;
      if (magnitude_of(error) > sla_angle_worst) sla_angle_worst = magnitude_of(error);
    end
  end

  // a restart on samples already observed leaves the observer states to the next observing job
  if (!observe && u_dut.job.restart === 1'b1) sla_restart_lost = 1'b1;
  if (observe) begin
    sla_last_observed = used;
    sla_restart_lost  = 1'b0;
  end
endfunction

always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    sla_event_at = -1;
    sla_last_observed = -1;
    sla_restart_lost = 1'b0;
  end else begin
    // a delivery belongs to the latest sample event before its own cycle
    if (u_dut.sample.valid[sla_axis] === 1'b1) begin
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        sla_ring_data[sla_deliveries%SLA_RING][c] = u_dut.sample.data[sla_axis][c];
      end
      sla_ring_event[sla_deliveries%SLA_RING] = sla_event_at;
      sla_ring_paired[sla_deliveries%SLA_RING] = 1'b0;
      sla_deliveries++;
    end
    if (u_dut.events.sample_event[sla_axis] === 1'b1) begin
      sla_event_at = cycle;
      sla_event_total++;
      if (sla_watch) sla_events++;
    end

    if (u_dut.job.issue === 1'b1 && u_dut.job.kind == JOB_CONTROL
        && int'(u_dut.job.axis) == sla_axis) begin
      sla_score_job();
    end

    if (u_dut.obs.valid === 1'b1 && int'(u_dut.obs.axis) == sla_axis && sla_watch) sla_entries++;

    if (u_dut.res.update_valid === 1'b1 && u_dut.res.update_obs === 1'b1
        && int'(u_dut.res.update_res[AXIS_W-1:0]) == sla_axis) begin
      sla_last_update_at = cycle;
      if (sla_watch) begin
        real seen;
        real truth;
        seen = slt_speed_pu(u_dut.res.update_speed);
        truth = slt_plant_speed_pu(sla_axis);
        sla_updates++;
        sla_speed_sum += seen;
        sla_speed_true = truth;
        if (magnitude_of((seen - truth) / truth) > sla_speed_worst)
          sla_speed_worst = magnitude_of((seen - truth) / truth);
      end
    end

    if (sla_watch && sla_slot_q && u_dut.res.obs_valid[sla_axis] !== 1'b1) sla_valid_drops++;
    if (sla_watch && u_dut.fault.missed[sla_axis] === 1'b1) sla_missed++;
  end
  sla_slot_q = u_dut.res.obs_valid[sla_axis] === 1'b1;
end

// UPDATES of the slot and the sample events so far, read a fixed time after a slot update so that
// two readings lie at the same point of the job pattern
task automatic sla_count_updates(output int updates, output int events);
  longint last;
  longint start;
  logic [31:0] flags;
  last  = sla_last_update_at;
  start = cycle;
  while (sla_last_update_at == last && cycle - start < 4 * SLT_INTERVAL) wait_cycles(10);
  check(sla_last_update_at != last, $sformatf(
        "axis %0d: no slot update in %0d cycles", sla_axis, 4 * SLT_INTERVAL));
  wait_cycles(100);
  bus_read(obs_addr(sla_axis, RES_STATUS_FIRST + RES_ST_FLAGS), flags);
  updates = int'(flags[31:16]);
  events  = sla_event_total;
endtask

// per-sample PI gains spread over the jobs of one sample interval
function automatic logic [31:0] sla_per_job(input real gain, input int timer);
  return coef_word(gain * real'(timer) / real'(SLT_INTERVAL));
endfunction

// the sensorless axis configured on an asynchronous set: SENSORLESS written after the commit of
// that set, and a second asynchronous commit with the feedforward on
task automatic sla_bring_up(input int axis, input axis_setup_t setup, input sl_settings_t sl);
  sid_prm_mode_t mode;
  axis_setup_t scaled;
  logic [31:0] data;
  loop_prologue(0);
  sla_axis = axis;
  sla_delay = setup.event_delay;
  vertex_delay[axis] = setup.event_delay;
  scaled = setup;
  scaled.ki = setup.ki * real'(setup.timer) / real'(SLT_INTERVAL);
  scaled.kb = setup.kb * real'(setup.timer) / real'(SLT_INTERVAL);
  sl_configure(axis, scaled, sl);
  bus_read(axis_addr(axis, AX_CTRL), data);
  check(data == sl_ctrl(1'b0), $sformatf(
        "axis %0d: AX_CTRL %08h after SENSORLESS was written on an asynchronous set", axis, data));
  mode = '0;
  mode.law = setup.law;
  mode.sample_mode = setup.sample_mode;
  mode.async_enable = 1'b1;
  mode.load_mode = setup.load_mode;
  mode.ff_enable = 1'b1;
  bus_write(shadow_addr(axis, PRM_MODE), 32'(mode));
  bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(axis);
  bus_read(active_addr(axis, PRM_MODE), data);
  check(data == 32'(mode), $sformatf("axis %0d: active PRM_MODE %08h, %08h committed", axis, data,
                                     32'(mode)));
endtask

// a new timer period with the integral gains per job, committed while the axis runs
task automatic sla_commit_timer(input int axis, input axis_setup_t setup, input int timer);
  logic [31:0] data;
  bus_write(shadow_addr(axis, PRM_TIMER), 32'(timer));
  bus_write(shadow_addr(axis, PRM_KI_D), sla_per_job(setup.ki, timer));
  bus_write(shadow_addr(axis, PRM_KI_Q), sla_per_job(setup.ki, timer));
  bus_write(shadow_addr(axis, PRM_KB), sla_per_job(setup.kb, timer));
  bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(axis);
  bus_read(active_addr(axis, PRM_TIMER), data);
  check(data == 32'(timer), $sformatf("axis %0d: active PRM_TIMER %0d, %0d committed", axis, data,
                                      timer));
endtask

// One timer period: the counts of the window, the angle and speed figures, and for a period of at
// most the sample interval every sample observed exactly once and one slot update per sample.
task automatic sla_close(input int timer, input bit tracked, input int updates_before,
                         input int events_before, input string label);
  int updates_after;
  int events_after;
  real elapsed;
  real mean;
  real rms;
  real speed_mean;
  real speed_share;
  sla_count_updates(updates_after, events_after);
  sla_watch = 1'b0;
  elapsed = real'(cycle - sla_open_at);
  mean = sla_angle_count > 0 ? sla_angle_sum / real'(sla_angle_count) : 0.0;
  rms = sla_angle_count > 0 ? $sqrt(sla_angle_square / real'(sla_angle_count)) : 0.0;
  speed_mean = sla_updates > 0 ? sla_speed_sum / real'(sla_updates) : 0.0;
  speed_share = sla_updates > 0 ? (speed_mean - sla_speed_true) / magnitude_of(sla_speed_true) : 1.0;
  note($sformatf(
       "%s: %0d jobs in %0d cycles (%.1f per timer period of %0d), %0d sample events; %0d observing, %0d on samples already observed, %0d re-seeds, %0d samples never observed, %0d jobs on an older delivery than the latest",
       label, sla_jobs, longint'(elapsed), real'(sla_jobs) * real'(timer) / elapsed, timer,
       sla_events, sla_observe_jobs, sla_stale_jobs,
       sla_reseed_jobs, sla_lost_samples, sla_older));
  note($sformatf("%s: %0d observer entries, %0d slot updates; UPDATES %0d to %0d over %0d sample events%s",
                 label, sla_entries, sla_updates, updates_before, updates_after,
                 events_after - events_before, tracked ? " (one per sample expected)" : ""));
  note($sformatf(
       "%s: job age %0d to %0d cycles; %0d age errors, %0d observe errors, %0d re-seed errors, %0d jobs on unknown samples, %0d with unknown pairs, %0d with another Park pair than the first job on their samples",
       label, sla_age_least, sla_age_most, sla_age_errors, sla_observe_errors, sla_reseed_errors,
       sla_unmatched, sla_unknown_pairs, sla_pair_splits));
  note($sformatf(
       "%s: electrical angle error against the window centre of each job's samples: %0d jobs, mean %.3f rms %.3f worst %.3f degrees%s",
       label, sla_angle_count, mean, rms, sla_angle_worst, tracked ? $sformatf(
       " (target %.1f)", SLT_TRACK_TARGET) : ""));
  note($sformatf(
       "%s: slot speed mean %.5f pu against the rotor's %.5f, off by %.3f%%%s, worst single update %.2f%%",
       label, speed_mean, sla_speed_true, 100.0 * speed_share, tracked ? $sformatf(
       " (target %.0f%%)", 100.0 * SLT_SPEED_TARGET) : "", 100.0 * sla_speed_worst));
  note($sformatf("%s: %0d slot VALID drops, %0d missed-deadline pulses, mode %s", label,
                 sla_valid_drops, sla_missed, slt_mode_name(slt_mode(sla_axis))));

  // rules of every timer period
  check(sla_jobs > 0 && magnitude_of(real'(sla_jobs) - elapsed / real'(timer)) <= 1.5, $sformatf(
        "%s: %0d jobs in %0d cycles do not follow a timer of %0d", label, sla_jobs,
        longint'(elapsed), timer));
  check(sla_missed == 0, $sformatf("%s: %0d missed-deadline pulses", label, sla_missed));
  check(sla_observe_jobs > 0, $sformatf("%s: no observing job", label));
  check(magnitude_of(real'(sla_entries - sla_observe_jobs)) <= 1.0 && magnitude_of(
        real'(sla_updates - sla_entries)) <= 1.0, $sformatf(
        "%s: %0d observing jobs gave %0d entries and %0d slot updates", label, sla_observe_jobs,
        sla_entries, sla_updates));
  if (!tracked) return;

  // a timer period of at most the sample interval
  check(sla_lost_samples == 0 && sla_reseed_jobs == 0, $sformatf(
        "%s: %0d samples never observed, %0d re-seeds", label, sla_lost_samples, sla_reseed_jobs));
  check(magnitude_of(real'(sla_observe_jobs - sla_events)) <= 1.0, $sformatf(
        "%s: %0d observing jobs for %0d sample events", label, sla_observe_jobs, sla_events));
  check(updates_after - updates_before == events_after - events_before, $sformatf(
        "%s: UPDATES rose by %0d over %0d sample events", label, updates_after - updates_before,
        events_after - events_before));
  check(sla_angle_count >= 20, $sformatf(
        "%s: %0d jobs with a measured angle error, at least 20", label, sla_angle_count));
  check(sla_angle_worst <= SLT_TRACK_TARGET, $sformatf(
        "%s: angle error %.3f degrees over %0d jobs (limit %.1f)", label, sla_angle_worst,
        sla_angle_count, SLT_TRACK_TARGET));
  check(sla_updates >= 20 && magnitude_of(speed_share) <= SLT_SPEED_TARGET, $sformatf(
        "%s: tracked speed off by %.3f%% over %0d updates", label, 100.0 * speed_share,
        sla_updates));
  check(sla_valid_drops == 0 && slt_mode(sla_axis) == SL_OBSERVER, $sformatf(
        "%s: %0d slot VALID drops, mode %s", label, sla_valid_drops,
        slt_mode_name(slt_mode(sla_axis))));
endtask

task automatic sla_open(output int updates, output int events);
  sla_count_updates(updates, events);
  sla_clear();
  sla_watch = 1'b1;
endtask

// a tracked timer period with a PI step in it
task automatic sla_step_period(input int timer, input real d_from, input real q_from,
                               input real d_to, input real q_to, input string label);
  int updates;
  int events;
  int step_index;
  check(u_dut.cfg.sl_status[sla_axis][SL_ST_OFFSET] === 32'h0, $sformatf(
        "%s: SL_OFFSET %08h at the start of the measurement", label,
        u_dut.cfg.sl_status[sla_axis][SL_ST_OFFSET]));
  sla_open(updates, events);
  step_after_compares(sla_axis, d_to, q_to, step_index);
  slt_pi_settle(sla_axis, step_index, d_to, q_to, d_from, q_from, $sformatf(
                "%s: PI step to %.2f/%.2f", label, d_to, q_to));
  slt_wait_samples(sla_axis, 5);
  sla_close(timer, 1'b1, updates, events, label);
endtask

task automatic test_sl_async();
  axis_setup_t setup;
  sl_settings_t sl;
  int updates;
  int events;
  logic [31:0] skipped;
  logic [31:0] data;
  watchdog_limit = 1_600_000;
  slt_plant(0, 1'b1, 0.0, 0.0);
  plant_set_angle(0, 0.35);
  setup = slt_axis_default(0);
  setup.async_enable = 1'b1;
  setup.load_mode = LOAD_IMMEDIATE;
  setup.timer = SLT_INTERVAL / 2;
  sl = slt_default();

  // The timer runs from the enable, before the first sample event, and its jobs are check skips
  // until the first settled samples are delivered. Three of them would raise the missed cause,
  // so the limit is set once the axis runs.
  setup.missed_limit = 0;
  sla_bring_up(0, setup, sl);
  slt_catch_at(0, setup, sl, slt_speed_of_emf(SLA_EMF), 1'b0, "async catch, timer N/2");
  bus_write(cfg_addr(0, CFG_SCHED_FIRST + 0), 32'd3);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);
  note($sformatf("async: %0d check skips before the handover", skipped[15:0]));

  // the integrators give back the EMF they took while the forced angle stood
  slt_wait_samples(0, 300);
  sla_step_period(SLT_INTERVAL / 2, 0.0, 0.0, 0.0, 0.25, "timer N/2");

  sla_commit_timer(0, setup, SLT_INTERVAL);
  slt_wait_samples(0, 30);
  sla_step_period(SLT_INTERVAL, 0.0, 0.25, 0.1, -0.2, "timer N");

  // a timer period longer than the sample interval: no figure, no trip
  sla_commit_timer(0, setup, 3 * SLT_INTERVAL / 2);
  slt_wait_samples(0, 10);
  sla_open(updates, events);
  slt_wait_samples(0, 60);
  sla_close(3 * SLT_INTERVAL / 2, 1'b0, updates, events, "timer 1.5 N");
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), data);
  check(data[15:0] == skipped[15:0] && data[31:16] == 16'h0, $sformatf(
        "async: SCHED_SKIPPED %08h, %08h after the handover", data, skipped));
  slt_check_health(0, "async");
  slt_check_events(0, "async");
endtask

// PHASE 490 places every second timer event 10 cycles before a sample event, so the samples of
// that event are delivered before the job of the timer event issues, and the first job after the
// enable issues before any vertex of the axis has been recorded. The plant turns at the top of
// the tracking range, where one sample interval is 2.9 electrical degrees.
localparam int SLA_EDGE_PHASE = 490;
localparam real SLA_EDGE_EMF = 0.45;

task automatic test_sl_async_edge();
  axis_setup_t setup;
  sl_settings_t sl;
  int updates;
  int events;
  longint start;
  watchdog_limit = 800_000;
  slt_plant(0, 1'b1, 0.0, 0.0);
  plant_set_angle(0, 0.35);
  setup = slt_axis_default(0);
  setup.async_enable = 1'b1;
  setup.load_mode = LOAD_IMMEDIATE;
  setup.timer = SLT_INTERVAL / 2;
  setup.phase = SLA_EDGE_PHASE;
  setup.missed_limit = 0;
  sl = slt_default();
  sla_bring_up(0, setup, sl);

  // The first job after the enable must carry known pairs. Unknown ones reach the compares and
  // the gates, so the test ends there.
  sla_clear();
  sla_watch = 1'b1;
  plant_set_speed(0, slt_mech_turns(slt_speed_of_emf(SLA_EDGE_EMF)));
  slt_handover_sample[0] = -1;
  slt_enable(0);
  start = cycle;
  while (sla_jobs == 0 && cycle - start < 20 * SLT_INTERVAL) wait_cycles(10);
  sla_watch = 1'b0;
  note($sformatf("edge: first job at cycle %0d, %0d with unknown pairs", cycle, sla_unknown_pairs));
  check(sla_jobs > 0, "edge: no job after the enable");
  if (sla_unknown_pairs > 0) return;

  slt_wait_mode(0, SL_OBSERVER, (SLT_CATCH_SAMPLES + 50) * SLT_INTERVAL, "edge catch");
  note($sformatf("edge catch: handover %0d samples after the enable",
                 slt_handover_sample[0] - slt_enabled_sample[0]));
  bus_write(cfg_addr(0, CFG_SCHED_FIRST + 0), 32'd3);

  slt_wait_samples(0, 60);
  sla_open(updates, events);
  slt_wait_samples(0, 50);
  sla_close(SLT_INTERVAL / 2, 1'b1, updates, events, "edge, timer N/2");
  slt_check_health(0, "edge");
  slt_check_events(0, "edge");
endtask

`SID_TEST("sl_async", test_sl_async())
`SID_TEST("sl_async_edge", test_sl_async_edge())
