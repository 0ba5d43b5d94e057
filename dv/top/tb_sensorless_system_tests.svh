// sensorless axes in the system: law and sampling changes at speed, the datapath load, the
// observer's budget to the angle unit, park, refusals and resets, and the resolver fixes

// A rotor held at 114.6 turns/s on the bench plant (4 pole pairs, 5 mWb) gives a back EMF of
// 0.3 per unit, 458 electrical turns per second.
localparam real SLS_SPEED = 114.6;
localparam int SLS_POLE_PAIRS = 4;
localparam real SLS_FRAME_TARGET = 2.0;
localparam real SLS_OBS_POLE = 0.6;
localparam int SLS_LONE_HOLD = 48;
localparam int SLS_COINCIDENT_HOLD = 200;
localparam int SLS_LONE_SERVICE = 44;
localparam int SLS_COINCIDENT_SERVICE = 196;

// per axis: mode changes and their events, slot VALID drops, fresh and re-seed jobs, and the
// angle error of the last re-seed job
bit sls_watch[NUM_AXES];
logic [1:0] sls_mode_q[NUM_AXES];
bit sls_slot_q[NUM_AXES];
int sls_mode_changes[NUM_AXES];
int sls_mode_events[NUM_AXES];
int sls_lost_events[NUM_AXES];
int sls_slot_drops[NUM_AXES];
int sls_fresh_jobs[NUM_AXES];
int sls_reseed_jobs[NUM_AXES];
int sls_observe_jobs[NUM_AXES];
int sls_event_delay[NUM_AXES];
real sls_frame_after_reseed[NUM_AXES];

initial begin
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    sls_watch[axis] = 1'b0;
    sls_mode_q[axis] = SL_OFF;
    sls_slot_q[axis] = 1'b0;
    sls_event_delay[axis] = 1500;
    sls_frame_after_reseed[axis] = -1.0;
  end
  sls_watch_clear();
end

// parameter set matched to the bench plant with its own inductances; short dead times,
// compensated, as for the deadbeat tests
function automatic axis_setup_t sls_setup(input sid_law_e law, input real ld, input real lq);
  axis_setup_t setup;
  int dead;
  dead = 4;
  setup = default_setup();
  setup.law = law;
  setup.speed_timeout = 20000;
  setup.dt_high = dead;
  setup.dt_low = dead;
  setup.min_pulse = 2 * dead + 2;
  setup.dead_comp = dead / 2;
  setup.kp = 2.0;
  setup.ki = 0.1;
  setup.kb = 0.02;
  setup.filter_share = sinc3_share_field(setup.osr, SDM_DIVIDER, setup.period);
  setup = match_machine(setup, ld, lq);
  return setup;
endfunction

// forced start at the rotor's speed: two samples of alignment, the target in one sample,
// handover at 40% and the low limit at 20% of it; a magnitude floor of 0.05 per unit keeps an
// observer that starts from zero out of the slot's loop
function automatic sl_settings_t sls_settings(input real electrical_turns);
  sl_settings_t sl;
  sl = sl_default_settings();
  sl.align_samples = 2;
  sl.target = electrical_turns;
  sl.accel = magnitude_of(electrical_turns);
  sl.handover = 0.4 * magnitude_of(electrical_turns);
  sl.low = 0.2 * magnitude_of(electrical_turns);
  sl.step = 1.0 / 256.0;
  sl.pole = SLS_OBS_POLE;
  sl.track_updates = 4.0;
  sl.err_limit = 0.02;
  sl.mag_min = 102;
  sl.speed_max = 4.0 * magnitude_of(electrical_turns);
  return sl;
endfunction

// parameter set, protection with the position-sensor cause, mode and slot words
task automatic sls_configure(input int axis, input axis_setup_t setup, input real mech_speed);
  sl_configure(axis, setup, sls_settings(mech_speed * real'(SLS_POLE_PAIRS)));
  sls_event_delay[axis] = setup.event_delay;
  vertex_delay[axis] = setup.event_delay;
  u_driver.dead_high[axis] = setup.dt_high;
  u_driver.dead_low[axis] = setup.dt_low;
endtask

function automatic logic [1:0] sls_mode(input int axis);
  return u_dut.cfg.sl_status[axis][SL_ST_STATE][SL_STATE_MODE_LSB+:2];
endfunction

task automatic sls_wait_mode(input int axis, input logic [1:0] mode, input int limit,
                             input string label);
  longint start;
  start = cycle;
  while (sls_mode(axis) !== mode && cycle - start < limit) wait_cycles(20);
  check(sls_mode(axis) === mode, $sformatf(
        "%s: axis %0d in mode %0d after %0d cycles, %0d expected", label, axis, sls_mode(axis),
        limit, mode));
endtask

// Once the forced angle runs at the target, the rotor is placed on it, so the forced frame
// turns with the rotor and the currents stay small until the handover.
task automatic sls_sync_rotor(input int axis, input int limit);
  longint start;
  logic [31:0] target;
  logic [31:0] theta;
  bus_read(sl_addr(axis, SL_CFG_TARGET), target);
  start = cycle;
  @(negedge clk);
  while (!(sls_mode(axis) === SL_FORCED
           && u_dut.cfg.sl_status[axis][SL_ST_STATE][SL_STATE_ALIGNING] === 1'b0
           && u_dut.cfg.sl_status[axis][SL_ST_FORCED_SPEED] === target) && cycle - start < limit)
    @(negedge clk);
  theta = u_dut.cfg.sl_status[axis][SL_ST_FORCED_ANGLE];
  check(cycle - start < limit, $sformatf(
        "axis %0d: forced speed not at its target %08h after %0d cycles (mode %0d, speed %08h)",
        axis, target, limit, sls_mode(axis), u_dut.cfg.sl_status[axis][SL_ST_FORCED_SPEED]));
  plant_set_angle(axis, real'(theta) / 4294967296.0 / real'(SLS_POLE_PAIRS));
endtask

// enable, re-arm, and on to the observer
task automatic sls_start(input int axis_mask, input bit wait_observer);
  sl_start(axis_mask);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) sls_sync_rotor(axis, 40000);
  end
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) sls_watch[axis] = 1'b1;
  end
  if (!wait_observer) return;
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) sls_wait_mode(axis, SL_OBSERVER, 300000, "bring-up");
  end
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) wait_running(axis, 20000);
  end
endtask

task automatic sls_bring_up(input int axis_mask, input axis_setup_t setups[NUM_AXES],
                            input real speeds[NUM_AXES], input real ld, input real lq,
                            input bit wait_observer = 1'b1);
  loop_prologue(0);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!axis_mask[axis]) continue;
    plant_machine(axis, ld, lq);
    plant_set_speed(axis, speeds[axis]);
    sls_configure(axis, setups[axis], speeds[axis]);
  end
  sls_start(axis_mask, wait_observer);
endtask

function automatic void sls_watch_clear();
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    sls_mode_changes[axis] = 0;
    sls_mode_events[axis] = 0;
    sls_lost_events[axis] = 0;
    sls_slot_drops[axis] = 0;
    sls_fresh_jobs[axis] = 0;
    sls_reseed_jobs[axis] = 0;
    sls_observe_jobs[axis] = 0;
  end
endfunction

always @(negedge clk) begin
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    logic [1:0] mode;
    bit slot;
    mode = sls_mode(axis);
    slot = u_dut.res.obs_valid[axis] === 1'b1;
    if (rst_n === 1'b1 && sls_watch[axis]) begin
      if (mode !== sls_mode_q[axis]) sls_mode_changes[axis]++;
      if (u_dut.cfg.evt_sl_mode[axis] === 1'b1) sls_mode_events[axis]++;
      if (u_dut.cfg.evt_sl_lost[axis] === 1'b1) sls_lost_events[axis]++;
      if (sls_slot_q[axis] && !slot) sls_slot_drops[axis]++;
    end
    sls_mode_q[axis] = mode;
    sls_slot_q[axis] = slot;
  end

  if (rst_n === 1'b1 && u_dut.job.issue === 1'b1 && u_dut.job.kind == JOB_CONTROL) begin
    int axis;
    axis = int'(u_dut.job.axis);
    if (u_dut.job.observe === 1'b1) begin
      sls_observe_jobs[axis]++;
      if (u_dut.job.restart === 1'b1) sls_fresh_jobs[axis]++;
      else if (u_dut.job.reseed === 1'b1) begin
        sls_reseed_jobs[axis]++;
      end
    end
    if (u_dut.job.observe === 1'b1 && u_dut.job.reseed === 1'b1 && u_dut.job.restart !== 1'b1
        && sl_rotor_at_vertex(axis) >= 0.0) begin
      real park;
      park = res_turns_of(real'(u_dut.job.cos_park), real'(u_dut.job.sin_park));
      sls_frame_after_reseed[axis] = 360.0 * sl_wrap(park - sl_rotor_at_vertex(axis));
    end
  end
end

// the angle in use against the rotor over a window of jobs, in every mode
task automatic sls_frame_window(input int axis, input int jobs, input real limit,
                                input string label);
  longint start;
  real mean;
  real rms;
  real worst;
  sl_frame_open(axis, 1'b0);
  start = cycle;
  while (sl_frame_count[axis] < jobs && cycle - start < 4 * jobs * 2500 + 20000) wait_cycles(100);
  sl_frame_close(axis, limit, label, mean, rms, worst);
  check(sl_frame_count[axis] >= jobs, $sformatf("%s: axis %0d: %0d of %0d jobs measured", label,
                                                 axis, sl_frame_count[axis], jobs));
endtask

// the handover's offset stepped out to zero
task automatic sls_wait_offset(input int axis, input int limit, input string label);
  longint start;
  start = cycle;
  while (u_dut.cfg.sl_status[axis][SL_ST_OFFSET] !== 32'h0 && cycle - start < limit)
    wait_cycles(20);
  note($sformatf("%s: axis %0d: SL_OFFSET zero %0d cycles after the observer ran", label, axis,
                 cycle - start));
  check(u_dut.cfg.sl_status[axis][SL_ST_OFFSET] === 32'h0, $sformatf(
        "%s: axis %0d: SL_OFFSET %08h after %0d cycles", label, axis,
        u_dut.cfg.sl_status[axis][SL_ST_OFFSET], limit));
endtask

// no trip, no mode change, no loss, the slot valid throughout
task automatic sls_check_steady(input int axis, input int trips_before, input string label);
  logic [31:0] data;
  bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
  note($sformatf(
       "%s: axis %0d: %0d trips, %0d mode changes (%0d events), %0d slot VALID drops, %0d losses, mode %0d, causes %05h",
       label, axis, res_trips[axis] - trips_before, sls_mode_changes[axis], sls_mode_events[axis],
       sls_slot_drops[axis], sls_lost_events[axis], sls_mode(axis), data));
  check(res_trips[axis] == trips_before && data == 32'h0, $sformatf(
        "%s: axis %0d tripped %0d times (causes %05h)", label, axis, res_trips[axis] - trips_before,
        data));
  check(sls_slot_drops[axis] == 0 && u_dut.res.obs_valid[axis] === 1'b1, $sformatf(
        "%s: axis %0d: slot VALID dropped %0d times", label, axis, sls_slot_drops[axis]));
  check(sls_mode_changes[axis] == 0 && sls_mode(axis) === SL_OBSERVER && sls_lost_events[axis] == 0,
        $sformatf("%s: axis %0d left the observer (%0d changes, mode %0d)", label, axis,
                  sls_mode_changes[axis], sls_mode(axis)));
endtask

// gates of one axis from the fall of its angle valid: the cycle they are all-off, and any
// gate on before the first compares written after the angle is valid again
bit sls_gate_watch = 1'b0;
int sls_gate_axis = 0;
longint sls_valid_fell = -1;
longint sls_gates_off_at = -1;
longint sls_valid_rose = -1;
longint sls_compares_after = -1;
int sls_gates_on_invalid = 0;
int sls_valid_falls = 0;
logic sls_angle_valid_q = 1'b0;

always @(negedge clk) begin
  if (sls_gate_watch && rst_n === 1'b1) begin
    logic valid;
    logic [5:0] pins;
    valid = u_dut.angle.valid[sls_gate_axis];
    pins  = gate[GATES_PER_AXIS*sls_gate_axis+:GATES_PER_AXIS];
    if (sls_angle_valid_q === 1'b1 && valid !== 1'b1) begin
      sls_valid_fell = cycle;
      sls_gates_off_at = -1;
      sls_valid_rose = -1;
      sls_compares_after = -1;
      sls_valid_falls++;
    end
    if (sls_valid_fell >= 0 && sls_gates_off_at < 0 && pins == '0) sls_gates_off_at = cycle;
    if (sls_valid_fell >= 0 && sls_angle_valid_q !== 1'b1 && valid === 1'b1) sls_valid_rose = cycle;
    if (sls_valid_rose >= 0 && sls_compares_after < 0
        && u_dut.events.compares_ready[sls_gate_axis] === 1'b1) begin
      sls_compares_after = cycle;
    end
    if (sls_gates_off_at >= 0 && sls_compares_after < 0 && pins != '0) begin
      sls_gates_on_invalid++;
      if (sls_gates_on_invalid == 1) begin
        check(1'b0, $sformatf("axis %0d: gates %06b at cycle %0d, angle invalid from %0d",
                              sls_gate_axis, pins, cycle, sls_valid_fell));
      end
    end
    sls_angle_valid_q = valid;
  end else begin
    sls_angle_valid_q = u_dut.angle.valid[sls_gate_axis];
  end
end

// observer entries: arrival on obs.valid, the update of their slot, and the cycle from which
// SL_OBS_ANGLE shows the angle of that update; each entry is placed against the last cycle
// with four resolver samples (res.valid) and the last cycle with any
bit sls_budget_on = 1'b0;
longint sls_entry_at[NUM_AXES][$];
longint sls_quad_at = -1000000;
longint sls_any_res_at = -1000000;
longint sls_last_entry[NUM_AXES];
longint sls_issue_at[NUM_AXES];
longint sls_issue_event[NUM_AXES];
int sls_entries;
int sls_age_errors;
int sls_issue_to_entry;
int sls_replaced;
bit sls_hold_pending[NUM_AXES];
longint sls_hold_entry[NUM_AXES];
longint sls_hold_update[NUM_AXES];
longint sls_hold_event[NUM_AXES];
longint sls_hold_stamp[NUM_AXES];
logic [31:0] sls_hold_theta[NUM_AXES];
logic [31:0] sls_hold_omega[NUM_AXES];
bit sls_prev_valid[NUM_AXES];
longint sls_prev_stamp[NUM_AXES];
logic [31:0] sls_prev_theta[NUM_AXES];
logic [31:0] sls_prev_omega[NUM_AXES];
int sls_hold_missing;
int sls_hold_ambiguous;
int sls_hold_after_event;
int sls_hold_margin;

// per measured entry
int sls_rec_delta[$];
int sls_rec_service[$];
int sls_rec_hold[$];
bit sls_rec_lone[$];

function automatic void sls_budget_clear();
  sls_entries = 0;
  sls_age_errors = 0;
  sls_issue_to_entry = 0;
  sls_replaced = 0;
  sls_hold_missing = 0;
  sls_hold_ambiguous = 0;
  sls_hold_after_event = 0;
  sls_hold_margin = 32'h7fff_ffff;
  sls_rec_delta.delete();
  sls_rec_service.delete();
  sls_rec_hold.delete();
  sls_rec_lone.delete();
endfunction

function automatic logic [31:0] sls_obs_expected(input logic [31:0] theta, input logic [31:0] omega,
                                                 input longint stamp, input longint at);
  longint advance;
  logic [31:0] slot;
  advance = (longint'($signed(omega)) * (at - stamp)) >>> 8;
  slot = theta + 32'(advance);
  return $signed(omega) >= 0 ? slot - 32'h4000_0000 : slot + 32'h4000_0000;
endfunction

function automatic bit sls_near(input logic [31:0] a, input logic [31:0] b);
  logic [31:0] difference;
  difference = a - b;
  return $signed(difference) <= 4 && $signed(difference) >= -4;
endfunction

initial begin
  sls_budget_clear();
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    sls_hold_pending[axis] = 1'b0;
    sls_prev_valid[axis] = 1'b0;
    sls_issue_at[axis] = -1;
    sls_issue_event[axis] = -1;
    sls_last_entry[axis] = -1;
  end
end

always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      sls_entry_at[axis].delete();
      sls_hold_pending[axis] = 1'b0;
      sls_prev_valid[axis] = 1'b0;
    end
  end else begin
    if ($countones(u_dut.res.valid) >= 4) sls_quad_at = cycle;
    if (u_dut.res.valid != '0) sls_any_res_at = cycle;
    if (u_dut.job.issue === 1'b1 && u_dut.job.kind == JOB_CONTROL) begin
      sls_issue_at[int'(u_dut.job.axis)] = cycle;
      sls_issue_event[int'(u_dut.job.axis)] = res_last_event[int'(u_dut.job.axis)];
    end

    // the age of an entry runs from the window centre of its samples, the carrier point
    if (u_dut.obs.valid === 1'b1) begin
      int axis;
      longint expected;
      axis = int'(u_dut.obs.axis);
      sls_entry_at[axis].push_back(cycle);
      sls_last_entry[axis] = cycle;
      if (sls_budget_on) begin
        sls_entries++;
        if (sls_issue_at[axis] >= 0 && int'(cycle - sls_issue_at[axis]) > sls_issue_to_entry)
          sls_issue_to_entry = int'(cycle - sls_issue_at[axis]);
        expected = cycle - (sls_issue_event[axis] - longint'(sls_event_delay[axis]));
        if (expected > 65535) expected = 65535;
        if (sls_issue_event[axis] >= 0 && longint'(u_dut.obs.age) != expected) begin
          sls_age_errors++;
          if (sls_age_errors <= 5) begin
            check(1'b0, $sformatf(
                  "axis %0d: observer entry at cycle %0d with age %0d, %0d cycles from its carrier point",
                  axis, cycle, u_dut.obs.age, expected));
          end
        end
      end
    end
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      if (u_dut.res.obs_run[axis] !== 1'b1) sls_entry_at[axis].delete();
    end

    if (u_dut.res.update_valid === 1'b1 && u_dut.res.update_obs === 1'b1) begin
      int axis;
      axis = int'(u_dut.res.update_res[AXIS_W-1:0]);
      if (sls_entry_at[axis].size() > 0) begin
        longint at;
        at = sls_entry_at[axis][$];
        if (sls_budget_on) sls_replaced += sls_entry_at[axis].size() - 1;
        sls_entry_at[axis].delete();
        if (sls_hold_pending[axis] && sls_budget_on) begin
          sls_hold_missing++;
          if (sls_hold_missing <= 5) begin
            check(1'b0, $sformatf("axis %0d: angle of the update at %0d never shown in SL_OBS_ANGLE",
                                  axis, sls_hold_update[axis]));
          end
        end
        if (sls_hold_pending[axis]) begin
          sls_prev_valid[axis] = 1'b1;
          sls_prev_stamp[axis] = sls_hold_stamp[axis];
          sls_prev_theta[axis] = sls_hold_theta[axis];
          sls_prev_omega[axis] = sls_hold_omega[axis];
        end
        sls_hold_pending[axis] = 1'b1;
        sls_hold_entry[axis] = at;
        sls_hold_update[axis] = cycle;
        sls_hold_event[axis] = sls_issue_event[axis];
        sls_hold_stamp[axis] = cycle - longint'(u_dut.res.update_age);
        sls_hold_theta[axis] = u_dut.res.update_angle;
        sls_hold_omega[axis] = u_dut.res.update_speed;
      end
    end

    for (int axis = 0; axis < NUM_AXES; axis++) begin
      logic [31:0] seen;
      logic [31:0] fresh;
      if (!sls_hold_pending[axis]) continue;
      seen  = u_dut.cfg.sl_status[axis][SL_ST_OBS_ANGLE];
      fresh = sls_obs_expected(sls_hold_theta[axis], sls_hold_omega[axis], sls_hold_stamp[axis], cycle);
      if (sls_near(seen, fresh)) begin
        if (sls_prev_valid[axis] && sls_near(seen, sls_obs_expected(
            sls_prev_theta[axis], sls_prev_omega[axis], sls_prev_stamp[axis], cycle))) begin
          if (sls_budget_on) sls_hold_ambiguous++;
        end else if (sls_budget_on) begin
          int margin;
          sls_rec_delta.push_back(int'(sls_hold_entry[axis] - sls_quad_at));
          sls_rec_service.push_back(int'(sls_hold_update[axis] - sls_hold_entry[axis]));
          sls_rec_hold.push_back(int'(cycle - sls_hold_entry[axis]));
          sls_rec_lone.push_back(sls_any_res_at < sls_hold_entry[axis] - 200);
          if (res_last_event[axis] != sls_hold_event[axis]) sls_hold_after_event++;
          margin = int'(sls_hold_event[axis] + longint'(2 * sb_period[axis]) - cycle);
          if (margin < sls_hold_margin) sls_hold_margin = margin;
        end
        sls_prev_valid[axis] = 1'b1;
        sls_prev_stamp[axis] = sls_hold_stamp[axis];
        sls_prev_theta[axis] = sls_hold_theta[axis];
        sls_prev_omega[axis] = sls_hold_omega[axis];
        sls_hold_pending[axis] = 1'b0;
      end else if (cycle - sls_hold_update[axis] > 64) begin
        if (sls_budget_on) begin
          sls_hold_missing++;
          if (sls_hold_missing <= 5) begin
            check(1'b0, $sformatf(
                  "axis %0d: SL_OBS_ANGLE %08h 64 cycles after the update at %0d, %08h expected",
                  axis, seen, sls_hold_update[axis], fresh));
          end
        end
        sls_hold_pending[axis] = 1'b0;
      end
    end
  end
end

// the budget figures of the entries measured whose delta lies in a range, or the lone ones
task automatic sls_budget_report(input int delta_low, input int delta_high, input bit lone,
                                 input int service_limit, input int hold_limit, input int least,
                                 input string label);
  int count;
  int worst_service;
  int worst_hold;
  count = 0;
  worst_service = 0;
  worst_hold = 0;
  foreach (sls_rec_hold[i]) begin
    if (lone ? !sls_rec_lone[i] : (sls_rec_delta[i] < delta_low || sls_rec_delta[i] > delta_high))
      continue;
    count++;
    if (sls_rec_service[i] > worst_service) worst_service = sls_rec_service[i];
    if (sls_rec_hold[i] > worst_hold) worst_hold = sls_rec_hold[i];
  end
  note($sformatf(
       "%s: %0d entries, obs.valid to the slot's update worst %0d cycles (bound %0d), to SL_OBS_ANGLE holding it worst %0d cycles (target %0d)",
       label, count, worst_service, service_limit, worst_hold, hold_limit));
  check(count >= least, $sformatf("%s: %0d entries measured, %0d wanted", label, count, least));
  check(worst_service <= service_limit, $sformatf("%s: update %0d cycles after its entry", label,
                                                  worst_service));
  check(worst_hold <= hold_limit, $sformatf("%s: angle held %0d cycles after its entry", label,
                                            worst_hold));
endtask

// excitation peak of a resolver update, from its stamp: 1 positive, -1 negative, 0 neither
int sls_res_delay[NUM_RES];

function automatic int sls_peak_of(input int r, input longint stamp);
  longint x;
  x = (stamp - longint'(sls_res_delay[r]) - res_exc_origin) % longint'(res_exc_period);
  if (x < 0) x += longint'(res_exc_period);
  if (x >= res_exc_period / 4 - 2 && x <= res_exc_period / 4 + 2) return 1;
  if (x >= res_exc_period / 4 + res_exc_period / 2 - 2
      && x <= res_exc_period / 4 + res_exc_period / 2 + 2)
    return -1;
  return 0;
endfunction

// last update of each resolver with its peak, and the marks of each
longint sls_res_update_at[NUM_RES];
int sls_res_update_peak[NUM_RES];
int sls_res_unplaced = 0;
longint sls_marks[NUM_RES][$];
int sls_released = 0;

initial begin
  for (int r = 0; r < NUM_RES; r++) begin
    sls_res_update_at[r] = -1;
    sls_res_update_peak[r] = 0;
    sls_res_delay[r] = 0;
  end
end

always @(negedge clk) begin
  if (rst_n === 1'b1) begin
    if (u_dut.res.update_valid === 1'b1 && u_dut.res.update_obs !== 1'b1) begin
      int r;
      r = int'(u_dut.res.update_res);
      sls_res_update_at[r] = cycle;
      sls_res_update_peak[r] = sls_peak_of(r, cycle - longint'(u_dut.res.update_age));
      if (sls_res_update_peak[r] == 0) sls_res_unplaced++;
    end
    for (int r = 0; r < NUM_RES; r++) begin
      if (u_dut.res.mark[r] === 1'b1) sls_marks[r].push_back(cycle);
    end
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      if (u_dut.trip.released[axis] === 1'b1) sls_released++;
    end
  end
end

// ---------------------------------------------------------------------------------------------

// review SL3: a resolver axis that waits for VALID with MISSED_LIMIT set and the missed cause
// enabled does not trip; its skips are gate skips (SCHED word 38), not SCHED_SKIPPED, and the
// gates stay all-off until VALID. Then the angle falls while it runs, with the position-sensor
// cause disabled: the gates go all-off in the cycle after and wait for new compares.
task automatic test_sl_rs1_wait();
  axis_setup_t setups[NUM_AXES];
  int resolver_of[NUM_AXES];
  logic [31:0] gate_skips[3];
  logic [31:0] skipped[3];
  logic [31:0] data;
  logic [31:0] trips_before;
  logic [31:0] prot;
  int trips;
  foreach (setups[i]) setups[i] = default_setup();
  setups[0].missed_limit = 3;
  resolver_of = '{6, 7, 4, 5};
  watchdog_limit = 1_200_000;
  res_phase[6] = 150;
  res_model_on(6, 0, 1, 0.0, res_phase[6]);
  plant_set_angle(0, 0.37);
  plant_set_speed(0, 2.0);
  res_axes_setup(4'b0001, setups, resolver_of, 1'b0);
  res_resolvers_on(4'b1000, 2'b01, RES_PERIOD_FAST, RES_OSR_FAST);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped[0]);
  bus_read(status_addr(0, ST_SCHED_FIRST + 6), gate_skips[0]);
  bus_read(status_addr(0, ST_PROT_FIRST + 4), trips_before);
  res_axes_start(4'b0001, resolver_of, 1'b0);
  bus_write(axis_addr(0, AX_IRQ_STATUS), 32'hff);
  trips = res_trips[0];
  check(u_dut.res.angle_valid[6] !== 1'b1, "stimulus: resolver 6 valid before the axis was enabled");

  // half-way through the acquisition
  wait_cycles(30000);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped[1]);
  bus_read(status_addr(0, ST_SCHED_FIRST + 6), gate_skips[1]);
  note($sformatf(
       "waiting for VALID: SCHED_SKIPPED %08h, SCHED_GATE_SKIPS %08h (%0d gate skips so far)",
       skipped[1], gate_skips[1], gate_skips[1][15:0] - gate_skips[0][15:0]));
  check(u_dut.res.angle_valid[6] !== 1'b1, "stimulus: resolver 6 valid within 30000 cycles");
  check(skipped[1] == skipped[0], $sformatf(
        "SCHED_SKIPPED %08h while waiting for VALID, %08h before", skipped[1], skipped[0]));
  check(gate_skips[1][15:0] - gate_skips[0][15:0] >= 10 && gate_skips[1][31:16] == 16'h0,
        $sformatf("SCHED_GATE_SKIPS %08h after 30000 cycles, %08h before", gate_skips[1],
                  gate_skips[0]));

  while (res_first_job[0] < 0 && cycle < 700000) wait_cycles(100);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped[2]);
  bus_read(status_addr(0, ST_SCHED_FIRST + 6), gate_skips[2]);
  bus_read(axis_addr(0, AX_IRQ_STATUS), data);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), prot);
  note($sformatf(
       "first job at cycle %0d: %0d gate skips while the resolver acquired, SCHED_SKIPPED %08h, causes %05h, AX_IRQ_STATUS %02h",
       res_first_job[0], gate_skips[2][15:0] - gate_skips[0][15:0], skipped[2], prot, data));
  check(res_first_job[0] >= 0, "no job after the resolver became valid");
  check(skipped[2] == skipped[0], $sformatf("SCHED_SKIPPED %08h after VALID, %08h before",
                                            skipped[2], skipped[0]));
  check(gate_skips[2][15:0] > gate_skips[1][15:0], "gate skips stopped before VALID");
  check(prot == 32'h0 && res_trips[0] == trips, $sformatf(
        "tripped while waiting for VALID (causes %05h)", prot));
  check(!data[AX_IRQ_SKIPPED], $sformatf("AX_IRQ_STATUS %02h: SKIPPED for gate skips", data));
  check(res_hold_gates[0] == 0 && res_invalid_jobs[0] == 0, "switched before VALID");
  wait_running(0, 40000);

  // the angle falls while the gates run, with the position-sensor cause off
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0),
            32'h0000_00ff | (32'h7 << CAUSE_DRV_FAULT0) | (32'h1 << CAUSE_CLK_MISSING)
            | (32'h1 << CAUSE_MISSED) | (32'h1 << CAUSE_GATE_CONFLICT));
  res_frame_on[0] = 1'b0;
  wait_cycles(4000);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped[0]);
  bus_read(status_addr(0, ST_SCHED_FIRST + 6), gate_skips[0]);
  sls_gate_axis = 0;
  sls_valid_falls = 0;
  sls_gates_on_invalid = 0;
  sls_gate_watch = 1'b1;
  res_open(6, 0, 1'b1);
  while (sls_valid_falls == 0 && cycle < 900000) wait_cycles(20);
  wait_cycles(4 * RES_PERIOD_FAST);
  res_open(6, 0, 1'b0);
  while (sls_compares_after < 0 && cycle < 1100000) wait_cycles(100);
  wait_cycles(2000);
  sls_gate_watch = 1'b0;
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped[1]);
  bus_read(status_addr(0, ST_SCHED_FIRST + 6), gate_skips[1]);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), prot);
  note($sformatf(
       "angle valid fell at %0d: gates all-off %0d cycles later (bound 2), valid again at %0d, first compares at %0d, %0d gate skips, causes %05h",
       sls_valid_fell, sls_gates_off_at - sls_valid_fell, sls_valid_rose, sls_compares_after,
       gate_skips[1][15:0] - gate_skips[0][15:0], prot));
  check(sls_valid_falls == 1, $sformatf("angle valid fell %0d times for one fault", sls_valid_falls));
  check(sls_gates_off_at >= 0 && sls_gates_off_at - sls_valid_fell <= 2, $sformatf(
        "gates all-off %0d cycles after angle valid fell", sls_gates_off_at - sls_valid_fell));
  check(sls_gates_on_invalid == 0, $sformatf(
        "%0d cycles with a gate on before new compares", sls_gates_on_invalid));
  check(sls_compares_after >= 0, "no compares after the angle was valid again");
  check(skipped[1] == skipped[0] && gate_skips[1][15:0] > gate_skips[0][15:0], $sformatf(
        "SCHED_SKIPPED %08h to %08h, SCHED_GATE_SKIPS %08h to %08h while the angle was invalid",
        skipped[0], skipped[1], gate_skips[0], gate_skips[1]));
  check(prot == 32'h0 && res_trips[0] == trips, $sformatf(
        "tripped while the angle was invalid (causes %05h)", prot));
  bus_read(status_addr(0, ST_PROT_FIRST + 4), data);
  // the reset cause's trip is counted at the core reset, before the first read
  check(data[15:0] == trips_before[15:0], $sformatf(
        "PROT_TRIPS %0d, %0d before the enable (no trip expected since)", data[15:0],
        trips_before[15:0]));
  check(res_pin_errors == 0, "excitation pins");
endtask

// a bench law commit with the law in use read back
task automatic sls_change_law(input int axis, input sid_law_e law);
  logic [31:0] data;
  hyst_commit_law(axis, law);
  wait_commit_bus(axis);
  bus_read(active_addr(axis, PRM_MODE), data);
  check(data[1:0] == 2'(law), $sformatf("axis %0d: active law %0d after a commit of law %0d",
                                        axis, data[1:0], law));
endtask

// law changes among PI, deadbeat and hysteresis at speed on a sensorless axis
task automatic test_sl_law_change();
  axis_setup_t setups[NUM_AXES];
  real speeds[NUM_AXES];
  sid_law_e laws[6];
  logic [31:0] skipped;
  int trips;
  foreach (setups[i]) setups[i] = sls_setup(LAW_PI, 100.0e-6, 120.0e-6);
  foreach (speeds[i]) speeds[i] = SLS_SPEED;
  laws = '{LAW_DEADBEAT, LAW_HYST_VAR, LAW_PI, LAW_HYST_VAR, LAW_DEADBEAT, LAW_PI};
  watchdog_limit = 1_500_000;
  hyst_write_set(0, hyst_default(LAW_HYST_VAR));
  sls_bring_up(4'b0001, setups, speeds, 100.0e-6, 120.0e-6);
  set_reference(0, 0.0, 0.05);
  wait_cycles(40000);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);
  trips = res_trips[0];
  sls_watch_clear();
  sls_frame_window(0, 20, SLS_FRAME_TARGET, "PI before the changes");
  foreach (laws[k]) begin
    string label;
    label = $sformatf("change %0d to law %0d", k + 1, laws[k]);
    sls_change_law(0, laws[k]);
    wait_cycles(20000);
    sls_frame_window(0, 20, SLS_FRAME_TARGET, label);
  end
  sls_check_steady(0, trips, "law changes at 458 electrical turns/s");
  check_axis_health(0, skipped);
endtask

// SL8: an OSR change and a carrier period change while running sensorless
task automatic test_sl_osr_period();
  axis_setup_t setups[NUM_AXES];
  axis_setup_t changed;
  real speeds[NUM_AXES];
  logic [31:0] data;
  int trips;
  int reseeds;
  longint start;
  foreach (setups[i]) setups[i] = sls_setup(LAW_PI, 100.0e-6, 120.0e-6);
  foreach (speeds[i]) speeds[i] = SLS_SPEED;
  setups[0].missed_limit = 12;
  watchdog_limit = 1_200_000;
  sls_bring_up(4'b0001, setups, speeds, 100.0e-6, 120.0e-6);
  set_reference(0, 0.0, 0.05);
  wait_cycles(40000);
  trips = res_trips[0];
  sls_watch_clear();
  sls_frame_window(0, 20, SLS_FRAME_TARGET, "before the changes");

  // OSR 50 to 25 with the event delay at the new group delay; the channel gains and the
  // filter share follow through a commit
  changed = setups[0];
  changed.osr = 25;
  changed.event_delay = 750;
  changed.filter_share = sinc3_share_field(changed.osr, SDM_DIVIDER, changed.period);
  reseeds = sls_reseed_jobs[0];
  sls_frame_after_reseed[0] = -1000.0;
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 0), 32'd25 | (32'd3 << 16) | (32'd16 << 24));
  bus_write(cfg_addr(0, CFG_PWM_FIRST + 1), 32'(changed.event_delay));
  sls_event_delay[0] = changed.event_delay;
  sl_event_delay[0] = changed.event_delay;
  vertex_delay[0] = changed.event_delay;
  for (int channel = 0; channel < 3; channel++) begin
    bus_write(shadow_addr(0, PRM_GAIN0 + channel), coef_word(
              CURRENT_FULL_SCALE / CURRENT_BASE / 7812.5));
  end
  bus_write(shadow_addr(0, PRM_GAIN0 + 3), coef_word(VDC_FULL_SCALE / VOLTAGE_BASE / 7812.5));
  bus_write(shadow_addr(0, PRM_VLIMIT), {16'(changed.filter_share), q15(changed.vlimit)});
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  start = cycle;
  while (sls_reseed_jobs[0] == reseeds && cycle - start < 40000) wait_cycles(100);
  note($sformatf("OSR change: %0d re-seed jobs, first job after the re-seed %.3f degrees off the rotor",
                 sls_reseed_jobs[0] - reseeds, sls_frame_after_reseed[0]));
  check(sls_reseed_jobs[0] > reseeds, "OSR change: no job with re-seed");
  check(magnitude_of(sls_frame_after_reseed[0]) <= SLS_FRAME_TARGET, $sformatf(
        "OSR change: angle error %.3f degrees at the re-seed job", sls_frame_after_reseed[0]));
  sls_frame_window(0, 40, SLS_FRAME_TARGET, "after the OSR change");
  bus_read(status_addr(0, ST_SDM_FIRST + 1), data);
  check(data[8:0] == 25, $sformatf("OSR in use %0d", data[8:0]));

  // carrier period 1000 to 1250 with Ts, the observer gain G2 and the filter share of the new
  // interval in the same set
  changed.period = 1250;
  changed.filter_share = sinc3_share_field(changed.osr, SDM_DIVIDER, changed.period);
  changed.ts = 2.0 * real'(changed.period) * CYCLE_TIME / TIME_BASE;
  reseeds = sls_reseed_jobs[0];
  sls_frame_after_reseed[0] = -1000.0;
  sl_frame_open(0, 1'b0);
  bus_write(shadow_addr(0, PRM_PERIOD), 32'(changed.period));
  bus_write(shadow_addr(0, PRM_TS), coef_word(changed.ts));
  bus_write(shadow_addr(0, PRM_VLIMIT), {16'(changed.filter_share), q15(changed.vlimit)});
  sl_write_gains(0, changed, SLS_OBS_POLE);
  sb_period[0] = changed.period;
  wait_cycles(20000);
  note($sformatf("period change: %0d re-seed jobs%s", sls_reseed_jobs[0] - reseeds,
                 sls_reseed_jobs[0] > reseeds ? $sformatf(
                 ", first job after the re-seed %.3f degrees off the rotor",
                 sls_frame_after_reseed[0]) : ""));
  if (sls_reseed_jobs[0] > reseeds) begin
    check(magnitude_of(sls_frame_after_reseed[0]) <= SLS_FRAME_TARGET, $sformatf(
          "period change: angle error %.3f degrees at the re-seed job", sls_frame_after_reseed[0]));
  end
  note($sformatf("period change: worst %.3f degrees over the %0d jobs after the commit",
                 sl_frame_worst[0], sl_frame_count[0]));
  sls_frame_window(0, 40, SLS_FRAME_TARGET, "after the period change");
  bus_read(status_addr(0, ST_PWM_FIRST + 1), data);
  check(data[15:0] == 1250, $sformatf("carrier period in use %0d", data[15:0]));
  sls_check_steady(0, trips, "OSR and period changes");
endtask

// four sensorless deadbeat axes at 200 kHz staggered a quarter period, then two sensorless
// axes, a resolver axis and its lender at the same load
task automatic test_sl_load();
  axis_setup_t setups[NUM_AXES];
  real speeds[NUM_AXES];
  logic [31:0] skipped[NUM_AXES];
  logic [31:0] total_before;
  logic [31:0] dp_before;
  int trips[NUM_AXES];
  foreach (setups[i]) begin
    setups[i] = sls_setup(LAW_DEADBEAT, DB_LD, DB_LQ);
    setups[i].phase = 500 * i;
  end
  foreach (speeds[i]) speeds[i] = SLS_SPEED;
  watchdog_limit = 1_500_000;
  latency_checked = 1'b1;
  sls_bring_up(4'b1111, setups, speeds, DB_LD, DB_LQ);
  for (int axis = 0; axis < NUM_AXES; axis++) set_reference(axis, 0.0, 0.04 * real'(axis + 1));
  wait_cycles(8000);
  sls_watch_clear();
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_read(status_addr(axis, ST_SCHED_FIRST + 2), skipped[axis]);
    trips[axis] = res_trips[axis];
  end
  measure_open(total_before, dp_before);
  wait_cycles(80000);
  measure_close(4'b1111, 1'b1, total_before, dp_before, "four sensorless deadbeat axes");
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    check_axis_health(axis, skipped[axis]);
    sls_check_steady(axis, trips[axis], "four sensorless deadbeat axes");
  end

  // axis 3 lends resolver 6 to axis 2; both leave the sensorless source while disabled
  for (int axis = 2; axis < NUM_AXES; axis++) begin
    sls_watch[axis] = 1'b0;
    bus_write(axis_addr(axis, AX_CTRL), sl_ctrl(1'b0));
    bus_write(axis_addr(axis, AX_CTRL), 32'h0);
  end
  res_model_on(6, 2, 1, 0.0, 150);
  res_axis_angle(2, 6, 0.0);
  res_event_delay[2] = setups[2].event_delay;
  res_resolvers_on(4'b1000, 2'b01, RES_PERIOD_FAST, RES_OSR_FAST);
  res_wait_valid(8'h40, 300000, "load");
  bus_write(axis_addr(2, AX_CTRL), res_ctrl(6, 1'b0));
  bus_write(axis_addr(2, AX_CTRL), res_ctrl(6, 1'b1));
  wait_cycles(16);
  bus_write(axis_addr(2, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_running(2, 60000);
  set_reference(2, 0.0, 0.12);
  wait_cycles(8000);
  sls_watch_clear();
  for (int axis = 0; axis < 3; axis++) begin
    bus_read(status_addr(axis, ST_SCHED_FIRST + 2), skipped[axis]);
    trips[axis] = res_trips[axis];
  end
  measure_open(total_before, dp_before);
  wait_cycles(80000);
  measure_close(4'b0111, 1'b1, total_before, dp_before,
                "two sensorless deadbeat axes, a resolver axis and its lender");
  for (int axis = 0; axis < 3; axis++) check_axis_health(axis, skipped[axis]);
  for (int axis = 0; axis < 2; axis++) sls_check_steady(axis, trips[axis], "with a resolver axis");
  check(res_pin_errors == 0, "excitation pins");
endtask

// the observer's angle to the angle unit: from obs.valid to the cycle in which SL_OBS_ANGLE
// (cfg.sl_status) shows the slot's update, alone and with four resolver marks coincident
task automatic test_sl_budget();
  axis_setup_t setups[NUM_AXES];
  real speeds[NUM_AXES];
  int deltas[6];
  longint restart_at;
  longint first_entry;
  int lag;
  foreach (setups[i]) setups[i] = sls_setup(LAW_PI, 100.0e-6, 120.0e-6);
  foreach (speeds[i]) speeds[i] = 0.0;
  speeds[0] = SLS_SPEED;
  deltas = '{0, 1, 2, 6, 40, 150};
  watchdog_limit = 1_600_000;
  sls_bring_up(4'b0001, setups, speeds, 100.0e-6, 120.0e-6);
  set_reference(0, 0.0, 0.05);
  sls_budget_clear();
  sls_budget_on = 1'b1;
  wait_cycles(60000);
  sls_budget_on = 1'b0;
  note($sformatf(
       "alone: %0d entries, job issue to obs.valid worst %0d cycles, %0d age errors, %0d replaced, %0d ambiguous, %0d held after the next sample event, least margin to it %0d cycles",
       sls_entries, sls_issue_to_entry, sls_age_errors, sls_replaced, sls_hold_ambiguous,
       sls_hold_after_event, sls_hold_margin));
  sls_budget_report(0, 0, 1'b1, SLS_LONE_SERVICE, SLS_LONE_HOLD, 20, "observer entries alone");
  check(sls_hold_after_event == 0 && sls_hold_missing == 0, $sformatf(
        "alone: %0d angles held after the next sample event, %0d never shown",
        sls_hold_after_event, sls_hold_missing));

  // four resolvers on lenders 2 and 3 with one set, so that their marks coincide
  for (int r = 4; r < 8; r++) begin
    res_phase[r] = 150;
    res_model_on(r, r - 4, 1, 0.0, 150);
  end
  res_resolvers_on(4'b1100, 2'b11, RES_PERIOD_FAST, RES_OSR_FAST);
  res_wait_valid(8'hf0, 300000, "budget");

  // The marks come every 10000 cycles, five sample intervals, so the entry keeps its place
  // against them. The place is set by a carrier restart timed from the first.
  wait_cycles(100);
  restart_at = cycle;
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_RESTART);
  first_entry = -1;
  while (first_entry < 0 && cycle - restart_at < 20000) begin
    @(negedge clk);
    if (u_dut.obs.valid === 1'b1 && u_dut.obs.axis == 0 && cycle - restart_at > 2000)
      first_entry = cycle;
  end
  check(first_entry >= 0, "no observer entry after a carrier restart");

  // The place of the entries is taken from one 20000 cycles after the restart, once the jobs
  // keep their steady timing; the first entry after a restart can lie elsewhere.
  wait_cycles(20000);
  lag = int'((sls_last_entry[0] - restart_at) % 2000);
  note($sformatf("first entry after the restart %0d cycles modulo the sample interval",
                 int'((first_entry - restart_at) % 2000)));
  note($sformatf("restart to entry: %0d cycles modulo the sample interval; last four marks at %0d",
                 lag, sls_quad_at));
  sls_budget_clear();
  foreach (deltas[k]) begin
    longint at;
    at = sls_quad_at + 40000 + longint'(deltas[k]) - longint'(lag);
    while (at - 2000 > cycle + 200) at -= 2000;
    while (at < cycle + 200) at += 2000;
    wait_cycles(int'(at - cycle));
    bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_RESTART);
    wait_cycles(6000);
    sls_budget_on = 1'b1;
    wait_cycles(50000);
    sls_budget_on = 1'b0;
  end
  begin
    string places;
    places = "";
    foreach (sls_rec_delta[i]) begin
      if (sls_rec_delta[i] >= -10 && sls_rec_delta[i] < 400)
        places = {places, $sformatf(" %0d/%0d/%0d", sls_rec_delta[i], sls_rec_service[i],
                                    sls_rec_hold[i])};
    end
    note($sformatf("entries near four marks (arrival after them/update/hold, cycles):%s", places));
  end
  note($sformatf(
       "with resolvers: %0d entries, %0d age errors, %0d replaced, %0d ambiguous, %0d held after the next sample event, least margin %0d cycles",
       sls_entries, sls_age_errors, sls_replaced, sls_hold_ambiguous, sls_hold_after_event,
       sls_hold_margin));
  sls_budget_report(0, 1, 1'b0, SLS_COINCIDENT_SERVICE, SLS_COINCIDENT_HOLD, 5,
                    "entries arriving with four resolver samples");
  sls_budget_report(0, 399, 1'b0, SLS_COINCIDENT_SERVICE, SLS_COINCIDENT_HOLD, 10,
                    "entries arriving while resolver samples wait");
  sls_budget_report(0, 0, 1'b1, SLS_LONE_SERVICE, SLS_LONE_HOLD, 20,
                    "entries alone beside running resolvers");
  check(sls_hold_after_event == 0 && sls_hold_missing == 0, $sformatf(
        "%0d angles held after the next sample event, %0d never shown", sls_hold_after_event,
        sls_hold_missing));
  res_check_no_faults(8'hf0, "budget");
endtask

// park with a sensorless axis: the resolver domain off once the slot is cleared, the mode off,
// the counters the bench's; a trip in park; the restart in FORCED after park and after a re-arm
task automatic test_sl_park();
  axis_setup_t setups[NUM_AXES];
  real speeds[NUM_AXES];
  logic [31:0] data;
  logic [31:0] counts_before[PM_COUNT_WORDS];
  logic [31:0] counts_after[PM_COUNT_WORDS];
  logic [31:0] trips_before;
  longint pin_cycle;
  longint start;
  bit aligning_seen;
  foreach (setups[i]) setups[i] = sls_setup(LAW_PI, 100.0e-6, 120.0e-6);
  foreach (speeds[i]) speeds[i] = SLS_SPEED;
  watchdog_limit = 1_200_000;
  sls_bring_up(4'b0001, setups, speeds, 100.0e-6, 120.0e-6);
  set_reference(0, 0.0, 0.05);
  wait_cycles(20000);
  bus_read(REG_GLB_STATUS, data);
  check(data[16] && data[6] && data[12], $sformatf(
        "GLB_STATUS %08h with a sensorless axis running and no resolver on: EN_RES, EN_FILTER0 and EN_MOD0 expected",
        data));
  for (int i = 0; i < PM_COUNT_WORDS; i++) begin
    bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * i), counts_before[i]);
    check(jsb_en_read_seen[i] && counts_before[i] == 32'(jsb_en_read[i]), $sformatf(
          "PM_COUNT[%0d] %0d, bench counted %0d", i, counts_before[i], jsb_en_read[i]));
  end
  bus_read(status_addr(0, ST_PROT_FIRST + 4), trips_before);
  bus_write(axis_addr(0, AX_IRQ_STATUS), 32'hff);
  sls_watch_clear();

  // park
  bus_write(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK);
  wait_cycles(400);
  bus_read(REG_GLB_STATUS, data);
  note($sformatf("GLB_STATUS %08h in park", data));
  check(data[0] && data[3:2] == 2, $sformatf("GLB_STATUS %08h after a park request", data));
  check(data[5:4] == 2'b00 && data[10:6] == 5'b0 && data[16:12] == 5'b0, $sformatf(
        "a domain on in park with a sensorless axis and no resolver: GLB_STATUS %08h", data));
  bus_read(sl_addr(0, SL_CFG_WORDS + SL_ST_STATE), data);
  check(data[1:0] == SL_OFF && !data[SL_STATE_SLOT_VALID] && !data[SL_STATE_ALIGNING], $sformatf(
        "SL_STATE %08h in park", data));
  check(u_dut.res.obs_valid[0] !== 1'b1 && u_dut.res.obs_run[0] !== 1'b1, $sformatf(
        "observer slot 0 VALID %b run %b in park", u_dut.res.obs_valid[0], u_dut.res.obs_run[0]));
  bus_read(axis_addr(0, AX_IRQ_STATUS), data);
  check(data[AX_IRQ_SL_MODE] && !data[AX_IRQ_SL_LOST], $sformatf(
        "AX_IRQ_STATUS %02h after the park turned the mode off", data));
  check(sls_mode_changes[0] == 1 && sls_mode_events[0] == 1, $sformatf(
        "park: %0d mode changes, %0d SL_MODE events", sls_mode_changes[0], sls_mode_events[0]));
  check(gate[5:0] == 6'b0, "gates on while parked");

  // the counters in park: only the total moves
  for (int i = 0; i < PM_COUNT_WORDS; i++) begin
    bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * i), counts_before[i]);
    check(jsb_en_read_seen[i] && counts_before[i] == 32'(jsb_en_read[i]), $sformatf(
          "PM_COUNT[%0d] %0d in park, bench counted %0d", i, counts_before[i], jsb_en_read[i]));
  end
  wait_cycles(20000);
  for (int i = 0; i < PM_COUNT_WORDS; i++) begin
    bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * i), counts_after[i]);
    check(jsb_en_read_seen[i] && counts_after[i] == 32'(jsb_en_read[i]), $sformatf(
          "PM_COUNT[%0d] %0d in park, bench counted %0d", i, counts_after[i], jsb_en_read[i]));
    if (i != PM_COUNT_TOTAL) begin
      check(counts_after[i] == counts_before[i], $sformatf("PM_COUNT[%0d] moved by %0d in park", i,
                                                          counts_after[i] - counts_before[i]));
    end
  end
  note($sformatf("in park: %0d cycles, resolver domain %0d", counts_after[0] - counts_before[0],
                 counts_after[PM_COUNT_RES] - counts_before[PM_COUNT_RES]));

  // a driver fault in park trips the axis there
  fault_pin(0, 0, 1'b1, pin_cycle);
  wait_cycles(100);
  check(u_dut.trip.tripped[0] === 1'b1, "no trip from a driver fault in park");
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data[CAUSE_DRV_FAULT0], $sformatf("causes %05h after a driver fault in park", data));
  fault_pin(0, 0, 1'b0, pin_cycle);

  // leave park: the mode restarts in FORCED with alignment, the gates stay off while tripped
  bus_write(REG_GLB_CTRL, 32'h0);
  start = cycle;
  aligning_seen = 1'b0;
  while (sls_mode(0) !== SL_FORCED && cycle - start < 2000) @(negedge clk);
  aligning_seen = u_dut.cfg.sl_status[0][SL_ST_STATE][SL_STATE_ALIGNING] === 1'b1;
  note($sformatf("after park: FORCED %0d cycles after the park request was cleared, aligning %0b",
                 cycle - start, aligning_seen));
  check(sls_mode(0) === SL_FORCED && aligning_seen, $sformatf(
        "after park: mode %0d, aligning %0b", sls_mode(0), aligning_seen));
  wait_cycles(2000);
  bus_read(REG_GLB_STATUS, data);
  check(!data[0] && data[16], $sformatf("GLB_STATUS %08h after park with the axis sensorless", data));
  check(gate[5:0] == 6'b0, "gates on after park with the trip latched");

  // a re-arm restarts the axis in FORCED with alignment
  sls_watch_clear();
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  @(negedge clk);
  check(sls_mode(0) === SL_FORCED, $sformatf("mode %0d after the re-arm", sls_mode(0)));
  start = cycle;
  aligning_seen = 1'b0;
  while (cycle - start < 100) begin
    if (u_dut.cfg.sl_status[0][SL_ST_STATE][SL_STATE_ALIGNING] === 1'b1) aligning_seen = 1'b1;
    @(negedge clk);
  end
  check(aligning_seen, "no alignment after the re-arm");
  sls_sync_rotor(0, 40000);
  sls_wait_mode(0, SL_OBSERVER, 300000, "after park and re-arm");
  wait_running(0, 20000);
  bus_read(status_addr(0, ST_PROT_FIRST + 4), data);
  check(data[15:0] == trips_before[15:0] + 16'd1, $sformatf(
        "%0d trips from the park to the restart, one expected", data[15:0] - trips_before[15:0]));
  check(sls_lost_events[0] == 0 && sls_mode_events[0] == sls_mode_changes[0], $sformatf(
        "after the re-arm: %0d losses, %0d mode events for %0d changes", sls_lost_events[0],
        sls_mode_events[0], sls_mode_changes[0]));
  sls_wait_offset(0, 40000, "after park");
  wait_cycles(40000);
  sls_frame_window(0, 20, SLS_FRAME_TARGET, "after park");

  // a start time-out after a re-arm: HANDOVER above the rotor's speed and the forced target
  // above HANDOVER; then a disable in LOST
  bus_write(sl_addr(0, SL_CFG_TIMEOUT), 32'd6);
  bus_write(sl_addr(0, SL_CFG_HANDOVER), sl_speed_word(4.0 * SLS_SPEED * real'(SLS_POLE_PAIRS)));
  bus_write(sl_addr(0, SL_CFG_TARGET), sl_speed_word(5.0 * SLS_SPEED * real'(SLS_POLE_PAIRS)));
  bus_read(status_addr(0, ST_PROT_FIRST + 4), trips_before);
  bus_read(status_addr(0, ST_SCHED_FIRST + 6), counts_before[0]);
  bus_write(axis_addr(0, AX_IRQ_STATUS), 32'hff);
  sls_watch_clear();
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  sls_wait_mode(0, SL_LOST, 80000, "start time-out");
  wait_cycles(20000);
  bus_read(sl_addr(0, SL_CFG_WORDS + SL_ST_STATE), data);
  check(data[1:0] == SL_LOST && data[SL_STATE_LOST_CAUSE_LSB+:2] == SL_LOST_TIMEOUT, $sformatf(
        "SL_STATE %08h after the start time-out", data));
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data[CAUSE_ENCODER] && u_dut.trip.tripped[0] === 1'b1, $sformatf(
        "causes %05h after the start time-out", data));
  bus_read(axis_addr(0, AX_IRQ_STATUS), data);
  check(data[AX_IRQ_SL_LOST] && data[AX_IRQ_SL_MODE], $sformatf(
        "AX_IRQ_STATUS %02h after the start time-out", data));
  bus_read(status_addr(0, ST_SCHED_FIRST + 6), counts_after[0]);
  bus_read(status_addr(0, ST_PROT_FIRST + 4), data);
  note($sformatf("start time-out: %0d loss events, %0d trips, %0d gate skips in LOST",
                 sls_lost_events[0], data[15:0] - trips_before[15:0],
                 counts_after[0][15:0] - counts_before[0][15:0]));
  check(sls_lost_events[0] == 1 && data[15:0] == trips_before[15:0] + 16'd1, $sformatf(
        "start time-out: %0d loss events, %0d trips", sls_lost_events[0],
        data[15:0] - trips_before[15:0]));
  check(counts_after[0][15:0] != counts_before[0][15:0], "no gate skip while LOST");
  bus_write(axis_addr(0, AX_CTRL), sl_ctrl(1'b0));
  wait_cycles(8);
  check(sls_mode(0) === SL_OFF, $sformatf("mode %0d after a disable in LOST", sls_mode(0)));
  check(sls_mode_events[0] == sls_mode_changes[0], $sformatf(
        "%0d mode events for %0d changes", sls_mode_events[0], sls_mode_changes[0]));
endtask

// every refusal of the sensorless registers, and the map of the new words
task automatic sls_expect_read(input logic [PADDR_W-1:0] addr, input logic [31:0] expected,
                               input string label);
  logic [31:0] data;
  logic slverr;
  bus_read_raw(addr, data, slverr);
  check(!slverr && data == expected, $sformatf("%s: 0x%04h reads %08h (PSLVERR %0b), %08h expected",
                                               label, addr, data, slverr, expected));
endtask

// An unmapped or unaligned address answers PSLVERR to reads as well, so the word is compared
// through its aligned address when that one is mapped.
task automatic sls_expect_unmapped(input logic [PADDR_W-1:0] addr, input string label);
  logic [PADDR_W-1:0] aligned;
  logic [31:0] data;
  logic [31:0] earlier;
  logic [31:0] later;
  logic [31:0] unused;
  logic slverr;
  logic aligned_error;
  aligned = addr & ~PADDR_W'(3);
  bus_read_raw(addr, data, slverr);
  check(slverr && data == 32'h0, $sformatf("%s: read of 0x%04h: PSLVERR %0b, %08h", label, addr,
                                           slverr, data));
  bus_read_raw(aligned, earlier, aligned_error);
  bus_transfer(1'b1, addr, ~earlier, 4'hf, unused, slverr);
  check(slverr, $sformatf("%s: write %08h to 0x%04h taken", label, ~earlier, addr));
  bus_read_raw(addr, data, slverr);
  check(slverr && data == 32'h0, $sformatf("%s: read of 0x%04h after the write: PSLVERR %0b, %08h",
                                           label, addr, slverr, data));
  if (aligned != addr) begin
    bus_read_raw(aligned, later, slverr);
    check(slverr == aligned_error && later == earlier, $sformatf(
          "%s: 0x%04h reads %08h (PSLVERR %0b) after the write, %08h (PSLVERR %0b) before", label,
          aligned, later, slverr, earlier, aligned_error));
  end
endtask

task automatic test_sl_refusals();
  logic [31:0] data;
  logic [31:0] unused;
  logic slverr;
  sid_prm_mode_t mode;
  watchdog_limit = 400_000;

  // SENSORLESS against ENABLE
  res_expect_taken(axis_addr(0, AX_CTRL), sl_ctrl(1'b0), "SENSORLESS on a disabled axis");
  res_expect_taken(axis_addr(0, AX_CTRL), sl_ctrl(1'b1), "ENABLE with SENSORLESS kept");
  res_expect_refused(axis_addr(0, AX_CTRL), sl_ctrl(1'b1) & ~(32'h1 << AX_CTRL_SENSORLESS), 4'hf,
                     "SENSORLESS cleared while enabled");
  res_expect_refused(axis_addr(0, AX_CTRL), sl_ctrl(1'b0) & ~(32'h1 << AX_CTRL_SENSORLESS), 4'hf,
                     "SENSORLESS cleared by the write that clears ENABLE");
  res_expect_refused(axis_addr(0, AX_CTRL), 32'h0, 4'b0100, "byte 2 cleared while enabled");
  // byte 2 unstrobed: bits 23:16 keep their values and are checked with them
  bus_transfer(1'b1, axis_addr(0, AX_CTRL), 32'h0000_00f0, 4'b0001, unused, slverr);
  bus_read(axis_addr(0, AX_CTRL), data);
  check(!slverr && data == sl_ctrl(1'b0), $sformatf(
        "byte 0 write disabling a sensorless axis: PSLVERR %0b, AX_CTRL %08h", slverr, data));
  res_expect_taken(axis_addr(1, AX_CTRL), sl_ctrl(1'b1), "ENABLE and SENSORLESS set together");
  res_expect_taken(axis_addr(1, AX_CTRL), sl_ctrl(1'b0), "axis 1 disabled");
  res_expect_taken(axis_addr(1, AX_CTRL), 32'h0, "SENSORLESS cleared on a disabled axis");

  // SENSORLESS against the resolver source and lending: axis 3 lends resolver 6
  res_model_on(6, 0, 1, 0.0, 150);
  res_lend(3, 2'b01);
  res_expect_refused(axis_addr(0, AX_CTRL), res_ctrl(6, 1'b0) | (32'h1 << AX_CTRL_SENSORLESS),
                     4'hf, "SENSORLESS with RES_SOURCE");
  res_expect_refused(axis_addr(0, AX_CTRL), res_ctrl(6, 1'b0), 4'b0010,
                     "RES_SOURCE set by byte 1 on a sensorless axis");
  res_expect_taken(axis_addr(1, AX_CTRL), res_ctrl(6, 1'b0), "axis 1 on resolver 6");
  res_expect_refused(axis_addr(1, AX_CTRL), 32'h1 << AX_CTRL_SENSORLESS, 4'b0100,
                     "SENSORLESS set by byte 2 on a resolver axis");
  res_expect_taken(axis_addr(1, AX_CTRL), 32'h0, "axis 1 leaves resolver 6");
  res_expect_refused(axis_addr(2, AX_CTRL),
                     (32'h1 << AX_CTRL_LEND) | (32'h1 << AX_CTRL_SENSORLESS), 4'hf,
                     "SENSORLESS with LEND");
  res_expect_refused(axis_addr(3, AX_CTRL), 32'h1 << AX_CTRL_SENSORLESS, 4'b0100,
                     "SENSORLESS set by byte 2 on a lender");
  res_expect_refused(axis_addr(0, AX_CTRL), 32'h1 << AX_CTRL_LEND, 4'b0010,
                     "LEND set by byte 1 on a sensorless axis");

  // SENSORLESS with asynchronous sampling: taken on an active asynchronous set, with a pending
  // commit of one, and the commit of one on a sensorless axis
  mode = '0;
  mode.async_enable = 1'b1;
  bus_write(shadow_addr(2, PRM_MODE), 32'(mode));
  res_expect_taken(axis_addr(2, AX_CMD), 32'h1 << AX_CMD_COMMIT, "async set on axis 2");
  wait_commit_bus(2);
  bus_read(active_addr(2, PRM_MODE), data);
  check(data == 32'(mode), $sformatf("axis 2 active PRM_MODE %08h after its commit", data));
  res_expect_taken(axis_addr(2, AX_CTRL), sl_ctrl(1'b0), "SENSORLESS with async_enable active");
  sls_expect_read(axis_addr(2, AX_CTRL), sl_ctrl(1'b0), "SENSORLESS with async_enable active");
  res_expect_taken(axis_addr(2, AX_CTRL), 32'h0, "SENSORLESS cleared on axis 2");
  bus_write(shadow_addr(2, PRM_MODE), 32'h0);
  res_expect_taken(axis_addr(2, AX_CMD), 32'h1 << AX_CMD_COMMIT, "synchronous set on axis 2");
  wait_commit_bus(2);
  bus_write(shadow_addr(2, PRM_MODE), 32'(mode));
  res_expect_taken(axis_addr(2, AX_CMD), 32'h1 << AX_CMD_COMMIT, "async commit on axis 2");
  res_expect_taken(axis_addr(2, AX_CTRL), sl_ctrl(1'b0), "SENSORLESS with an async commit pending");
  bus_read(axis_addr(2, AX_CMD), data);
  check(data[AX_CMD_COMMIT], "the async commit of axis 2 was applied before SENSORLESS was written");
  wait_commit_bus(2);
  sls_expect_read(axis_addr(2, AX_CTRL), sl_ctrl(1'b0), "SENSORLESS with an async commit pending");
  sls_expect_read(active_addr(2, PRM_MODE), 32'(mode), "async set applied on a sensorless axis");
  bus_write(shadow_addr(2, PRM_MODE), 32'h0);
  res_expect_taken(axis_addr(2, AX_CMD), 32'h1 << AX_CMD_COMMIT,
                   "synchronous commit on a sensorless axis");
  wait_commit_bus(2);
  bus_write(shadow_addr(2, PRM_MODE), 32'(mode));
  bus_transfer(1'b1, axis_addr(2, AX_CMD), 32'h1 << AX_CMD_COMMIT, 4'hf, unused, slverr);
  bus_read(axis_addr(2, AX_CMD), data);
  note($sformatf("commit of an async set on a sensorless axis: PSLVERR %0b, AX_CMD %08h", slverr,
                 data));
  check(!slverr, "commit of an async set on a sensorless axis refused");
  wait_commit_bus(2);
  sls_expect_read(active_addr(2, PRM_MODE), 32'(mode), "async commit on a sensorless axis");
  sls_expect_read(axis_addr(2, AX_CTRL), sl_ctrl(1'b0), "AX_CTRL after the async commit");
  bus_write(shadow_addr(2, PRM_MODE), 32'h0);
  res_expect_taken(axis_addr(2, AX_CMD), 32'h1 << AX_CMD_COMMIT, "synchronous set on axis 2 again");
  wait_commit_bus(2);

  // HANDOVER and LOW: refused whenever HANDOVER is not 0 and LOW >= HANDOVER
  res_expect_taken(sl_addr(0, SL_CFG_HANDOVER), 32'd100, "HANDOVER 100, LOW 0");
  res_expect_refused(sl_addr(0, SL_CFG_LOW), 32'd100, 4'hf, "LOW equal to HANDOVER");
  res_expect_taken(sl_addr(0, SL_CFG_LOW), 32'd99, "LOW 99 below HANDOVER");
  res_expect_refused(sl_addr(0, SL_CFG_HANDOVER), 32'd99, 4'hf, "HANDOVER equal to LOW");
  res_expect_refused(sl_addr(0, SL_CFG_HANDOVER), 32'd50, 4'hf, "HANDOVER below LOW");
  res_expect_taken(sl_addr(0, SL_CFG_HANDOVER), 32'd0, "HANDOVER 0 with LOW 99");
  res_expect_taken(sl_addr(0, SL_CFG_LOW), 32'd500, "LOW 500 with HANDOVER 0");
  res_expect_refused(sl_addr(0, SL_CFG_HANDOVER), 32'd400, 4'hf, "HANDOVER 400 below LOW 500");
  res_expect_taken(sl_addr(0, SL_CFG_HANDOVER), 32'h258, "HANDOVER 600 above LOW 500");
  res_expect_refused(sl_addr(0, SL_CFG_HANDOVER), 32'h0000_0100, 4'b0010,
                     "HANDOVER byte 1 to 0x158, below LOW");
  res_expect_refused(sl_addr(0, SL_CFG_LOW), 32'h0000_0300, 4'b0010,
                     "LOW byte 1 to 0x3F4, above HANDOVER");
  res_expect_taken(sl_addr(0, SL_CFG_LOW), 32'h0000_0000, "LOW cleared");
  sls_expect_read(sl_addr(0, SL_CFG_LOW), 32'h0, "LOW after a full write of 0");
  sls_expect_read(sl_addr(0, SL_CFG_HANDOVER), 32'h258, "HANDOVER after the refusals");

  // the words of the block: masks, the reserved word, the read-only status words
  for (int word = 0; word < SL_CFG_WORDS; word++) begin
    if (word == SL_CFG_HANDOVER || word == SL_CFG_LOW) continue;
    bus_transfer(1'b1, sl_addr(1, word), 32'hffff_ffff, 4'hf, unused, slverr);
    bus_read(sl_addr(1, word), data);
    check(!slverr && data == sl_cfg_mask(word), $sformatf(
          "SL word %0d: all ones written (PSLVERR %0b), reads %08h, mask %08h", word, slverr, data,
          sl_cfg_mask(word)));
  end
  for (int word = SL_CFG_WORDS; word < SL_CFG_WORDS + SL_STATUS_WORDS; word++) begin
    res_expect_refused(sl_addr(1, word), 32'h1234_5678, 4'hf, $sformatf("SL status word %0d",
                                                                            word));
  end
  bus_read(sl_addr(1, SL_CFG_WORDS + SL_ST_STATE), data);
  check(data[3:0] == 4'h0, $sformatf("SL_STATE %08h of a disabled axis", data));
  sls_expect_unmapped(axis_addr(0, AX_SL_BASE + 10'h002), "unaligned SL address");

  // observer slot blocks: words 0 to 6 with the resolver masks, 7 and 15 read zero, 8 to 14
  // read-only, nothing from 0xB00 up
  for (int slot = 0; slot < NUM_OBS; slot++) begin
    for (int word = 0; word < 7; word++) begin
      bus_transfer(1'b1, obs_addr(slot, word), 32'hffff_ffff, 4'hf, unused, slverr);
      bus_read(obs_addr(slot, word), data);
      check(!slverr && data == res_cfg_mask(word), $sformatf(
            "observer slot %0d word %0d: all ones written (PSLVERR %0b), reads %08h, mask %08h",
            slot, word, slverr, data, res_cfg_mask(word)));
    end
    sls_expect_read(obs_addr(slot, 7), 32'h0, $sformatf("observer slot %0d word 7", slot));
    sls_expect_read(obs_addr(slot, 15), 32'h0, $sformatf("observer slot %0d word 15", slot));
    for (int word = 8; word < 15; word++) begin
      res_expect_refused(obs_addr(slot, word), 32'h1234_5678, 4'hf, $sformatf(
                         "observer slot %0d status word %0d", slot, word));
    end
  end
  sls_expect_unmapped(14'h0b00, "0xB00");
  sls_expect_unmapped(14'h0ffc, "0xFFC");
  sls_expect_unmapped(14'h0a02, "unaligned observer address");

  // coefficient words 16 and 17, the gains in both sets, the gate-skip word
  bus_read_raw(axis_addr(0, AX_COEF_BASE + 10'(4 * COEF_OBS_SALIENCY)), data, slverr);
  check(!slverr, "COEF_OBS_SALIENCY read refused");
  bus_read_raw(axis_addr(0, AX_COEF_BASE + 10'(4 * COEF_OBS_WTS)), data, slverr);
  check(!slverr, "COEF_OBS_WTS read refused");
  res_expect_refused(axis_addr(0, AX_COEF_BASE + 10'(4 * COEF_OBS_WTS)), 32'h1, 4'hf,
                     "COEF_OBS_WTS");
  sls_expect_unmapped(axis_addr(0, AX_COEF_BASE + 10'(4 * 18)), "COEF word 18");
  for (int word = PRM_OBS_G1; word <= PRM_OBS_G2; word++) begin
    bus_transfer(1'b1, shadow_addr(1, word), 32'hffff_ffff, 4'hf, unused, slverr);
    bus_read(shadow_addr(1, word), data);
    check(!slverr && data == 32'h3F03_FFFF, $sformatf(
          "PRM_SHADOW[%0d]: all ones written (PSLVERR %0b), reads %08h", word, slverr, data));
    res_expect_refused(active_addr(1, word), 32'h1, 4'hf, $sformatf("PRM_ACTIVE[%0d]", word));
  end
  res_expect_refused(status_addr(0, ST_SCHED_FIRST + 6), 32'h1, 4'hf, "SCHED_GATE_SKIPS");
  bus_read(status_addr(0, ST_SCHED_FIRST + 6), data);
  check(data[31:16] == 16'h0, $sformatf("SCHED_GATE_SKIPS %08h", data));
  bus_read(status_addr(0, ST_SCHED_FIRST + 7), data);
  check(data == 32'h0, $sformatf("SCHED word 39 %08h", data));

  // the interrupt bits of the modes
  res_expect_taken(axis_addr(0, AX_IRQ_ENABLE), 32'hff, "AX_IRQ_ENABLE");
  sls_expect_read(axis_addr(0, AX_IRQ_ENABLE), 32'hff, "AX_IRQ_ENABLE with the mode bits");
  check(res_pin_errors == 0, "excitation pins");
endtask

// each reset alone in mid-run on a sensorless axis, and an access in the first cycle after it
task automatic test_sl_resets();
  axis_setup_t setups[NUM_AXES];
  real speeds[NUM_AXES];
  logic [31:0] data;
  logic [31:0] words[SL_CFG_WORDS];
  logic [31:0] slot_words[7];
  logic [31:0] gains[2];
  logic slverr;
  foreach (setups[i]) setups[i] = sls_setup(LAW_PI, 100.0e-6, 120.0e-6);
  foreach (speeds[i]) speeds[i] = SLS_SPEED;
  watchdog_limit = 1_500_000;
  jsb_start();
  sls_bring_up(4'b0001, setups, speeds, 100.0e-6, 120.0e-6);
  set_reference(0, 0.0, 0.05);
  wait_cycles(20000);
  for (int word = 0; word < SL_CFG_WORDS; word++) bus_read(sl_addr(0, word), words[word]);
  for (int word = 0; word < 7; word++) bus_read(obs_addr(0, word), slot_words[word]);
  bus_read(active_addr(0, PRM_OBS_G1), gains[0]);
  bus_read(active_addr(0, PRM_OBS_G2), gains[1]);

  // core reset with reads of SL_STATE going on, and a read of it in the first cycle after
  res_reader_start(sl_addr(0, SL_CFG_WORDS + SL_ST_STATE));
  wait_cycles(1000);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (6) @(posedge clk);
  rst_n <= 1'b1;
  res_reader_busy = 1'b0;
  wait_cycles(1);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  bus_read_raw(sl_addr(0, SL_CFG_WORDS + SL_ST_STATE), data, slverr);
  check(!slverr && data == 32'h0, $sformatf(
        "SL_STATE %08h (PSLVERR %0b) in the first cycle after a core reset", data, slverr));
  for (int word = 0; word < SL_STATUS_WORDS; word++) begin
    bus_read(sl_addr(0, SL_CFG_WORDS + word), data);
    check(data == 32'h0, $sformatf("SL status word %0d %08h after a core reset", word, data));
  end
  for (int word = 0; word < SL_CFG_WORDS; word++) begin
    bus_read(sl_addr(0, word), data);
    check(data == words[word], $sformatf("SL word %0d %08h after a core reset, %08h before", word,
                                         data, words[word]));
  end
  for (int word = 0; word < 7; word++) begin
    bus_read(obs_addr(0, word), data);
    check(data == slot_words[word], $sformatf(
          "observer slot word %0d %08h after a core reset, %08h before", word, data,
          slot_words[word]));
  end
  for (int word = 8; word < 13; word++) begin
    bus_read(obs_addr(0, word), data);
    check(data == 32'h0, $sformatf("observer slot status word %0d %08h after a core reset", word,
                                   data));
  end
  bus_read(active_addr(0, PRM_OBS_G1), data);
  check(data == gains[0], $sformatf("G1 %08h after a core reset, %08h before", data, gains[0]));
  bus_read(active_addr(0, PRM_OBS_G2), data);
  check(data == gains[1], $sformatf("G2 %08h after a core reset, %08h before", data, gains[1]));
  bus_read(axis_addr(0, AX_CTRL), data);
  check(data == sl_ctrl(1'b0), $sformatf("AX_CTRL %08h after a core reset", data));
  check(sls_mode(0) === SL_OFF && u_dut.res.obs_valid[0] !== 1'b1, $sformatf(
        "mode %0d, slot VALID %b after a core reset", sls_mode(0), u_dut.res.obs_valid[0]));

  // a third core reset, and the enable written in the first cycle after it
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  bus_write_raw(axis_addr(0, AX_CTRL), sl_ctrl(1'b1), slverr);
  check(!slverr, "ENABLE written in the first cycle after a core reset refused");
  bus_read(axis_addr(0, AX_CTRL), data);
  check(data == sl_ctrl(1'b1), $sformatf("AX_CTRL %08h after the first-cycle write", data));
  sls_watch_clear();
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(4);
  bus_read(sl_addr(0, SL_CFG_WORDS + SL_ST_STATE), data);
  check(data[1:0] == SL_FORCED, $sformatf("SL_STATE %08h after the enable and re-arm", data));
  sls_sync_rotor(0, 40000);
  sls_wait_mode(0, SL_OBSERVER, 300000, "after the core resets");
  wait_running(0, 20000);

  // No settling time after a reset is specified, so the angle is held to its limit only once
  // the handover's offset has been stepped out and the loop has had the settling time of the
  // first start.
  sls_wait_offset(0, 40000, "after the core resets");
  wait_cycles(40000);
  sls_frame_window(0, 20, SLS_FRAME_TARGET, "after the core resets");

  // host reset with reads going on: every sensorless word to its reset value
  res_reader_start(sl_addr(0, SL_CFG_TARGET));
  wait_cycles(500);
  @(posedge clk);
  presetn <= 1'b0;
  repeat (6) @(posedge clk);
  presetn <= 1'b1;
  res_reader_busy = 1'b0;
  bus_read_raw(sl_addr(0, SL_CFG_TARGET), data, slverr);
  check(!slverr && data == 32'h0, $sformatf(
        "SL_TARGET %08h (PSLVERR %0b) in the first cycle after a host reset", data, slverr));
  for (int word = 0; word < SL_CFG_WORDS; word++) begin
    bus_read(sl_addr(0, word), data);
    check(data == 32'h0, $sformatf("SL word %0d %08h after a host reset", word, data));
  end
  for (int word = 0; word < 7; word++) begin
    bus_read(obs_addr(0, word), data);
    check(data == 32'h0, $sformatf("observer slot word %0d %08h after a host reset", word, data));
  end
  for (int word = PRM_OBS_G1; word <= PRM_OBS_G2; word++) begin
    bus_read(shadow_addr(0, word), data);
    check(data == 32'h0, $sformatf("PRM_SHADOW[%0d] %08h after a host reset", word, data));
    bus_read(active_addr(0, word), data);
    check(data == 32'h0, $sformatf("PRM_ACTIVE[%0d] %08h after a host reset", word, data));
  end
  bus_read(axis_addr(0, AX_CTRL), data);
  check(data == 32'h0, $sformatf("AX_CTRL %08h after a host reset", data));
  bus_read(sl_addr(0, SL_CFG_WORDS + SL_ST_STATE), data);
  check(data[1:0] == SL_OFF, $sformatf("SL_STATE %08h after a host reset", data));

  // a second host reset, with a read of SL_STATE and then a write in the first cycles after
  @(posedge clk);
  presetn <= 1'b0;
  repeat (4) @(posedge clk);
  presetn <= 1'b1;
  bus_read_raw(sl_addr(0, SL_CFG_WORDS + SL_ST_STATE), data, slverr);
  check(!slverr && data[1:0] == SL_OFF, $sformatf(
        "SL_STATE %08h (PSLVERR %0b) in the first cycle after a host reset", data, slverr));
  @(posedge clk);
  presetn <= 1'b0;
  repeat (4) @(posedge clk);
  presetn <= 1'b1;
  bus_write_raw(sl_addr(0, SL_CFG_HANDOVER), 32'd1000, slverr);
  check(!slverr, "SL_HANDOVER written in the first cycle after a host reset refused");
  sls_expect_read(sl_addr(0, SL_CFG_HANDOVER), 32'd1000, "SL_HANDOVER after the first-cycle write");
  check(sls_mode(0) === SL_OFF, $sformatf("mode %0d after the host resets", sls_mode(0)));
  jsb_check_resets(0, 1, 0, 1, "sensorless resets");
endtask

// resolver fix (a): one open winding gives one trip, and a re-arm in the half period after a
// positive-peak update does not release the axis, also once the winding is healed, until a
// negative-peak update has passed the DC check
task automatic sls_rearm_after_positive(input int r, input int axis, input string label);
  longint start;
  int released;
  start = cycle;
  while (!(sls_res_update_at[r] > start && sls_res_update_peak[r] == 1) && cycle - start < 30000)
    wait_cycles(10);
  check(sls_res_update_at[r] > start, $sformatf("%s: no positive-peak update", label));
  wait_cycles(200);
  released = sls_released;
  bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(100);
  note($sformatf("%s: re-arm %0d cycles after a positive-peak update, tripped %b, fault level %b",
                 label, cycle - 100 - sls_res_update_at[r], u_dut.trip.tripped[axis],
                 u_dut.res.fault[r]));
  check(u_dut.trip.tripped[axis] === 1'b1 && sls_released == released, $sformatf(
        "%s: the axis was released", label));
endtask

task automatic test_res_dc_hold();
  axis_setup_t setups[NUM_AXES];
  int resolver_of[NUM_AXES];
  logic [31:0] trips_before;
  logic [31:0] data;
  longint injected;
  longint start;
  foreach (setups[i]) setups[i] = default_setup();
  resolver_of = '{6, 7, 4, 5};
  watchdog_limit = 1_200_000;
  res_model_on(6, 0, 1, 0.0, 150);
  plant_set_angle(0, 0.0);
  res_resolvers_on(4'b1000, 2'b01, RES_PERIOD_FAST, RES_OSR_FAST);
  bus_read(REG_RES_SET_ACTIVE_BASE + 4 * 6, data);
  sls_res_delay[6] = int'(data[31:16]);
  res_axes_setup(4'b0001, setups, resolver_of, 1'b0);
  res_wait_valid(8'h40, 300000, "DC hold");
  res_axes_start(4'b0001, resolver_of, 1'b1);
  wait_cycles(2 * RES_PERIOD_FAST);
  sls_res_unplaced = 0;
  bus_read(status_addr(0, ST_PROT_FIRST + 4), trips_before);
  bus_write(res_addr(6, RES_FAULT_WORD), 32'hff);

  // sine winding open at rotor angle 0, biased inside the magnitude window
  injected = cycle;
  res_open(6, 0, 1'b1, 0.25);
  while (res_trip_at[0] < injected && cycle - injected < 2 * RES_PERIOD_FAST + 100) wait_cycles(20);
  note($sformatf("open sine: trip %0d cycles after the fault", res_trip_at[0] - injected));
  check(res_trip_at[0] >= injected && res_trip_at[0] - injected <= 2 * RES_PERIOD_FAST,
        "no trip within two excitation periods");
  res_hold(0);
  for (int k = 0; k < 3; k++) sls_rearm_after_positive(6, 0, $sformatf("open winding, re-arm %0d", k + 1));

  // healed: the level holds up to the first negative-peak update, which passes the DC check
  res_open(6, 0, 1'b0);
  sls_rearm_after_positive(6, 0, "healed, before a negative-peak update");
  start = cycle;
  while (!(sls_res_update_at[6] > start && sls_res_update_peak[6] == -1) && cycle - start < 30000)
    wait_cycles(10);
  wait_cycles(4);
  note($sformatf("healed: negative-peak update at %0d, fault level %b 4 cycles later",
                 sls_res_update_at[6], u_dut.res.fault[6]));
  check(u_dut.res.fault[6] !== 1'b1, "fault level high after a negative-peak update with the winding healed");
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(4);
  check(u_dut.trip.tripped[0] !== 1'b1, "re-arm refused after the DC check passed");
  while (res_first_job[0] < 0 && cycle - injected < 40 * RES_PERIOD_FAST) wait_cycles(100);
  check(res_first_job[0] >= 0, "no job after the recovery");
  bus_read(status_addr(0, ST_PROT_FIRST + 4), data);
  note($sformatf("%0d trips for one open winding, %0d updates not placed on a peak",
                 data[15:0] - trips_before[15:0], sls_res_unplaced));
  check(data[15:0] - trips_before[15:0] == 16'd1, $sformatf("%0d trips for one open winding",
                                                           data[15:0] - trips_before[15:0]));
  check(sls_res_unplaced == 0, "resolver updates whose stamp is on no peak");
  bus_read(res_addr(6, RES_FAULT_WORD), data);
  check(data[RES_FAULT_DC], $sformatf("RES_FAULT %02h without DC", data));
  check(res_hold_gates[0] == 0 && res_invalid_jobs[0] == 0, "gates or jobs before VALID");
  check(res_pin_errors == 0, "excitation pins");
endtask

// resolver fix (b): a peak before a resolver turns on gives it no mark, even when its stamp
// falls after the turn-on; a peak in the turn-on cycle gives one
longint sls_on_at[NUM_RES];
logic [NUM_RES-1:0] sls_on_q = '0;

always @(negedge clk) begin
  for (int r = 0; r < NUM_RES; r++) begin
    if (u_dut.cfg.res_on[r] === 1'b1 && sls_on_q[r] !== 1'b1) sls_on_at[r] = cycle;
  end
  sls_on_q = u_dut.cfg.res_on;
end

// resolver 7 turned on offset cycles after a peak (lead: cycles from the write's call to the
// turn-on, measured by the first case); its first mark is that of the first peak in a cycle
// in which it is on
task automatic sls_turn_on_case(input int offset, inout int lead, input string label);
  localparam int HALF = RES_PERIOD_FAST / 2;
  longint peak;
  longint call;
  longint on_at;
  longint first_peak;
  longint expected;
  longint phase;
  int delay;
  int group;
  logic [31:0] data;
  bus_read(REG_RES_SET_ACTIVE_BASE + 4 * 7, data);
  delay = int'(data[31:16]);
  group = 3 * int'(data[8:0]) * RES_DIVIDER / 2;
  phase = res_exc_origin + RES_PERIOD_FAST / 4;
  peak = phase + ((cycle - phase) / HALF + 1) * HALF;
  while (peak + offset - lead < cycle + 100) peak += HALF;
  wait_cycles(int'(peak + offset - lead - cycle));
  call = cycle;
  sls_marks[7].delete();
  bus_write(axis_addr(3, AX_CTRL), (32'h1 << AX_CTRL_LEND) | (32'hf << AX_CTRL_CH_EN_LSB));
  wait_cycles(20);
  on_at = sls_on_at[7];
  if (lead < 0) lead = int'(on_at - call);
  first_peak = phase + ((on_at - phase + HALF - 1) / HALF) * HALF;
  expected = first_peak + longint'(delay) + longint'(group);
  while (cycle < expected + 20) wait_cycles(100);
  note($sformatf(
       "%s: resolver 7 on %0d cycles after a peak (D %0d, G %0d): first mark %0d cycles after the turn-on, %0d expected, %0d marks",
       label, on_at - (first_peak == on_at ? on_at : first_peak - HALF), delay, group,
       sls_marks[7].size() > 0 ? sls_marks[7][0] - on_at : -1, expected - on_at,
       sls_marks[7].size()));
  check(sls_marks[7].size() > 0 && sls_marks[7][0] == expected, $sformatf(
        "%s: first mark of resolver 7 at %0d, expected at %0d (peak %0d, turned on at %0d)", label,
        sls_marks[7].size() > 0 ? sls_marks[7][0] : -1, expected, first_peak, on_at));
  bus_write(axis_addr(3, AX_CTRL), (32'h1 << AX_CTRL_LEND) | (32'h3 << AX_CTRL_CH_EN_LSB));
  wait_cycles(RES_PERIOD_FAST);
endtask

task automatic test_res_first_mark();
  int lead;
  watchdog_limit = 800_000;
  res_phase[7] = 3000;
  res_model_on(6, 2, 1, 0.0, 150);
  res_model_on(7, 3, 1, 0.0, res_phase[7]);
  res_resolvers_on(4'b1000, 2'b01, RES_PERIOD_FAST, RES_OSR_FAST);
  res_wait_valid(8'h40, 300000, "first mark");
  lead = -1;
  sls_turn_on_case(1500, lead, "stamp of the peak before the turn-on after it");
  note($sformatf("turn-on %0d cycles after the write's call", lead));
  sls_turn_on_case(0, lead, "peak in the turn-on cycle");
  sls_turn_on_case(1, lead, "peak one cycle before the turn-on");
  sls_turn_on_case(-1, lead, "peak one cycle after the turn-on");
  sls_turn_on_case(4000, lead, "stamp before the turn-on, mark after it");
  check(res_pin_errors == 0, "excitation pins");
endtask

`SID_TEST("sl_rs1_wait", test_sl_rs1_wait())
`SID_TEST("sl_law_change", test_sl_law_change())
`SID_TEST("sl_osr_period", test_sl_osr_period())
`SID_TEST("sl_load", test_sl_load())
`SID_TEST("sl_budget", test_sl_budget())
`SID_TEST("sl_park", test_sl_park())
`SID_TEST("sl_refusals", test_sl_refusals())
`SID_TEST("sl_resets", test_sl_resets())
`SID_TEST("res_dc_hold", test_res_dc_hold())
`SID_TEST("res_first_mark", test_res_first_mark())
