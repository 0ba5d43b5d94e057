package sid_sl_model_pkg;
  import sid_pkg::*;

  localparam longint SL_ANGLE_MASK = (longint'(1) << 32) - 1;
  localparam longint SL_WIDE_MASK = (longint'(1) << 40) - 1;
  localparam longint SL_QUARTER = longint'(1) << 30;
  localparam longint SL_SPEED_MAX = (longint'(1) << 31) - 1;

  // an update is in the live angle from this many cycles after its cycle on, as for a resolver
  localparam int SL_SHOW_DELAY = 4;

  function automatic longint sl_angle(input longint value);
    return value & SL_ANGLE_MASK;
  endfunction

  // a 32-bit angle difference as a signed number
  function automatic longint sl_signed(input longint value);
    longint wrapped;
    wrapped = value & SL_ANGLE_MASK;
    return (wrapped >= (longint'(1) << 31)) ? wrapped - (longint'(1) << 32) : wrapped;
  endfunction

  function automatic longint sl_magnitude(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  // configuration words as the angle unit takes them at a sample event
  typedef struct {
    longint align_angle;
    int align_samples;
    longint target;
    longint accel;
    longint handover;
    longint low;
    longint step;
    int timeout;
  } sl_cfg_t;

  function automatic sl_cfg_t sl_cfg_unpack(input sid_word_t words[SL_CFG_WORDS]);
    sl_cfg_t cfg;
    cfg.align_angle = longint'(words[SL_CFG_ALIGN][15:0]);
    cfg.align_samples = int'(words[SL_CFG_ALIGN][31:SL_ALIGN_SAMPLES_LSB]);
    cfg.target = longint'($signed(words[SL_CFG_TARGET]));
    cfg.accel = longint'(words[SL_CFG_ACCEL]);
    cfg.handover = longint'(words[SL_CFG_HANDOVER]);
    cfg.low = longint'(words[SL_CFG_LOW]);
    cfg.step = longint'(words[SL_CFG_STEP]);
    cfg.timeout = int'(words[SL_CFG_TIMEOUT][15:0]);
    return cfg;
  endfunction

  // observer angle of one slot from its updates
  class sid_sl_slot_model;
    bit has_update;
    longint theta;
    longint omega;
    longint stamp;
    longint shown_from;
    bit has_before;
    longint theta_before;
    longint omega_before;
    longint stamp_before;

    function new();
      restart();
    endfunction

    function void restart();
      has_update = 1'b0;
      has_before = 1'b0;
      theta = 0;
      omega = 0;
      stamp = 0;
      shown_from = 0;
    endfunction

    function void update(input longint u, input longint angle, input longint speed,
                         input longint age);
      has_before = has_update;
      theta_before = theta;
      omega_before = omega;
      stamp_before = stamp;
      has_update = 1'b1;
      theta = angle & SL_ANGLE_MASK;
      omega = (speed < -SL_SPEED_MAX) ? -SL_SPEED_MAX : speed;
      stamp = u - age;
      shown_from = u + SL_SHOW_DELAY;
    endfunction

    // the update in the live angle at cycle t
    function bit live(input longint t, output longint angle, output longint speed,
                      output longint at);
      if (has_update && t >= shown_from) begin
        angle = theta;
        speed = omega;
        at = stamp;
        return 1'b1;
      end
      angle = theta_before;
      speed = omega_before;
      at = stamp_before;
      return has_update && has_before;
    endfunction

    // an update taken since the last restart is in the live angle
    function bit shown(input longint t);
      longint angle;
      longint speed;
      longint at;
      return live(t, angle, speed, at);
    endfunction

    function longint w_obs(input longint t);
      longint angle;
      longint speed;
      longint at;
      if (!live(t, angle, speed, at)) return 0;
      return speed;
    endfunction

    // theta_slot less or plus the quarter turn, as the 40-bit angle and as its upper 32 bits
    function longint theta_obs_wide(input longint t);
      longint angle;
      longint speed;
      longint at;
      longint slot;
      if (!live(t, angle, speed, at)) return 0;
      slot = (angle << 8) + speed * (t - at);
      return (speed >= 0 ? slot - (SL_QUARTER << 8) : slot + (SL_QUARTER << 8)) & SL_WIDE_MASK;
    endfunction

    function longint theta_obs(input longint t);
      return theta_obs_wide(t) >> 8;
    endfunction

    // the update seen at t differs from the one seen SL_SHOW_DELAY cycles later
    function bit unsettled(input longint t);
      return has_update && t >= shown_from - SL_SHOW_DELAY && t < shown_from;
    endfunction
  endclass

  // mode machine of one axis, stepped at every sample event
  class sid_sl_mode_model;
    sid_sl_mode_e mode;
    bit aligning;
    int align_seen;
    longint theta_f40;
    longint theta_f_from;
    longint omega_f;
    longint offset;
    int timeout_count;
    logic [1:0] lost_cause;

    // what the last call did
    bit changed;
    bit entered_lost;
    bit restarted_slot;
    sid_sl_mode_e mode_before;

    // totals
    int changes;
    int lost_entries;
    int handovers;
    int returns;
    int restarts;

    function new();
      reset();
      changes = 0;
      lost_entries = 0;
      handovers = 0;
      returns = 0;
      restarts = 0;
    endfunction

    // core reset
    function void reset();
      mode = SL_OFF;
      aligning = 1'b0;
      align_seen = 0;
      theta_f40 = 0;
      theta_f_from = 0;
      omega_f = 0;
      offset = 0;
      timeout_count = 0;
      lost_cause = 2'd0;
      changed = 1'b0;
      entered_lost = 1'b0;
      restarted_slot = 1'b0;
      mode_before = SL_OFF;
    endfunction

    function longint theta_f(input longint t);
      return ((theta_f40 + omega_f * (t - theta_f_from)) & SL_WIDE_MASK) >> 8;
    endfunction

    // theta_f advances by the old speed in the cycle of a change
    function void set_omega_f(input longint t, input longint speed);
      theta_f40 = (theta_f40 + omega_f * (t + 1 - theta_f_from)) & SL_WIDE_MASK;
      theta_f_from = t + 1;
      omega_f = speed;
    endfunction

    function void set_mode(input sid_sl_mode_e next);
      if (next != mode) begin
        changed = 1'b1;
        changes++;
      end
      mode = next;
    endfunction

    function void enter_aligned(input longint t, input sl_cfg_t cfg);
      set_mode(SL_FORCED);
      aligning = 1'b1;
      align_seen = 0;
      theta_f40 = (cfg.align_angle << 24) & SL_WIDE_MASK;
      theta_f_from = t + 1;
      omega_f = 0;
      offset = 0;
      timeout_count = 0;
      restarted_slot = 1'b1;
      restarts++;
    endfunction

    function void enter_lost(input logic [1:0] cause);
      set_mode(SL_LOST);
      lost_cause = cause;
      aligning = 1'b0;
      entered_lost = 1'b1;
      lost_entries++;
    endfunction

    // any cycle: the axis sensorless, enabled and not parked (active), a re-arm
    function void control(input longint t, input bit active, input bit rearm, input sl_cfg_t cfg);
      changed = 1'b0;
      entered_lost = 1'b0;
      restarted_slot = 1'b0;
      mode_before = mode;
      if (!active) begin
        set_mode(SL_OFF);
        aligning = 1'b0;
        timeout_count = 0;
        return;
      end
      if (mode == SL_OFF || rearm) begin
        lost_cause = 2'd0;
        enter_aligned(t, cfg);
      end
    endfunction

    // sample event of the axis at cycle t with the slot's VALID, w_obs and the 40-bit theta_obs
    // of that cycle
    function void sample (input longint t, input sl_cfg_t cfg, input bit slot_valid,
                          input longint w_obs, input longint theta_obs_wide);
      longint theta_obs;
      longint next_omega;
      changed = 1'b0;
      entered_lost = 1'b0;
      restarted_slot = 1'b0;
      mode_before = mode;
      theta_obs = theta_obs_wide >> 8;
      case (mode)
        SL_FORCED: begin
          if (sl_magnitude(omega_f) >= cfg.handover) begin
            timeout_count = (timeout_count < 65535) ? timeout_count + 1 : 65535;
          end
          if (slot_valid && sl_magnitude(w_obs) >= cfg.handover) begin
            offset   = sl_signed(theta_f(t) - theta_obs);
            aligning = 1'b0;
            handovers++;
            set_mode(SL_OBSERVER);
          end else begin
            if (aligning && align_seen < cfg.align_samples) begin
              align_seen++;
            end else begin
              aligning   = 1'b0;
              next_omega = omega_f;
              if (cfg.target > omega_f) begin
                next_omega = (cfg.target - omega_f <= cfg.accel) ? cfg.target : omega_f + cfg.accel;
              end else if (cfg.target < omega_f) begin
                next_omega = (omega_f - cfg.target <= cfg.accel) ? cfg.target : omega_f - cfg.accel;
              end
              if (next_omega != omega_f) set_omega_f(t, next_omega);
            end
            if (cfg.timeout != 0 && timeout_count >= cfg.timeout) enter_lost(SL_LOST_TIMEOUT);
          end
        end
        SL_OBSERVER: begin
          if (sl_magnitude(w_obs) < cfg.low) begin
            // the copy goes on from the angle in use, which advanced once more in this cycle
            theta_f40 = (theta_obs_wide + (offset << 8) + w_obs) & SL_WIDE_MASK;
            theta_f_from = t + 1;
            omega_f = w_obs;
            offset = 0;
            returns++;
            set_mode(SL_FORCED);
          end else if (!slot_valid) begin
            offset = 0;
            enter_lost(SL_LOST_LOSS);
          end else if (sl_magnitude(offset) <= cfg.step) begin
            offset = 0;
          end else begin
            offset = (offset > 0) ? offset - cfg.step : offset + cfg.step;
          end
        end
        default: ;
      endcase
    endfunction

    // angle and speed in use at cycle t, with the observer's angle and speed of that cycle
    function bit angle_valid();
      return mode == SL_FORCED || mode == SL_OBSERVER;
    endfunction

    function longint angle_in_use(input longint t, input longint theta_obs);
      if (mode == SL_FORCED) return theta_f(t);
      if (mode == SL_OBSERVER) return sl_angle(theta_obs + offset);
      return 0;
    endfunction

    function longint speed_in_use(input longint w_obs);
      if (mode == SL_FORCED) return omega_f;
      if (mode == SL_OBSERVER) return w_obs;
      return 0;
    endfunction

    function sid_word_t state_word(input bit slot_valid);
      sid_word_t word;
      word = '0;
      word[SL_STATE_MODE_LSB+:2] = mode;
      word[SL_STATE_ALIGNING] = aligning;
      word[SL_STATE_SLOT_VALID] = slot_valid;
      word[SL_STATE_LOST_CAUSE_LSB+:2] = lost_cause;
      word[SL_STATE_TIMEOUT_COUNT_LSB+:16] = 16'(timeout_count);
      return word;
    endfunction
  endclass

endpackage
