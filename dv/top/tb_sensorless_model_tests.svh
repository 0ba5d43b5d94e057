// the sensorless mode machine of one axis against sid_sl_model_pkg, stepped at every sample
// event from the slot's VALID and w_obs seen at the top; the observer angle comes from the
// slot's updates
localparam int SLM_CHECK_DELAY = 3;
localparam longint SLM_ANGLE_TOLERANCE = 0;

// the status words are live, so they are compared with the model in the same cycle; a larger
// bound accepts words that show the angle up to that many cycles late
localparam int SLM_LATENCY_MAX = 0;
localparam int SLM_REPORTS = 8;

// The entries are compared along the whole run, so the states of design and model drift apart
// by their rounding; the observer's error poles keep that drift to a few LSB.
localparam real SLM_EMF_TOLERANCE = 8.0;

sid_sl_model_pkg::sid_sl_mode_model slm_mode = new();
sid_sl_model_pkg::sid_sl_slot_model slm_slot = new();
bit slm_on = 1'b0;
int slm_axis = 0;
bit slm_trace = $test$plusargs("slm_trace");

// pulses the model expects, each in the cycle after the change
longint slm_mode_due[$];
longint slm_lost_due[$];
longint slm_fault_due[$];
longint slm_check_at = -1;
bit slm_check_valid = 1'b0;

// tallies
int slm_samples;
int slm_compared;
int slm_mismatches;
int slm_unsettled;
int slm_mode_pulses;
int slm_lost_pulses;
int slm_fault_pulses;
int slm_late;
int slm_stray;
longint slm_angle_worst;

function automatic void slm_fail(input string message);
  slm_mismatches++;
  if (slm_mismatches <= SLM_REPORTS) check(1'b0, message);
endfunction

function automatic void slm_clear();
  slm_mode.reset();
  slm_mode.changes = 0;
  slm_mode.lost_entries = 0;
  slm_mode.handovers = 0;
  slm_mode.returns = 0;
  slm_mode.restarts = 0;
  slm_slot.restart();
  slm_mode_due.delete();
  slm_lost_due.delete();
  slm_fault_due.delete();
  slm_check_valid = 1'b0;
  slm_samples = 0;
  slm_compared = 0;
  slm_mismatches = 0;
  slm_unsettled = 0;
  slm_mode_pulses = 0;
  slm_lost_pulses = 0;
  slm_fault_pulses = 0;
  slm_late = 0;
  slm_stray = 0;
  slm_angle_worst = 0;
endfunction

// VALID of the slot that the axis may hand over on: running, and with an update shown since
// its last restart
function automatic bit slm_slot_valid(input longint t);
  return u_dut.res.obs_valid[slm_axis] === 1'b1 && u_dut.res.obs_run[slm_axis] === 1'b1
      && slm_slot.shown(t);
endfunction

// an angle word against the model at the check cycle or up to SLM_LATENCY_MAX cycles before
function automatic longint slm_angle_distance(
    input logic [31:0] seen, input longint expected[SLM_CHECK_DELAY + 1], output int latency);
  longint best;
  best = -1;
  latency = 0;
  for (int k = 0; k <= SLM_LATENCY_MAX; k++) begin
    longint distance;
    distance =
        sid_sl_model_pkg::sl_magnitude(sid_sl_model_pkg::sl_signed(longint'(seen) - expected[k]));
    if (best < 0 || distance < best) begin
      best = distance;
      latency = k;
    end
  end
  return best;
endfunction

function automatic void slm_compare(input longint t);
  int a;
  logic [31:0] words[SL_STATUS_WORDS];
  longint in_use[SLM_CHECK_DELAY + 1];
  longint forced[SLM_CHECK_DELAY + 1];
  longint observed[SLM_CHECK_DELAY + 1];
  longint distance;
  longint w;
  int latency;
  sid_word_t expected_state;
  a = slm_axis;
  for (int k = 0; k < SL_STATUS_WORDS; k++) words[k] = u_dut.cfg.sl_status[a][k];
  w = slm_slot.w_obs(t);
  for (int k = 0; k <= SLM_LATENCY_MAX; k++) begin
    in_use[k]   = slm_mode.angle_in_use(t - k, slm_slot.theta_obs(t - k));
    forced[k]   = slm_mode.theta_f(t - k);
    observed[k] = slm_slot.theta_obs(t - k);
  end
  slm_compared++;

  expected_state = slm_mode.state_word(slm_slot_valid(t));
  if (words[SL_ST_STATE][15:0] !== expected_state[15:0]) begin
    slm_fail($sformatf(
             "sl: SL_STATE %08h, model %08h (mode %s, aligning %b, cause %0d, count %0d)",
             words[SL_ST_STATE],
             expected_state,
             slm_mode.mode.name(),
             slm_mode.aligning,
             slm_mode.lost_cause,
             slm_mode.timeout_count
             ));
  end
  if (words[SL_ST_STATE][31:16] !== expected_state[31:16]) begin
    slm_fail(
        $sformatf(
        "sl: start time-out count %0d, model %0d", words[SL_ST_STATE][31:16], expected_state[31:16]
        ));
  end
  if (u_dut.angle.valid[a] !== slm_mode.angle_valid()) begin
    slm_fail($sformatf("sl: angle.valid %b in mode %s", u_dut.angle.valid[a], slm_mode.mode.name()
             ));
  end
  if (slm_mode.mode == SL_OFF || slm_mode.mode == SL_LOST) return;

  if (longint'($signed(words[SL_ST_OBS_SPEED])) != w) begin
    slm_fail($sformatf("sl: SL_OBS_SPEED %0d, last update %0d", $signed(words[SL_ST_OBS_SPEED]), w
             ));
  end
  if (slm_slot.has_update) begin
    distance = slm_angle_distance(words[SL_ST_OBS_ANGLE], observed, latency);
    if (distance > SLM_ANGLE_TOLERANCE) begin
      slm_fail($sformatf(
               "sl: SL_OBS_ANGLE %08h, model %08h (%0d LSB)",
               words[SL_ST_OBS_ANGLE],
               observed[0],
               distance
               ));
    end
  end
  if (slm_mode.mode == SL_FORCED) begin
    if (longint'($signed(words[SL_ST_FORCED_SPEED])) != slm_mode.omega_f) begin
      slm_fail(
          $sformatf(
          "sl: SL_FORCED_SPEED %0d, model %0d", $signed(words[SL_ST_FORCED_SPEED]), slm_mode.omega_f
          ));
    end
    distance = slm_angle_distance(words[SL_ST_FORCED_ANGLE], forced, latency);
    if (distance > SLM_ANGLE_TOLERANCE) begin
      slm_fail($sformatf(
               "sl: SL_FORCED_ANGLE %08h, model %08h (%0d LSB)",
               words[SL_ST_FORCED_ANGLE],
               forced[0],
               distance
               ));
      slm_mode.theta_f40 = longint'(words[SL_ST_FORCED_ANGLE]) << 8;
      slm_mode.theta_f_from = t;
    end
  end else begin
    // a different offset is reported once and taken, so that its steps are checked from there
    if (longint'($signed(words[SL_ST_OFFSET])) != slm_mode.offset) begin
      slm_fail($sformatf(
               "sl: SL_OFFSET %0d, model %0d", $signed(words[SL_ST_OFFSET]), slm_mode.offset));
      slm_mode.offset = longint'($signed(words[SL_ST_OFFSET]));
    end
  end
  if (longint'($signed(words[SL_ST_SPEED])) != slm_mode.speed_in_use(w)) begin
    slm_fail($sformatf(
             "sl: SL_SPEED %0d, model %0d", $signed(words[SL_ST_SPEED]), slm_mode.speed_in_use(w)));
  end
  if (longint'($signed(u_dut.angle.omega[a])) != slm_mode.speed_in_use(w)) begin
    slm_fail(
        $sformatf(
        "sl: angle.omega %0d, model %0d", $signed(u_dut.angle.omega[a]), slm_mode.speed_in_use(w)));
  end
  distance = slm_angle_distance(words[SL_ST_ANGLE], in_use, latency);
  if (distance > slm_angle_worst) slm_angle_worst = distance;
  if (distance > SLM_ANGLE_TOLERANCE) begin
    slm_fail($sformatf(
             "sl: SL_ANGLE %08h, model %08h in mode %s (%0d LSB of 2^-32 turn)",
             words[SL_ST_ANGLE],
             in_use[0],
             slm_mode.mode.name(),
             distance
             ));
  end
endfunction

function automatic void slm_match(input longint t, ref longint due[$], ref int pulses,
                                  input string name);
  pulses++;
  if (due.size() > 0 && t == due[0]) begin
    void'(due.pop_front());
  end else begin
    slm_stray++;
    slm_fail($sformatf("sl: %s pulse in cycle %0d that the model does not expect", name, t));
  end
endfunction

function automatic void slm_expire(input longint t, ref longint due[$], input string name);
  while (due.size() > 0 && due[0] < t) begin
    slm_late++;
    slm_fail($sformatf("sl: no %s pulse in cycle %0d", name, due[0]));
    void'(due.pop_front());
  end
endfunction

function automatic void slm_expect(input longint t);
  if (slm_mode.changed) begin
    slm_mode_due.push_back(t + 1);
    note($sformatf(
         "cycle %0d: mode %s to %s, rotor at %.1f turns/s",
         t,
         slm_mode.mode_before.name(),
         slm_mode.mode.name(),
         sl_rotor_speed(
             slm_axis
         )
         ));

    // the bench's rotor turns fast at every handover, so w_obs must have its sign
    if (slm_mode.mode == SL_OBSERVER) begin
      check((slm_slot.w_obs(t) < 0) == (sl_rotor_speed(slm_axis) < 0.0), $sformatf(
            "handover at w_obs %.1f turns/s with the rotor at %.1f turns/s",
            sl_speed_of(
                32'(slm_slot.w_obs(t))
            ),
            sl_rotor_speed(
                slm_axis
            )
            ));
    end
  end
  if (slm_mode.entered_lost) begin
    slm_lost_due.push_back(t + 1);
    slm_fault_due.push_back(t + 1);
  end
endfunction

always @(negedge clk) begin
  if (slm_on) begin
    int a;
    longint t;
    bit active;
    bit acted;
    sid_sl_model_pkg::sl_cfg_t cfg;
    sid_word_t cfg_words[SL_CFG_WORDS];
    a = slm_axis;
    t = cycle;
    acted = 1'b0;
    if (rst_n !== 1'b1) begin
      slm_mode.reset();
      slm_slot.restart();
      slm_mode_due.delete();
      slm_lost_due.delete();
      slm_fault_due.delete();
      slm_check_valid = 1'b0;
    end else begin
      for (int k = 0; k < SL_CFG_WORDS; k++) cfg_words[k] = u_dut.cfg.sl_cfg[a][k];
      cfg = sid_sl_model_pkg::sl_cfg_unpack(cfg_words);

      // pulses of this cycle
      if (u_dut.cfg.evt_sl_mode[a] === 1'b1)
        slm_match(t, slm_mode_due, slm_mode_pulses, "evt_sl_mode");
      if (u_dut.cfg.evt_sl_lost[a] === 1'b1)
        slm_match(t, slm_lost_due, slm_lost_pulses, "evt_sl_lost");
      if (u_dut.fault.encoder[a] === 1'b1)
        slm_match(t, slm_fault_due, slm_fault_pulses, "fault.encoder");
      slm_expire(t, slm_mode_due, "evt_sl_mode");
      slm_expire(t, slm_lost_due, "evt_sl_lost");
      slm_expire(t, slm_fault_due, "fault.encoder");

      // the slot's updates, and its restarts
      if (u_dut.res.update_valid === 1'b1 && u_dut.res.update_obs === 1'b1
          && int'(u_dut.res.update_res[AXIS_W-1:0]) == a) begin
        slm_slot.update(t, longint'(u_dut.res.update_angle), longint'($signed(u_dut.res.update_speed
                        )), longint'(u_dut.res.update_age));
        if (slm_trace) begin
          $display("%0d slm: update angle %08h speed %0d age %0d flags %08h error %08h emf %08h",
                   t, u_dut.res.update_angle, $signed(u_dut.res.update_speed),
                   u_dut.res.update_age, u_dut.cfg.obs_status[a][RES_ST_FLAGS],
                   u_dut.cfg.obs_status[a][RES_ST_ERROR], u_dut.cfg.obs_status[a][6]);
        end
      end
      if (u_dut.res.obs_run[a] !== 1'b1) slm_slot.restart();

      // changes outside the sample events
      active = u_dut.cfg.sensorless[a] === 1'b1 && u_dut.cfg.axis_enable[a] === 1'b1
          && u_dut.pm.parked !== 1'b1;
      if ((active && slm_mode.mode == SL_OFF) || (!active && slm_mode.mode != SL_OFF)
          || (active && u_dut.cfg.rearm[a] === 1'b1)) begin
        slm_mode.control(t, active, u_dut.cfg.rearm[a] === 1'b1, cfg);
        slm_expect(t);
        if (slm_trace) begin
          $display("%0d slm: control active %b rearm %b -> mode %s", t, active, u_dut.cfg.rearm[a],
                   slm_mode.mode.name());
        end
        acted = 1'b1;
        slm_check_valid = 1'b0;
      end

      // a sample event
      if (u_dut.events.sample_event[a] === 1'b1 && !acted && slm_mode.angle_valid()) begin
        longint w_design;
        longint w_model;
        bit slot_valid;
        w_design = longint'($signed(u_dut.angle.omega_obs[a]));
        w_model = slm_slot.w_obs(t);
        slot_valid = slm_slot_valid(t);
        slm_samples++;
        if (slm_slot.unsettled(t)) begin
          slm_unsettled++;
        end else if (w_design != w_model) begin
          slm_fail($sformatf(
                   "sl: angle.omega_obs %0d at the sample event, last update %0d", w_design, w_model
                   ));
        end
        slm_mode.sample(t, cfg, slot_valid, w_design, slm_slot.theta_obs_wide(t));
        slm_expect(t);
        if (slm_trace) begin
          $display("%0d slm: sample valid %b w_obs %0d -> mode %s aligning %b omega_f %0d", t,
                   slot_valid, w_design, slm_mode.mode.name(), slm_mode.aligning, slm_mode.omega_f);
          $display("%0d slm: offset %0d count %0d rotor %.4f turns at %.1f turns/s", t,
                   slm_mode.offset, slm_mode.timeout_count,
                   sl_rotor_history[a][(t-1)%SL_ROTOR_HISTORY], sl_rotor_speed(a));
        end
        slm_check_at = t + SLM_CHECK_DELAY;
        slm_check_valid = 1'b1;
      end

      if (slm_check_valid && t == slm_check_at) begin
        slm_compare(t);
        slm_check_valid = 1'b0;
      end
    end
  end
end

// the observer entries of the axis against sid_obs_ref_pkg fed with the issued jobs' fields;
// the bench writes no filter share, so the PI program's voltage states do not enter
sid_obs_ref_pkg::obs_state_t slm_obs_state;
real slm_obs_expected_a[$];
real slm_obs_expected_b[$];
real slm_obs_phi[$];
int slm_obs_compared;
int slm_obs_unmatched;
real slm_obs_worst;
real slm_obs_magnitude_seen;
real slm_obs_magnitude_model;

function automatic void slm_obs_clear();
  slm_obs_state = '{default: 0.0};
  slm_obs_expected_a.delete();
  slm_obs_expected_b.delete();
  slm_obs_phi.delete();
  slm_obs_compared = 0;
  slm_obs_unmatched = 0;
  slm_obs_worst = 0.0;
  slm_obs_magnitude_seen = 0.0;
  slm_obs_magnitude_model = 0.0;
endfunction

function automatic void slm_obs_job();
  sid_ref_pkg::sid_ref_job_t job;
  sid_ref_pkg::sid_ref_result_t frame;
  sid_prm_words_t prm;
  sid_obs_ref_pkg::obs_param_t p;
  sid_obs_ref_pkg::obs_input_t in;
  real e_a;
  real e_b;
  prm = u_dut.cfg.prm[slm_axis];
  for (int c = 0; c < CH_PER_AXIS; c++) job.sample[c] = u_dut.job.sample[c];
  job.sin_park = '0;
  job.cos_park = sid_trig_t'(32'h4000_0000);
  frame = '{default: 0};
  sid_ref_pkg::sid_ref_model::channels(job, prm, frame);
  sid_ref_pkg::sid_ref_model::currents(job, frame);
  p = sid_obs_ref_pkg::obs_param_of(prm);
  in = '{default: 0};
  in.i_alpha = frame.i_alpha;
  in.i_beta = frame.i_beta;
  in.v_link = frame.vdc_guarded;
  in.ontime0 = real'(u_dut.job.ontime_obs[0]);
  in.ontime1 = real'(u_dut.job.ontime_obs[1]);
  in.ontime2 = real'(u_dut.job.ontime_obs[2]);
  in.omega_obs = sid_ref_pkg::omega_value(u_dut.job.omega_obs);
  in.sin_park = sid_ref_pkg::trig_value(u_dut.job.sin_park);
  in.cos_park = sid_ref_pkg::trig_value(u_dut.job.cos_park);
  in.restart = u_dut.job.restart;
  in.reseed = u_dut.job.reseed;
  in.correct = u_dut.job.law == LAW_PI || u_dut.job.law == LAW_DEADBEAT;
  slm_obs_state = sid_obs_ref_pkg::obs_job(slm_obs_state, p, in);
  sid_obs_ref_pkg::obs_entry(slm_obs_state, p, in, e_a, e_b);
  slm_obs_expected_a.push_back(e_a);
  slm_obs_expected_b.push_back(e_b);
  slm_obs_phi.push_back(p.w_scale * p.ts * in.omega_obs);
endfunction

function automatic void slm_obs_entry();
  real phi;
  real turn;
  real e_a;
  real e_b;
  real error;
  if (slm_obs_expected_a.size() == 0) begin
    slm_obs_unmatched++;
    return;
  end
  e_a = slm_obs_expected_a.pop_front();
  e_b = slm_obs_expected_b.pop_front();
  phi = slm_obs_phi.pop_front();
  error = $sqrt(
      (sid_ref_pkg::wide_value(
          u_dut.obs.e_alpha
      ) - e_a) ** 2 + (sid_ref_pkg::wide_value(
          u_dut.obs.e_beta
      ) - e_b) ** 2
  ) * 32768.0;
  if (error > slm_obs_worst) slm_obs_worst = error;
  slm_obs_compared++;
  slm_obs_magnitude_seen = $sqrt(
      sid_ref_pkg::wide_value(
          u_dut.obs.e_alpha
      ) ** 2 + sid_ref_pkg::wide_value(
          u_dut.obs.e_beta
      ) ** 2
  );
  slm_obs_magnitude_model = $sqrt(e_a * e_a + e_b * e_b);
  if (slm_trace) begin
    turn = $atan2(sid_ref_pkg::wide_value(u_dut.obs.e_beta),
                  sid_ref_pkg::wide_value(u_dut.obs.e_alpha)) - $atan2(e_b, e_a);
    turn = turn - 2.0 * SL_PI * $floor(turn / (2.0 * SL_PI) + 0.5);
    $display("%0d slm: entry %.5f %.5f, model %.5f %.5f (%.1f LSB), turned %.5f rad, phi %.5f",
             cycle, sid_ref_pkg::wide_value(u_dut.obs.e_alpha), sid_ref_pkg::wide_value(
             u_dut.obs.e_beta), e_a, e_b, error, turn, phi);
  end
endfunction

always @(negedge clk) begin
  if (slm_on && rst_n === 1'b1) begin
    if (u_dut.job.issue === 1'b1 && u_dut.job.kind == JOB_CONTROL && int'(u_dut.job.axis) == slm_axis
        && u_dut.job.observe === 1'b1) begin
      slm_obs_job();
    end
    if (u_dut.obs.valid === 1'b1 && int'(u_dut.obs.axis) == slm_axis) slm_obs_entry();
  end
end

task automatic slm_start(input int axis);
  slm_clear();
  slm_obs_clear();
  slm_axis = axis;
  slm_on   = 1'b1;
endtask

task automatic slm_report(input string label);
  note($sformatf(
       "%s: %0d sample events, %0d compared, %0d mismatches (target 0), %0d near an update; mode changes %0d (pulses %0d), LOST entries %0d (evt_sl_lost %0d, fault.encoder %0d), handovers %0d, returns %0d, restarts %0d",
       label,
       slm_samples,
       slm_compared,
       slm_mismatches,
       slm_unsettled,
       slm_mode.changes,
       slm_mode_pulses,
       slm_mode.lost_entries,
       slm_lost_pulses,
       slm_fault_pulses,
       slm_mode.handovers,
       slm_mode.returns,
       slm_mode.restarts
       ));
  note($sformatf(
       "%s: SL_ANGLE against the model: worst %0d LSB of 2^-32 turn (tolerance %0d)",
       label,
       slm_angle_worst,
       SLM_ANGLE_TOLERANCE
       ));
  check(slm_mismatches == 0, $sformatf("%s: %0d mismatches against the model", label, slm_mismatches
        ));
  note($sformatf(
       "%s: %0d observer entries against the reference, worst %.1f LSB of Q1.15 (target %.1f), last |e| %.4f, model %.4f, %0d without a job",
       label,
       slm_obs_compared,
       slm_obs_worst,
       SLM_EMF_TOLERANCE,
       slm_obs_magnitude_seen,
       slm_obs_magnitude_model,
       slm_obs_unmatched
       ));
  check(slm_obs_compared > 0 && slm_obs_worst <= SLM_EMF_TOLERANCE && slm_obs_unmatched == 0,
        $sformatf("%s: observer entries off the reference", label));
endtask

// alignment, ramp and handover forward, a stop through FORCED into a reverse, a handover at
// negative speed, a loss, a re-arm that catches the turning rotor, a stop, then a start time-out
// into LOST, a re-arm and a disable
task automatic test_sl_mode_model();
  localparam real SPEED = 400.0;
  localparam int SAMPLES_LIMIT = 200;
  axis_setup_t setup;
  sl_settings_t sl;
  int interval;
  int waited;
  real rate;
  real mean;
  real rms;
  real worst;
  logic [31:0] state;
  sid_sl_mode_e mode;
  watchdog_limit = 2_400_000;

  setup = sl_axis_setup(0);
  sl = sl_default_settings();
  sl.align_angle = 0.3;
  sl.align_samples = 10;
  sl.target = SPEED;
  sl.accel = 5.0;
  sl.track_updates = 5.0;
  sl.valid_count = 24;
  sl.handover = 300.0;
  sl.low = 200.0;
  sl.mag_min = sl_mag_at(setup, 100.0);
  interval = sl_interval(setup);
  rate = sl.accel / (real'(interval) * SL_CYCLE);

  loop_prologue(0);
  plant_set_angle(0, 0.07);
  plant_set_speed(0, 0.0);
  sl_configure(0, setup, sl);
  slm_start(0);
  sl_start(4'b0001);

  // alignment, then the forced ramp with the rotor turned alongside
  wait_cycles(sl.align_samples * interval);
  sl_read_state(0, mode, state);
  check(mode == SL_FORCED, $sformatf("mode %s after the alignment", mode.name()));
  sl_profile(0, SPEED, rate);
  sl_wait_mode(0, SL_OBSERVER, SAMPLES_LIMIT * interval, waited);
  note($sformatf("handover %0d cycles after the alignment", waited));

  // the offset steps to zero, then the angle error at speed
  wait_cycles(40 * interval);
  sl_frame_open(0);
  wait_cycles(30 * interval);
  sl_frame_close(0, 10.0, "forward", mean, rms, worst);

  // reverse: through LOW back to FORCED, the forced ramp through zero, handover below zero
  bus_write(sl_addr(0, SL_CFG_TARGET), sl_speed_word(-SPEED));
  sl_profile(0, -SPEED, rate);
  sl_wait_mode(0, SL_FORCED, SAMPLES_LIMIT * interval, waited);
  note($sformatf("back to FORCED %0d cycles into the reverse", waited));
  sl_wait_mode(0, SL_OBSERVER, SAMPLES_LIMIT * interval, waited);
  note($sformatf("handover at negative speed %0d cycles later", waited));
  wait_cycles(40 * interval);
  sl_frame_open(0);
  wait_cycles(30 * interval);
  sl_frame_close(0, 10.0, "reverse", mean, rms, worst);

  // a loss at speed: a magnitude window that no EMF meets clears the slot's VALID
  bus_write(obs_addr(0, RES_CFG_MAG), 32'hffff);
  sl_wait_mode(0, SL_LOST, 8 * interval, waited);
  sl_read_state(0, mode, state);
  check(state[SL_STATE_LOST_CAUSE_LSB+:2] == SL_LOST_LOSS, $sformatf(
        "LOST_CAUSE %0d after the loss", state[SL_STATE_LOST_CAUSE_LSB+:2]));
  bus_write(obs_addr(0, RES_CFG_MAG), 32'(sl.mag_min));

  // a re-arm catches the rotor still turning backwards during the alignment
  sl_rearm(0);
  sl_wait_mode(0, SL_OBSERVER, SAMPLES_LIMIT * interval, waited);
  note($sformatf("rotor caught %0d cycles after the re-arm", waited));
  wait_cycles(10 * interval);

  // stop through FORCED, the forced speed ramping to a zero target
  bus_write(sl_addr(0, SL_CFG_TARGET), 32'h0);
  sl_profile(0, 0.0, rate);
  sl_wait_mode(0, SL_FORCED, SAMPLES_LIMIT * interval, waited);
  sl_profile_wait(0, SAMPLES_LIMIT * interval);
  wait_cycles(30 * interval);

  // a start that never hands over: the time-out counts the samples at or above HANDOVER
  bus_write(sl_addr(0, SL_CFG_TIMEOUT), 32'd12);
  bus_write(sl_addr(0, SL_CFG_TARGET), sl_speed_word(SPEED));
  sl_wait_mode(0, SL_LOST, SAMPLES_LIMIT * interval, waited);
  sl_read_state(0, mode, state);
  check(state[SL_STATE_LOST_CAUSE_LSB+:2] == SL_LOST_TIMEOUT, $sformatf(
        "LOST_CAUSE %0d after the start time-out", state[SL_STATE_LOST_CAUSE_LSB+:2]));
  wait_cycles(4 * interval);
  check(gate[GATES_PER_AXIS-1:0] == '0, $sformatf("gates %06b in LOST", gate[GATES_PER_AXIS-1:0]));

  // re-arm into FORCED with alignment, then a disable to OFF
  bus_write(sl_addr(0, SL_CFG_TIMEOUT), 32'd0);
  bus_write(sl_addr(0, SL_CFG_TARGET), 32'h0);
  sl_rearm(0);
  wait_cycles(4 * interval);
  sl_read_state(0, mode, state);
  check(mode == SL_FORCED && state[SL_STATE_LOST_CAUSE_LSB+:2] == 2'd0, $sformatf(
        "SL_STATE %08h after the re-arm", state));
  bus_write(axis_addr(0, AX_CTRL), sl_ctrl(1'b0));
  wait_cycles(2 * interval);
  sl_read_state(0, mode, state);
  check(mode == SL_OFF, $sformatf("mode %s after the disable", mode.name()));
  wait_cycles(16);

  slm_report("mode model");
  check(slm_mode.handovers == 3, $sformatf("%0d handovers, 3 expected", slm_mode.handovers));
  check(slm_mode.returns == 2, $sformatf("%0d returns to FORCED, 2 expected", slm_mode.returns));
  check(slm_mode.lost_entries == 2 && slm_fault_pulses == 2 && slm_lost_pulses == 2, $sformatf(
        "LOST entries %0d, fault.encoder pulses %0d, evt_sl_lost pulses %0d, two each expected",
        slm_mode.lost_entries,
        slm_fault_pulses,
        slm_lost_pulses
        ));
  check(slm_mode_pulses == slm_mode.changes, $sformatf(
        "%0d evt_sl_mode pulses for %0d mode changes", slm_mode_pulses, slm_mode.changes));
  slm_on = 1'b0;
  note($sformatf("simulated %0d cycles (%.2f ms)", cycle, real'(cycle) * SL_CYCLE * 1.0e3));
endtask

`SID_TEST("sl_mode_model", test_sl_mode_model())
