  // sensorless source: a model of the mode machine and of the observer slot angle, compared with
  // every output of every axis in every cycle

  localparam longint FINE_WRAP = 64'h100_0000_0000;
  localparam longint FINE_QUARTER = 64'h40_0000_0000;
  localparam longint QUARTER = 64'h4000_0000;
  localparam longint SPEED_LIMIT = 64'h7FFF_FFFF;
  localparam int MODE_OFF = 0;
  localparam int MODE_FORCED = 1;
  localparam int MODE_OBSERVER = 2;
  localparam int MODE_LOST = 3;
  localparam int CAUSE_TIMEOUT = 1;
  localparam int CAUSE_LOSS = 2;

  typedef struct {
    longint base;
    longint speed;
    longint stamp;
    longint cycle;
  } slot_entry_t;

  // model state
  int sl_mode[NUM_AXES];
  longint sl_forced[NUM_AXES];
  longint sl_forced_speed[NUM_AXES];
  longint sl_offset[NUM_AXES];
  bit sl_align_done[NUM_AXES];
  longint sl_align_count[NUM_AXES];
  longint sl_count[NUM_AXES];
  int sl_cause[NUM_AXES];
  bit sl_run[NUM_AXES];
  bit sl_evt_mode[NUM_AXES];
  bit sl_lost[NUM_AXES];
  bit sl_observe_before[NUM_AXES];
  bit slot_has[NUM_AXES];
  slot_entry_t slot_shown[NUM_AXES];
  slot_entry_t slot_pending[NUM_AXES][$];
  int sl_checks;
  int sl_model_entries[NUM_AXES];

  function automatic longint signed32(input longint value);
    longint wrapped;
    wrapped = modulo(value, ANGLE_WRAP);
    return (wrapped >= 64'h8000_0000) ? wrapped - ANGLE_WRAP : wrapped;
  endfunction

  function automatic longint magnitude(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic longint symmetric(input longint value);
    return (value < -SPEED_LIMIT) ? -SPEED_LIMIT : value;
  endfunction

  function automatic longint slot_speed(input int n);
    return slot_has[n] ? slot_shown[n].speed : 0;
  endfunction

  // observer angle in 2^-40 turn: the slot angle a quarter turn back in the direction of rotation
  function automatic longint slot_fine(input int n, input longint t);
    longint quarter;
    if (!slot_has[n]) return 0;
    quarter = (slot_shown[n].speed >= 0) ? -FINE_QUARTER : FINE_QUARTER;
    return modulo(
        slot_shown[n].base * 256 + slot_shown[n].speed * (t - slot_shown[n].stamp) + quarter,
        FINE_WRAP
    );
  endfunction

  function automatic longint sl_angle(input int n, input longint t);
    if (sl_mode[n] == MODE_OBSERVER)
      return modulo(slot_fine(n, t) / 256 + sl_offset[n], ANGLE_WRAP);
    if (sl_mode[n] == MODE_FORCED) return sl_forced[n] / 256;
    return 0;
  endfunction

  function automatic longint sl_speed(input int n);
    if (sl_mode[n] == MODE_OBSERVER) return slot_speed(n);
    if (sl_mode[n] == MODE_FORCED) return sl_forced_speed[n];
    return 0;
  endfunction

  function automatic longint ramp(input longint speed, input longint target, input longint accel);
    if (target >= speed) return (target - speed <= accel) ? target : speed + accel;
    return (speed - target <= accel) ? target : speed - accel;
  endfunction

  function automatic longint offset_step(input longint offset, input longint step_size);
    if (offset >= 0) return (offset > step_size) ? offset - step_size : 0;
    return (-offset > step_size) ? offset + step_size : 0;
  endfunction

  function automatic bit sl_slot_valid(input int n);
    return res.obs_valid[n] && sl_run[n] && slot_has[n];
  endfunction

  task automatic sl_reset_model(input int n);
    sl_mode[n] = MODE_OFF;
    sl_forced[n] = 0;
    sl_forced_speed[n] = 0;
    sl_offset[n] = 0;
    sl_align_done[n] = 1'b0;
    sl_align_count[n] = 0;
    sl_count[n] = 0;
    sl_cause[n] = 0;
    sl_run[n] = 1'b0;
    sl_evt_mode[n] = 1'b0;
    sl_lost[n] = 1'b0;
    sl_observe_before[n] = 1'b0;
    slot_has[n] = 1'b0;
    slot_pending[n].delete();
  endtask

  task automatic sl_compare(input int n, input string name, input logic [31:0] value,
                            input longint expected);
    if (value !== 32'(expected))
      fail($sformatf(
           "axis %0d cycle %0d: %s 0x%08h, expected 0x%08h", n, cycle, name, value, 32'(expected)));
  endtask

  // outputs of cycle t against the model
  task automatic sl_check(input int n);
    longint t;
    longint state;
    bit sensorless;
    t = longint'(cycle);
    sensorless = cfg.sensorless[n];
    state = longint'(sl_mode[n]) | (longint'((sl_mode[n] == MODE_FORCED) && !sl_align_done[n]) << 2) |
        (longint'(sl_slot_valid(n)) << 3) | (longint'(sl_cause[n]) << 4) | (sl_count[n] << 16);
    sl_compare(n, "SL_STATE", cfg.sl_status[n][SL_ST_STATE], state);
    sl_compare(n, "SL_FORCED_ANGLE", cfg.sl_status[n][SL_ST_FORCED_ANGLE], sl_forced[n] / 256);
    sl_compare(n, "SL_FORCED_SPEED", cfg.sl_status[n][SL_ST_FORCED_SPEED], sl_forced_speed[n]);
    sl_compare(n, "SL_OBS_ANGLE", cfg.sl_status[n][SL_ST_OBS_ANGLE], sensorless ? slot_fine(n, t
               ) / 256 : 0);
    sl_compare(n, "SL_OBS_SPEED", cfg.sl_status[n][SL_ST_OBS_SPEED], sensorless ? slot_speed(n
               ) : 0);
    sl_compare(n, "SL_OFFSET", cfg.sl_status[n][SL_ST_OFFSET], sl_offset[n]);
    sl_compare(n, "SL_ANGLE", cfg.sl_status[n][SL_ST_ANGLE], sl_angle(n, t));
    sl_compare(n, "SL_SPEED", cfg.sl_status[n][SL_ST_SPEED], sl_speed(n));
    sl_compare(n, "omega_obs", angle.omega_obs[n], sensorless ? slot_speed(n) : 0);
    sl_compare(n, "obs_run", 32'(res.obs_run[n]), longint'(sl_run[n]));
    sl_compare(n, "evt_sl_mode", 32'(cfg.evt_sl_mode[n]), longint'(sl_evt_mode[n]));
    sl_compare(n, "evt_sl_lost", 32'(cfg.evt_sl_lost[n]), longint'(sl_lost[n]));
    if (sensorless) begin
      sl_compare(n, "angle valid", 32'(angle.valid[n]),
                 longint'((sl_mode[n] == MODE_FORCED) || (sl_mode[n] == MODE_OBSERVER)));
      sl_compare(n, "angle omega", angle.omega[n], sl_speed(n));
      sl_compare(n, "fault.encoder", 32'(fault.encoder[n]), longint'(sl_lost[n]));
      sl_compare(n, "ENC_THETA", cfg.enc_status[n][ST_THETA], sl_angle(n, t));
      sl_compare(n, "ENC_OMEGA", cfg.enc_status[n][ST_OMEGA], sl_speed(n));
      sl_compare(n, "READY", 32'(cfg.enc_status[n][ST_FLAGS][0]),
                 longint'((sl_mode[n] == MODE_FORCED) || (sl_mode[n] == MODE_OBSERVER)));
    end
    sl_checks++;
  endtask

  // state of cycle t + 1 from the state and the inputs of cycle t
  task automatic sl_step(input int n);
    longint t;
    longint fine;
    longint speed;
    longint align_angle;
    longint align_samples;
    longint target;
    longint accel;
    longint handover;
    longint low;
    longint step_size;
    longint timeout;
    longint counted;
    longint forced_next;
    longint forced_speed_next;
    bit active;
    bit restart;
    bit align_end;
    bit forced_sample;
    bit observer_sample;
    bit handover_now;
    bit ramp_step;
    bit returning;
    bit clear;
    bit sample;
    int next;
    int cause;

    if (!rst_n) begin
      sl_reset_model(n);
      return;
    end
    t = longint'(cycle);
    fine = slot_fine(n, t);
    speed = slot_speed(n);
    align_angle = longint'(cfg.sl_cfg[n][SL_CFG_ALIGN][15:0]);
    align_samples = longint'(cfg.sl_cfg[n][SL_CFG_ALIGN][31:16]);
    target = longint'($signed(cfg.sl_cfg[n][SL_CFG_TARGET]));
    accel = longint'(cfg.sl_cfg[n][SL_CFG_ACCEL]);
    handover = longint'(cfg.sl_cfg[n][SL_CFG_HANDOVER]);
    low = longint'(cfg.sl_cfg[n][SL_CFG_LOW]);
    step_size = longint'(cfg.sl_cfg[n][SL_CFG_STEP]);
    timeout = longint'(cfg.sl_cfg[n][SL_CFG_TIMEOUT][15:0]);
    sample = events.sample_event[n];

    // mode
    active = cfg.sensorless[n] && cfg.axis_enable[n] && !pm.parked;
    restart = active && (sl_mode[n] == MODE_OFF || cfg.rearm[n]);
    forced_sample = active && !cfg.rearm[n] && sample && sl_mode[n] == MODE_FORCED;
    observer_sample = active && !cfg.rearm[n] && sample && sl_mode[n] == MODE_OBSERVER;
    handover_now = forced_sample && sl_slot_valid(n) && magnitude(speed) >= handover;
    align_end = !sl_align_done[n] && (sl_align_count[n] >= align_samples);
    ramp_step = forced_sample && !handover_now && (sl_align_done[n] || align_end);
    returning = observer_sample && magnitude(speed) < low;
    counted = sl_count[n] + ((magnitude(sl_forced_speed[n]) >= handover) ? 1 : 0);
    next = sl_mode[n];
    cause = 0;
    if (!active) begin
      next = MODE_OFF;
    end else if (restart) begin
      next = MODE_FORCED;
    end else if (handover_now) begin
      next = MODE_OBSERVER;
    end else if (forced_sample && timeout != 0 && counted >= timeout) begin
      next  = MODE_LOST;
      cause = CAUSE_TIMEOUT;
    end else if (returning) begin
      next = MODE_FORCED;
    end else if (observer_sample && !sl_slot_valid(n)) begin
      next  = MODE_LOST;
      cause = CAUSE_LOSS;
    end

    // forced angle and speed
    if (restart) forced_next = align_angle << 24;
    else if (returning) forced_next = modulo(fine + sl_offset[n] * 256 + speed, FINE_WRAP);
    else forced_next = modulo(sl_forced[n] + sl_forced_speed[n], FINE_WRAP);
    if (restart) forced_speed_next = 0;
    else if (returning) forced_speed_next = speed;
    else if (ramp_step) forced_speed_next = ramp(sl_forced_speed[n], target, accel);
    else forced_speed_next = sl_forced_speed[n];

    // alignment and start time-out
    if (restart) begin
      sl_align_done[n]  = 1'b0;
      sl_align_count[n] = 0;
    end else if (handover_now || (forced_sample && align_end)) begin
      sl_align_done[n] = 1'b1;
    end else if (forced_sample && !sl_align_done[n]) begin
      sl_align_count[n]++;
    end
    if (!active || restart) sl_count[n] = 0;
    else if (forced_sample) sl_count[n] = (counted > 65535) ? 65535 : counted;

    // offset
    if (restart || returning) begin
      sl_offset[n] = 0;
    end else if (handover_now) begin
      sl_offset[n] = signed32(sl_forced[n] / 256 - fine / 256);
    end else if (observer_sample) begin
      sl_offset[n] = sl_slot_valid(n) ? offset_step(sl_offset[n], step_size) : 0;
    end

    if (restart) sl_cause[n] = 0;
    else if (next == MODE_LOST && sl_mode[n] != MODE_LOST) sl_cause[n] = cause;
    if (next == MODE_LOST && sl_mode[n] != MODE_LOST) sl_model_entries[n]++;

    // observer slot: an update lands four cycles later unless the slot restarts in between
    clear = !cfg.sensorless[n] || !sl_run[n] || !sl_observe_before[n];
    if (clear) begin
      slot_has[n] = 1'b0;
      slot_pending[n].delete();
    end
    if (res.update_valid && res.update_obs && int'(res.update_res[AXIS_W-1:0]) == n &&
        cfg.sensorless[n] && sl_run[n]) begin
      slot_entry_t entry;
      entry.base  = longint'(res.update_angle);
      entry.speed = symmetric(longint'(res.update_speed));
      entry.stamp = t - longint'(res.update_age);
      entry.cycle = t;
      slot_pending[n].push_back(entry);
    end
    if (!clear) begin
      while (slot_pending[n].size() != 0 && slot_pending[n][0].cycle + 3 <= t) begin
        slot_shown[n] = slot_pending[n].pop_front();
        slot_has[n]   = 1'b1;
      end
    end
    sl_observe_before[n] = cfg.sensorless[n];

    sl_run[n] = !restart && (next == MODE_FORCED || next == MODE_OBSERVER);
    sl_evt_mode[n] = (next != sl_mode[n]);
    sl_lost[n] = (next == MODE_LOST) && (sl_mode[n] != MODE_LOST);
    sl_mode[n] = next;
    sl_forced[n] = forced_next;
    sl_forced_speed[n] = forced_speed_next;
  endtask

  always @(negedge clk) begin
    #0.4;
    for (int n = 0; n < NUM_AXES; n++) begin
      // the start of the clock at time 0 is no cycle of the unit
      if (cycle != 0) sl_check(n);
      sl_step(n);
    end
  end

  // observations of the outputs alone, without the model
  int dut_lost_entries[NUM_AXES];
  int dut_fault_pulses[NUM_AXES];
  int dut_lost_events[NUM_AXES];
  int dut_mode_events[NUM_AXES];
  int handovers[NUM_AXES][2];
  int returns[NUM_AXES][2];
  int offsets_seen[2];
  int run_low_cycles[NUM_AXES];
  longint jump_max;
  int dut_mode_before[NUM_AXES];
  sid_angle_t angle_before[NUM_AXES];
  longint speed_before[NUM_AXES];
  bit fault_before[NUM_AXES];
  bit reset_before;
  bit modes_seen[NUM_AXES][4];

  task automatic check_jump(input int n, input string name);
    longint jump;
    longint limit;
    longint speed_now;
    speed_now = longint'($signed(cfg.sl_status[n][SL_ST_SPEED]));
    jump = signed32(longint'(cfg.sl_status[n][SL_ST_ANGLE]) - longint'(angle_before[n]));
    limit = (((magnitude(speed_now) > magnitude(speed_before[n])) ? magnitude(speed_now) :
              magnitude(speed_before[n])) >> 8) + 2;
    if (magnitude(jump) > jump_max) jump_max = magnitude(jump);
    if (magnitude(jump) > limit)
      fail($sformatf(
           "axis %0d cycle %0d: angle in use jumped by %0d at the %s", n, cycle, jump, name));
  endtask

  always @(negedge clk) begin
    #0.45;
    for (int n = 0; n < NUM_AXES; n++) begin
      int mode;
      mode = int'(cfg.sl_status[n][SL_ST_STATE][1:0]);
      modes_seen[n][mode] = 1'b1;
      if (mode != dut_mode_before[n]) begin
        if (!cfg.evt_sl_mode[n] && !reset_before)
          fail($sformatf("axis %0d cycle %0d: mode change without evt_sl_mode", n, cycle));
        if (mode == MODE_LOST) dut_lost_entries[n]++;
        if (dut_mode_before[n] == MODE_FORCED && mode == MODE_OBSERVER) begin
          longint offset;
          offset = longint'($signed(cfg.sl_status[n][SL_ST_OFFSET]));
          handovers[n][cfg.sl_status[n][SL_ST_SPEED][31]]++;
          if (offset != 0) offsets_seen[offset<0]++;
          check_jump(n, "handover");
        end
        if (dut_mode_before[n] == MODE_OBSERVER && mode == MODE_FORCED &&
            !cfg.sl_status[n][SL_ST_STATE][SL_STATE_ALIGNING]) begin
          returns[n][cfg.sl_status[n][SL_ST_SPEED][31]]++;
          check_jump(n, "return to forced");
        end
      end else if (cfg.evt_sl_mode[n]) begin
        fail($sformatf("axis %0d cycle %0d: evt_sl_mode without a mode change", n, cycle));
      end
      if (cfg.evt_sl_mode[n]) dut_mode_events[n]++;
      if (cfg.sensorless[n] && fault.encoder[n]) begin
        dut_fault_pulses[n]++;
        if (fault_before[n])
          fail($sformatf("axis %0d cycle %0d: fault longer than a pulse", n, cycle));
      end
      if (cfg.evt_sl_lost[n]) begin
        dut_lost_events[n]++;
        if (!fault.encoder[n] || mode != MODE_LOST || dut_mode_before[n] == MODE_LOST)
          fail($sformatf("axis %0d cycle %0d: evt_sl_lost off the entry into LOST", n, cycle));
      end
      if (!res.obs_run[n]) run_low_cycles[n]++;
      fault_before[n] = cfg.sensorless[n] && fault.encoder[n];
      dut_mode_before[n] = mode;
      angle_before[n] = cfg.sl_status[n][SL_ST_ANGLE];
      speed_before[n] = longint'($signed(cfg.sl_status[n][SL_ST_SPEED]));
    end
    reset_before = !rst_n;
  end

  // stimulus: sample and job events, a rotor per axis seen through its observer slot, and the slot
  // VALID of the resolver unit, which clears in the cycle after obs_run was low
  bit sl_gen;
  int sample_period[NUM_AXES];
  int sample_timer[NUM_AXES];
  bit sample_jobs[NUM_AXES];
  bit rotor_on[NUM_AXES];
  longint rotor_angle[NUM_AXES];
  longint rotor_speed[NUM_AXES];
  longint rotor_goal[NUM_AXES];
  longint rotor_slew[NUM_AXES];
  int update_period[NUM_AXES];
  int update_timer[NUM_AXES];
  int update_age_max[NUM_AXES];
  int acquire_updates[NUM_AXES];
  int acquired[NUM_AXES];
  bit slot_fail[NUM_AXES];
  bit valid_want[NUM_AXES];
  bit run_low_before[NUM_AXES];
  int update_turn;
  bit update_now[NUM_AXES];
  int sample_count[NUM_AXES];
  int update_count[NUM_AXES];

  always @(negedge clk) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      if (run_low_before[n] || slot_fail[n]) begin
        valid_want[n] = 1'b0;
        acquired[n]   = 0;
      end
    end
    if (sl_gen) begin
      int chosen;
      for (int n = 0; n < NUM_AXES; n++) begin
        bit fire;
        fire = (sample_period[n] != 0) && (sample_timer[n] == 0);
        events.sample_event[n] = fire;
        events.job_event[n] = fire && sample_jobs[n];
        if (fire) sample_count[n]++;
        if (sample_period[n] != 0)
          sample_timer[n] = fire ? sample_period[n] - 1 : sample_timer[n] - 1;
        rotor_angle[n] = modulo(rotor_angle[n] + rotor_speed[n], FINE_WRAP);
        if (rotor_speed[n] < rotor_goal[n]) begin
          rotor_speed[n] = (rotor_goal[n] - rotor_speed[n] > rotor_slew[n]) ?
              rotor_speed[n] + rotor_slew[n] : rotor_goal[n];
        end else begin
          rotor_speed[n] = (rotor_speed[n] - rotor_goal[n] > rotor_slew[n]) ?
              rotor_speed[n] - rotor_slew[n] : rotor_goal[n];
        end
        if (rotor_on[n] && res.obs_run[n] && !slot_fail[n] && acquired[n] >= acquire_updates[n])
          valid_want[n] = 1'b1;
      end

      // one update per cycle, the axes in turn
      res.update_valid = 1'b0;
      res.update_obs = 1'b0;
      chosen = -1;
      for (int k = 0; k < NUM_AXES; k++) begin
        int n;
        n = (update_turn + k) % NUM_AXES;
        if (rotor_on[n] && (update_timer[n] <= 0 || update_now[n]) && chosen < 0) chosen = n;
      end
      for (int n = 0; n < NUM_AXES; n++) begin
        if (rotor_on[n] && update_timer[n] > 0 && n != chosen) update_timer[n]--;
      end
      if (chosen >= 0) begin
        int age;
        longint emf;
        age = $urandom_range(update_age_max[chosen]);
        emf = modulo(rotor_angle[chosen] - rotor_speed[chosen] * longint'(age), FINE_WRAP) / 256 +
            ((rotor_speed[chosen] >= 0) ? QUARTER : -QUARTER);
        res.update_valid = 1'b1;
        res.update_obs = 1'b1;
        res.update_res = RES_W'(chosen);
        res.update_angle = 32'(emf);
        res.update_speed = sid_omega_t'(rotor_speed[chosen]);
        res.update_age = RES_AGE_W'(age);
        update_timer[chosen] = update_period[chosen] - 1;
        update_now[chosen] = 1'b0;
        update_turn = (chosen + 1) % NUM_AXES;
        update_count[chosen]++;
        if (res.obs_run[chosen] && !slot_fail[chosen]) acquired[chosen]++;
      end
    end
    for (int n = 0; n < NUM_AXES; n++) begin
      res.obs_valid[n]  = valid_want[n];
      run_low_before[n] = !res.obs_run[n];
    end
  end

  // helpers
  function automatic int dut_mode(input int n);
    return int'(cfg.sl_status[n][SL_ST_STATE][1:0]);
  endfunction

  function automatic longint fine_turn(input real turns);
    return longint'(turns * real'(FINE_WRAP));
  endfunction

  task automatic sl_setup(input int n, input int align_angle, input int align_samples,
                          input longint target, input longint accel, input longint handover,
                          input longint low, input longint step_size, input int timeout);
    cfg.sl_cfg[n][SL_CFG_ALIGN] = {16'(align_samples), 16'(align_angle)};
    cfg.sl_cfg[n][SL_CFG_TARGET] = 32'(target);
    cfg.sl_cfg[n][SL_CFG_ACCEL] = 32'(accel);
    cfg.sl_cfg[n][SL_CFG_HANDOVER] = 32'(handover);
    cfg.sl_cfg[n][SL_CFG_LOW] = 32'(low);
    cfg.sl_cfg[n][SL_CFG_STEP] = 32'(step_size);
    cfg.sl_cfg[n][SL_CFG_TIMEOUT] = 32'(timeout);
  endtask

  task automatic rotor(input int n, input longint speed, input int period, input int age_max,
                       input int acquire);
    rotor_on[n] = 1'b1;
    rotor_speed[n] = speed;
    rotor_goal[n] = speed;
    rotor_slew[n] = 0;
    update_period[n] = period;
    update_timer[n] = $urandom_range(period);
    update_age_max[n] = age_max;
    acquire_updates[n] = acquire;
  endtask

  task automatic wait_mode(input int n, input int mode, input int limit, input string name);
    int waited;
    waited = 0;
    while (dut_mode(
        n
    ) != mode && waited < limit) begin
      @(negedge clk);
      #0.5;
      waited++;
    end
    if (dut_mode(n) != mode)
      fail(
          $sformatf(
          "axis %0d: %s: mode %0d after %0d cycles, expected %0d", n, name, dut_mode(n), limit, mode
          ));
    @(negedge clk);
  endtask

  task automatic wait_samples(input int n, input int count);
    int start;
    start = sample_count[n];
    while (sample_count[n] - start < count) @(negedge clk);
  endtask

  task automatic expect_state(input int n, input int mode, input string name);
    if (dut_mode(n) != mode)
      fail($sformatf("axis %0d: %s: mode %0d, expected %0d", n, name, dut_mode(n), mode));
  endtask

  task automatic pulse_rearm(input int n);
    @(negedge clk);
    cfg.rearm[n] = 1'b1;
    @(negedge clk);
    cfg.rearm[n] = 1'b0;
  endtask

  task automatic sl_init();
    sl_gen = 1'b1;
    update_turn = 0;
    for (int n = 0; n < NUM_AXES; n++) begin
      sample_period[n] = 0;
      sample_timer[n] = 0;
      sample_jobs[n] = 1'b0;
      rotor_on[n] = 1'b0;
      rotor_angle[n] = 0;
      rotor_speed[n] = 0;
      rotor_goal[n] = 0;
      rotor_slew[n] = 0;
      slot_fail[n] = 1'b0;
      update_now[n] = 1'b0;
      cfg.axis_enable[n] = 1'b1;
    end
  endtask

  // the slot angle follows the rotor, so the quarter turn points it at the d axis in either direction
  task automatic check_rotor(input int n, input string name);
    longint error;
    @(negedge clk);
    #0.5;
    error = signed32(longint'(cfg.sl_status[n][SL_ST_OBS_ANGLE]) - rotor_angle[n] / 256);
    if (magnitude(error) > 3)
      fail($sformatf(
           "axis %0d: %s: observer angle 0x%08h is %0d from the rotor",
           n,
           name,
           cfg.sl_status[n][SL_ST_OBS_ANGLE],
           error
           ));
  endtask

  task automatic test_sl_align();
    $display("sensorless: alignment, ramp to both signs of target, target changed while running");
    sl_setup(0, 16'h4000, 3, 50_000_000, 10_000_000, 64'hFFFF_FFFF, 0, 0, 0);
    sl_setup(1, 16'hC000, 0, -30_000_000, 7_000_000, 64'hFFFF_FFFF, 0, 0, 0);
    sl_setup(2, 16'h1234, 1, 40_000_000, 3_000_000, 64'hFFFF_FFFF, 0, 0, 0);
    sl_setup(3, 16'hFFFF, 5, 10_000_000, 0, 64'hFFFF_FFFF, 0, 0, 0);
    for (int n = 0; n < NUM_AXES; n++) sample_period[n] = 150 + 20 * n;
    wait_cycles(100);
    for (int n = 0; n < NUM_AXES; n++) begin
      if (angle.valid[n] !== 1'b1 || res.obs_run[n] !== 1'b0)
        fail("encoder axis not valid or running");
      cfg.sensorless[n] = 1'b1;
      sample_timer[n]   = 20 + n;
    end
    wait_cycles(3);
    for (int n = 0; n < NUM_AXES; n++) begin
      expect_state(n, MODE_FORCED, "after the enable");
      if (!cfg.sl_status[n][SL_ST_STATE][SL_STATE_ALIGNING])
        fail($sformatf("axis %0d not aligning after the enable", n));
      if (cfg.sl_status[n][SL_ST_FORCED_ANGLE] != {cfg.sl_cfg[n][SL_CFG_ALIGN][15:0], 16'h0000})
        fail($sformatf(
             "axis %0d: forced angle 0x%08h is not the alignment angle",
             n,
             cfg.sl_status[n][SL_ST_FORCED_ANGLE]
             ));
    end

    // the alignment holds ALIGN_SAMPLES sample events
    wait_samples(0, 3);
    wait_cycles(2);
    if (cfg.sl_status[0][SL_ST_FORCED_SPEED] != 0 || cfg.sl_status[0][SL_ST_FORCED_ANGLE] != 32'h4000_0000)
      fail("axis 0 moved during the alignment");
    wait_samples(0, 1);
    wait_cycles(2);
    if (cfg.sl_status[0][SL_ST_FORCED_SPEED] != 10_000_000) fail("axis 0: first ramp step");
    wait_samples(3, 10);
    if (cfg.sl_status[3][SL_ST_FORCED_SPEED] != 0) fail("axis 3 moved with ACCEL 0");
    cfg.sl_cfg[3][SL_CFG_ACCEL] = 2_500_000;
    wait_samples(2, 6);

    // the target of axis 2 changes sign while it ramps
    cfg.sl_cfg[2][SL_CFG_TARGET] = -32'sd20_000_000;
    wait_samples(2, 30);
    for (int n = 0; n < NUM_AXES; n++) expect_state(n, MODE_FORCED, "ramp");
    if (cfg.sl_status[0][SL_ST_FORCED_SPEED] != 50_000_000) fail("axis 0 short of its target");
    if ($signed(cfg.sl_status[1][SL_ST_FORCED_SPEED]) != -30_000_000)
      fail("axis 1 short of its target");
    if ($signed(cfg.sl_status[2][SL_ST_FORCED_SPEED]) != -20_000_000)
      fail("axis 2 short of the new target");
    if (cfg.sl_status[3][SL_ST_FORCED_SPEED] != 10_000_000) fail("axis 3 short of its target");

    // the most negative target in one step with the largest ACCEL
    cfg.sl_cfg[2][SL_CFG_TARGET] = 32'h8000_0000;
    cfg.sl_cfg[2][SL_CFG_ACCEL]  = 32'hFFFF_FFFF;
    wait_samples(2, 2);
    if (cfg.sl_status[2][SL_ST_FORCED_SPEED] != 32'h8000_0000) fail("axis 2: target -2^31");
    cfg.sl_cfg[2][SL_CFG_TARGET] = 32'h7FFF_FFFF;
    wait_samples(2, 2);
    if (cfg.sl_status[2][SL_ST_FORCED_SPEED] != 32'h7FFF_FFFF) fail("axis 2: largest target");
    for (int n = 0; n < NUM_AXES; n++) begin
      if (dut_mode_events[n] != 1)
        fail($sformatf("axis %0d: %0d mode events", n, dut_mode_events[n]));
    end
  endtask

  // forced start of an axis that takes over from a rotor turning at the given speed
  task automatic start_rotor(input int n, input longint speed, input real lead);
    sl_setup(n, 16'h2000 + 16'h3000 * n, 2, speed, 20_000_000, 40_000_000, 20_000_000,
             longint'(1) << 26, 0);
    rotor(n, speed, 97 + 10 * n, 300, 4);
    rotor_angle[n] = modulo(fine_turn(real'(16'h2000 + 16'h3000 * n) / 65536.0 + lead), FINE_WRAP);
    sample_period[n] = 190 + 13 * n;
    cfg.sensorless[n] = 1'b1;
  endtask

  task automatic test_sl_handover();
    bit gap_seen;
    $display("sensorless: handover with its offset and step, quarter turn both ways, valid slot");
    start_rotor(0, 60_000_000, -0.4);
    start_rotor(1, -60_000_000, 0.4);

    // axis 2: VALID before the first update has landed
    sl_setup(2, 16'h0000, 0, 30_000_000, 30_000_000, 0, 0, 32'hFFFF_FFFF, 0);
    rotor(2, 30_000_000, 400, 0, 0);
    update_timer[2]   = 200;
    sample_period[2]  = 37;
    cfg.sensorless[2] = 1'b1;

    // axis 3: fast enough but the slot never valid
    sl_setup(3, 16'h8000, 0, 50_000_000, 50_000_000, 10_000_000, 0, 0, 0);
    rotor(3, 50_000_000, 150, 100, 100000);
    sample_period[3] = 120;
    cfg.sensorless[3] = 1'b1;

    gap_seen = 1'b0;
    for (int count = 0; count < 400; count++) begin
      @(negedge clk);
      #0.5;
      if (res.obs_valid[2] && res.obs_run[2] && !cfg.sl_status[2][SL_ST_STATE][SL_STATE_SLOT_VALID])
        gap_seen = 1'b1;
      if (dut_mode(2) == MODE_OBSERVER && !gap_seen) fail("axis 2 handed over before an update");
    end
    if (!gap_seen) fail("axis 2: no cycle with VALID before the first update");
    wait_mode(0, MODE_OBSERVER, 20000, "handover, positive");
    wait_mode(1, MODE_OBSERVER, 20000, "handover, negative");
    wait_mode(2, MODE_OBSERVER, 2000, "handover after the first update");
    wait_samples(0, 40);
    wait_samples(1, 40);
    for (int n = 0; n < 3; n++) begin
      expect_state(n, MODE_OBSERVER, "after the offset steps");
      if (cfg.sl_status[n][SL_ST_OFFSET] != 0) fail($sformatf("axis %0d: offset left", n));
    end
    check_rotor(0, "positive speed");
    check_rotor(1, "negative speed");
    check_rotor(2, "positive speed, no extrapolation age");
    expect_state(3, MODE_FORCED, "slot not valid");
    if (handovers[0][0] != 1 || handovers[1][1] != 1)
      fail("one handover in each direction expected");
    if (offsets_seen[0] == 0 || offsets_seen[1] == 0) fail("offsets of both signs expected");
  endtask

  task automatic test_sl_low();
    $display("sensorless: return to forced below LOW in both directions and a new handover");
    start_rotor(0, 60_000_000, 0.1);
    start_rotor(1, -60_000_000, -0.1);
    wait_mode(0, MODE_OBSERVER, 20000, "first handover, positive");
    wait_mode(1, MODE_OBSERVER, 20000, "first handover, negative");
    for (int n = 0; n < 2; n++) begin
      rotor_goal[n] = (n == 0) ? 10_000_000 : -10_000_000;
      rotor_slew[n] = 20_000;
    end

    // the magnitude of the speed decides, so the negative axis stays until it is slow
    wait_samples(1, 5);
    expect_state(1, MODE_OBSERVER, "negative speed above LOW");
    wait_mode(0, MODE_FORCED, 20000, "return, positive");
    wait_mode(1, MODE_FORCED, 20000, "return, negative");
    cfg.sl_cfg[0][SL_CFG_TARGET] = 10_000_000;
    cfg.sl_cfg[1][SL_CFG_TARGET] = -32'sd10_000_000;
    wait_samples(0, 10);
    wait_samples(1, 10);
    expect_state(0, MODE_FORCED, "slow, positive");
    expect_state(1, MODE_FORCED, "slow, negative");
    if (cfg.sl_status[0][SL_ST_FORCED_SPEED] != 10_000_000)
      fail("axis 0: forced speed after the return");

    // speed up again for a second handover
    for (int n = 0; n < 2; n++) begin
      rotor_goal[n] = (n == 0) ? 70_000_000 : -70_000_000;
      cfg.sl_cfg[n][SL_CFG_TARGET] = 32'(rotor_goal[n]);
    end
    wait_mode(0, MODE_OBSERVER, 30000, "second handover, positive");
    wait_mode(1, MODE_OBSERVER, 30000, "second handover, negative");
    wait_samples(0, 40);
    check_rotor(0, "after the second handover");
    check_rotor(1, "after the second handover");
    if (returns[0][0] != 1 || returns[1][1] != 1) fail("one return in each direction expected");
    if (handovers[0][0] != 2 || handovers[1][1] != 2)
      fail("two handovers in each direction expected");
  endtask

  task automatic test_sl_lost();
    $display("sensorless: loss of the slot at speed, start time-out, one fault pulse per entry");
    start_rotor(0, 60_000_000, 0.2);
    start_rotor(2, -50_000_000, 0.3);
    cfg.sl_cfg[2][SL_CFG_LOW] = 0;

    // start time-out: the slot never becomes valid
    sl_setup(1, 16'h0100, 1, 50_000_000, 10_000_000, 30_000_000, 10_000_000, 0, 6);
    rotor(1, 50_000_000, 211, 50, 100000);
    sample_period[1]  = 173;
    cfg.sensorless[1] = 1'b1;

    // time-out at the first ramp step: HANDOVER 0 counts every event
    sl_setup(3, 16'h0100, 0, 5_000_000, 1_000_000, 0, 0, 0, 1);
    sample_period[3]  = 101;
    cfg.sensorless[3] = 1'b1;

    wait_mode(1, MODE_LOST, 5000, "start time-out");
    if (cfg.sl_status[1][SL_ST_STATE][31:16] != 6 ||
        cfg.sl_status[1][SL_ST_STATE][SL_STATE_LOST_CAUSE_LSB+:2] != CAUSE_TIMEOUT)
      fail($sformatf("axis 1: state 0x%08h after the time-out", cfg.sl_status[1][SL_ST_STATE]));
    wait_mode(3, MODE_LOST, 500, "time-out of one event");
    if (cfg.sl_status[3][SL_ST_STATE][31:16] != 1) fail("axis 3: count after a time-out of 1");

    // loss at speed in both directions
    wait_mode(0, MODE_OBSERVER, 20000, "handover");
    wait_mode(2, MODE_OBSERVER, 20000, "handover");
    slot_fail[0] = 1'b1;
    slot_fail[2] = 1'b1;
    wait_mode(0, MODE_LOST, 400, "loss, positive");
    wait_mode(2, MODE_LOST, 400, "loss, negative");
    for (int n = 0; n < NUM_AXES; n++) begin
      if (angle.valid[n] || res.obs_run[n])
        fail($sformatf("axis %0d: valid or running in LOST", n));
      if (cfg.sl_status[n][SL_ST_SPEED] != 0) fail($sformatf("axis %0d: speed in LOST", n));
    end
    if (cfg.sl_status[0][SL_ST_STATE][SL_STATE_LOST_CAUSE_LSB+:2] != CAUSE_LOSS)
      fail("axis 0: cause");
    wait_samples(0, 20);
    for (int n = 0; n < NUM_AXES; n++) begin
      expect_state(n, MODE_LOST, "sample events in LOST");
      if (dut_fault_pulses[n] != 1)
        fail($sformatf("axis %0d: %0d fault pulses", n, dut_fault_pulses[n]));
    end

    // two more entries of axis 0: a loss, then a time-out with the slot held failing
    slot_fail[0] = 1'b0;
    pulse_rearm(0);
    wait_mode(0, MODE_OBSERVER, 20000, "handover after the re-arm");
    slot_fail[0] = 1'b1;
    wait_mode(0, MODE_LOST, 400, "second loss");
    cfg.sl_cfg[0][SL_CFG_TIMEOUT] = 4;
    pulse_rearm(0);
    wait_mode(0, MODE_LOST, 5000, "time-out after the re-arm");
    if (cfg.sl_status[0][SL_ST_STATE][SL_STATE_LOST_CAUSE_LSB+:2] != CAUSE_TIMEOUT)
      fail("axis 0: cause");
    wait_samples(0, 5);
    if (dut_fault_pulses[0] != 3 || dut_lost_entries[0] != 3)
      fail("axis 0: three entries and pulses");

    // the count saturates, and the largest TIMEOUT is reached from there
    cfg.sl_cfg[3][SL_CFG_TIMEOUT] = 0;
    sample_period[3] = 2;
    pulse_rearm(3);
    wait_samples(3, 65540);
    expect_state(3, MODE_FORCED, "time-out disabled");
    if (cfg.sl_status[3][SL_ST_STATE][31:16] != 16'hFFFF) fail("axis 3: count not saturated");
    cfg.sl_cfg[3][SL_CFG_TIMEOUT] = 32'hFFFF_FFFF;
    wait_mode(3, MODE_LOST, 10, "largest time-out");
  endtask

  task automatic test_sl_rearm();
    int run_low;
    $display("sensorless: re-arm, disable and enable, park and a core reset restart in FORCED");
    start_rotor(0, 60_000_000, 0.2);
    start_rotor(1, -60_000_000, 0.0);
    start_rotor(2, 40_000_000, -0.3);
    sl_setup(3, 16'h0100, 0, 5_000_000, 1_000_000, 0, 0, 0, 2);
    sample_period[3]  = 101;
    cfg.sensorless[3] = 1'b1;
    wait_mode(0, MODE_OBSERVER, 20000, "handover");
    wait_mode(3, MODE_LOST, 1000, "time-out");

    // re-arm in OBSERVER: alignment and one cycle of slot restart
    run_low = run_low_cycles[0];
    pulse_rearm(0);
    #0.5;
    expect_state(0, MODE_FORCED, "re-arm in OBSERVER");
    if (!cfg.sl_status[0][SL_ST_STATE][SL_STATE_ALIGNING] || res.obs_run[0])
      fail("axis 0: no alignment or slot restart after the re-arm");
    @(negedge clk);
    #0.5;
    if (cfg.sl_status[0][SL_ST_OBS_SPEED] != 0 || cfg.sl_status[0][SL_ST_OBS_ANGLE] != 0)
      fail("axis 0: observer speed or angle kept over the slot restart");
    wait_cycles(20);
    if (run_low_cycles[0] - run_low != 1) fail("axis 0: obs_run not low for exactly one cycle");
    wait_mode(0, MODE_OBSERVER, 20000, "handover after the re-arm");

    // an update in flight is dropped when the slot restarts in any of the three cycles after it
    for (int lag = 1; lag <= 4; lag++) begin
      int sent;
      int sent_cycle;
      // after the stimulus of this negedge, so that the update goes out at the next one
      @(negedge clk);
      #0.2;
      sent = update_count[0];
      update_now[0] = 1'b1;
      do begin
        @(negedge clk);
        #0.1;
      end while (update_count[0] == sent);
      sent_cycle = cycle;
      repeat (lag - 1) @(negedge clk);
      cfg.rearm[0] = 1'b1;
      @(negedge clk);
      cfg.rearm[0] = 1'b0;
      while (cycle < sent_cycle + 4) @(negedge clk);
      #0.5;
      if ((cfg.sl_status[0][SL_ST_OBS_SPEED] != 0) != (lag == 4))
        fail($sformatf("axis 0: update %0d cycles before the slot restart", lag));
      wait_mode(0, MODE_OBSERVER, 20000, "handover after the restart");
    end

    // re-arm in LOST clears the cause and the count; re-arm during the alignment starts it again
    pulse_rearm(3);
    #0.5;
    expect_state(3, MODE_FORCED, "re-arm in LOST");
    if (cfg.sl_status[3][SL_ST_STATE][31:4] != 0)
      fail("axis 3: cause or count kept over the re-arm");
    slot_fail[1] = 1'b1;
    cfg.sl_cfg[1][SL_CFG_ALIGN][31:16] = 6;
    pulse_rearm(1);
    wait_samples(1, 3);
    pulse_rearm(1);
    wait_samples(1, 4);
    if (!cfg.sl_status[1][SL_ST_STATE][SL_STATE_ALIGNING]) fail("axis 1: alignment not restarted");

    // a slot that tracks the turning rotor takes over during the alignment
    slot_fail[1] = 1'b0;
    cfg.sl_cfg[1][SL_CFG_ALIGN][31:16] = 1000;
    pulse_rearm(1);
    wait_mode(1, MODE_OBSERVER, 20000, "handover during the alignment");
    if (handovers[1][1] < 2) fail("axis 1: no handover during the alignment");
    cfg.sl_cfg[1][SL_CFG_ALIGN][31:16] = 2;

    // disable and enable
    @(negedge clk);
    cfg.axis_enable[2] = 1'b0;
    wait_cycles(2);
    expect_state(2, MODE_OFF, "disabled");
    run_low = run_low_cycles[2];
    wait_cycles(50);
    if (run_low_cycles[2] - run_low != 50) fail("axis 2: obs_run high while disabled");
    cfg.axis_enable[2] = 1'b1;
    wait_cycles(2);
    expect_state(2, MODE_FORCED, "enabled again");

    // a re-arm of a disabled axis does nothing
    cfg.axis_enable[2] = 1'b0;
    pulse_rearm(2);
    wait_cycles(3);
    expect_state(2, MODE_OFF, "re-arm while disabled");
    cfg.axis_enable[2] = 1'b1;
    wait_mode(2, MODE_OBSERVER, 20000, "handover after the enable");

    // park
    @(negedge clk);
    pm.parked = 1'b1;
    wait_cycles(2);
    for (int n = 0; n < NUM_AXES; n++) expect_state(n, MODE_OFF, "parked");
    wait_cycles(200);
    pm.parked = 1'b0;
    wait_cycles(2);
    for (int n = 0; n < NUM_AXES; n++) expect_state(n, MODE_FORCED, "park left");
    wait_mode(0, MODE_OBSERVER, 20000, "handover after the park");

    // core reset in mid-run: no valid angle from the first reset edge to the end of the first cycle
    @(negedge clk);
    rst_n = 1'b0;
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      #0.5;
      if (angle.valid !== '0) fail($sformatf("angle valid in reset cycle %0d", i + 2));
    end
    @(negedge clk);
    rst_n = 1'b1;
    #0.5;
    if (angle.valid !== '0 || res.obs_run !== '0)
      fail("valid or running in the first cycle after reset");
    for (int n = 0; n < NUM_AXES; n++) expect_state(n, MODE_OFF, "first cycle after reset");
    @(negedge clk);
    #0.5;
    for (int n = 0; n < NUM_AXES; n++) begin
      expect_state(n, MODE_FORCED, "second cycle after reset");
      if (cfg.sl_status[n][SL_ST_STATE][SL_STATE_ALIGNING] == 1'b0 && cfg.sl_cfg[n][SL_CFG_ALIGN][31:16] != 0)
        fail($sformatf("axis %0d: no alignment after the reset", n));
    end
    wait_mode(0, MODE_OBSERVER, 20000, "handover after the reset");
    wait_mode(3, MODE_LOST, 2000, "time-out after the reset");
  endtask

  // vertex and output angles of sensorless axes, then random stimulus against the model
  task automatic test_sl_events();
    int checked;
    $display("sensorless: event angles in FORCED and OBSERVER");
    checked = requests_checked;
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.cfg[n][ENC_ADVANCE] = 300 + 100 * n;
      cfg.cfg[n][PWM_DELAY]   = 150 + 40 * n;
      start_rotor(n, (n % 2 == 0) ? 60_000_000 : -55_000_000, 0.05 * n);
      sample_jobs[n] = 1'b1;
    end
    for (int n = 0; n < NUM_AXES; n++) wait_mode(n, MODE_OBSERVER, 20000, "handover");
    wait_samples(0, 40);
    for (int n = 0; n < NUM_AXES; n++) sample_jobs[n] = 1'b0;
    wait_cycles(100);
    $display("  %0d requests checked", requests_checked - checked);
    if (requests_checked - checked < 200) fail("too few requests of sensorless axes");
  endtask

  task automatic test_sl_random();
    $display("sensorless: random configuration, speeds, slot failures, re-arms, park and resets");
    for (int n = 0; n < NUM_AXES; n++) begin
      start_rotor(n, (n % 2 == 0) ? 40_000_000 : -40_000_000, 0.1 * n);
      sample_jobs[n] = 1'b1;
      cfg.cfg[n][ENC_ADVANCE] = $urandom_range(1000);
      cfg.cfg[n][PWM_DELAY] = $urandom_range(100);
      sample_period[n] = $urandom_range(400, 60);
    end
    for (int round = 0; round < 600; round++) begin
      int n;
      n = $urandom_range(NUM_AXES - 1);
      @(negedge clk);
      case ($urandom_range(
          19
      ))
        0: cfg.rearm[n] = 1'b1;
        1: begin
          cfg.axis_enable[n] = 1'b0;
          wait_cycles($urandom_range(300, 1));
          if ($urandom_range(1) == 0) cfg.sensorless[n] = !cfg.sensorless[n];
          cfg.axis_enable[n] = 1'b1;
        end
        2: begin
          pm.parked = 1'b1;
          wait_cycles($urandom_range(300, 1));
          pm.parked = 1'b0;
        end
        3, 4, 5: begin
          slot_fail[n] = 1'b1;
          wait_cycles($urandom_range(1000, 1));
          slot_fail[n] = 1'b0;
          if ($urandom_range(1) == 0) cfg.rearm[n] = 1'b1;
        end
        6, 7: begin
          rotor_goal[n] = longint'($urandom_range(160_000_000)) - 80_000_000;
          rotor_slew[n] = $urandom_range(50_000);
        end
        8:
        cfg.sl_cfg[n][SL_CFG_TARGET] = $urandom_range(3) == 0 ? $urandom() :
            32'(longint'($urandom_range(160_000_000)) - 80_000_000);
        9:
        cfg.sl_cfg[n][SL_CFG_ACCEL] = $urandom_range(3) == 0 ? $urandom() :
            $urandom_range(30_000_000);
        10:
        cfg.sl_cfg[n][SL_CFG_HANDOVER] = $urandom_range(3) == 0 ? $urandom() :
            $urandom_range(60_000_000);
        11:
        cfg.sl_cfg[n][SL_CFG_LOW] = $urandom_range(3) == 0 ? $urandom() :
            $urandom_range(40_000_000);
        12: cfg.sl_cfg[n][SL_CFG_STEP] = $urandom();
        13:
        cfg.sl_cfg[n][SL_CFG_TIMEOUT] = $urandom_range(5) == 0 ? $urandom() : $urandom_range(20);
        14: cfg.sl_cfg[n][SL_CFG_ALIGN] = {16'($urandom_range(4)), 16'($urandom())};
        15: cfg.rearm = '1;
        16: update_age_max[n] = ($urandom_range(3) == 0) ? 65535 : $urandom_range(2000);
        17: update_period[n] = $urandom_range(300, 20);
        18: begin
          if ($urandom_range(9) == 0) begin
            rst_n = 1'b0;
            wait_cycles($urandom_range(3, 1));
            rst_n = 1'b1;
          end
        end
        default: acquire_updates[n] = $urandom_range(6);
      endcase
      @(negedge clk);
      cfg.rearm = '0;
      wait_cycles($urandom_range(400));
    end
    for (int n = 0; n < NUM_AXES; n++) sample_jobs[n] = 1'b0;

    // every axis ends in a time-out, so that each has been in every mode
    for (int n = 0; n < NUM_AXES; n++) begin
      slot_fail[n] = 1'b1;
      cfg.sensorless[n] = 1'b1;
      cfg.axis_enable[n] = 1'b1;
      cfg.sl_cfg[n][SL_CFG_HANDOVER] = 0;
      cfg.sl_cfg[n][SL_CFG_TIMEOUT] = 1;
    end
    pm.parked = 1'b0;
    cfg.rearm = '1;
    @(negedge clk);
    cfg.rearm = '0;
    for (int n = 0; n < NUM_AXES; n++) wait_mode(n, MODE_LOST, 5000, "final time-out");
    wait_cycles(100);
    for (int n = 0; n < NUM_AXES; n++) begin
      $display("  axis %0d: handovers %0d/%0d, returns %0d/%0d, entries into LOST %0d", n,
               handovers[n][0], handovers[n][1], returns[n][0], returns[n][1], dut_lost_entries[n]);
      for (int mode = 0; mode < 4; mode++) begin
        if (!modes_seen[n][mode]) fail($sformatf("axis %0d never in mode %0d", n, mode));
      end
    end
  endtask

  task automatic run_sensorless(input string name);
    sl_init();
    jump_max = 0;
    case (name)
      "sl_align": test_sl_align();
      "sl_handover": test_sl_handover();
      "sl_low": test_sl_low();
      "sl_lost": test_sl_lost();
      "sl_rearm": test_sl_rearm();
      "sl_events": test_sl_events();
      "sl_random": test_sl_random();
      default: fail($sformatf("unknown test %s", name));
    endcase
    wait_cycles(50);
    for (int n = 0; n < NUM_AXES; n++) begin
      if (dut_fault_pulses[n] != dut_lost_entries[n] || dut_lost_events[n] != dut_lost_entries[n] ||
          sl_model_entries[n] != dut_lost_entries[n])
        fail($sformatf(
             "axis %0d: %0d entries into LOST, %0d fault pulses, %0d evt_sl_lost",
             n,
             dut_lost_entries[n],
             dut_fault_pulses[n],
             dut_lost_events[n]
             ));
    end
    $display("  sensorless checks %0d, largest angle step at a mode change %0d", sl_checks,
             jump_max);
  endtask
