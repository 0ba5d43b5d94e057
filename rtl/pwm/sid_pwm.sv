module sid_pwm
  import sid_pkg::*;
#(
    parameter int AXIS = 0
) (
    input logic clk_i,
    input logic clk_axis_i,
    input logic rst_ni,
    sid_cfg_if.pwm cfg,
    sid_event_if.pwm events,
    sid_vref_if.pwm vref,
    sid_comp_if.pwm comp,
    sid_switch_if.pwm sw,
    sid_trip_if.unit trip,
    sid_gate_if.pwm gate,
    sid_pm_if.unit pm,
    sid_angle_if.pwm angle
);

  localparam int PHASE_W = PERIOD_W + 1;
  localparam int SLOTS = 4;
  localparam int SOURCES = 3;
  localparam int COUNT_W = 16;
  localparam sid_period_t PERIOD_MIN = sid_period_t'(16);

  typedef enum logic [1:0] {
    PERIOD_HOLD   = 2'd0,
    PERIOD_SHADOW = 2'd1,
    PERIOD_ACTIVE = 2'd2
  } period_source_e;

  typedef enum logic [1:0] {
    POINT_ZERO = 2'd0,
    POINT_RISE_MID = 2'd1,
    POINT_PERIOD = 2'd2,
    POINT_FALL_MID = 2'd3
  } point_e;

  // configuration fields
  // reserved bits of the mode words are read by no unit, and of the shadow set only the law here
  /* verilator lint_off UNUSEDSIGNAL */
  sid_prm_mode_t mode;
  sid_prm_mode_t shadow_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  sid_period_t prm_period;
  sid_period_t prm_timer;
  logic [PHASE_W-1:0] phase_offset;
  logic [15:0] event_delay;
  logic [DEAD_W-1:0] dead_high;
  logic [DEAD_W-1:0] dead_low;
  logic [15:0] min_pulse;
  logic [7:0] comp_amount;

  assign mode = sid_prm_mode_t'(cfg.prm[AXIS][PRM_MODE]);
  assign shadow_mode = sid_prm_mode_t'(cfg.prm_shadow[AXIS][PRM_MODE]);
  assign prm_period = clamp_period(cfg.prm[AXIS][PRM_PERIOD][PERIOD_W-1:0]);
  assign prm_timer = clamp_period(cfg.prm[AXIS][PRM_TIMER][PERIOD_W-1:0]);
  assign phase_offset = cfg.cfg[AXIS][CFG_PWM_FIRST][PHASE_W-1:0];
  assign event_delay = cfg.cfg[AXIS][CFG_PWM_FIRST+1][15:0];
  assign dead_high = cfg.cfg[AXIS][CFG_PWM_FIRST+2][7:0];
  assign dead_low = cfg.cfg[AXIS][CFG_PWM_FIRST+2][15:8];
  assign min_pulse = cfg.cfg[AXIS][CFG_PWM_FIRST+3][15:0];
  assign comp_amount = cfg.cfg[AXIS][CFG_PWM_FIRST+4][7:0];

  function automatic sid_period_t clamp_period(input sid_period_t value);
    return (value < PERIOD_MIN) ? PERIOD_MIN : value;
  endfunction

  function automatic sid_time_t half_up(input sid_period_t period);
    return (sid_time_t'(period) >> 1) + sid_time_t'(period[0]);
  endfunction

  // carrier position for a phase index
  function automatic logic [PERIOD_W:0] restart_position(input logic [PHASE_W-1:0] phase,
                                                         input sid_period_t period);
    logic [PHASE_W-1:0] two_period;
    two_period = {period, 1'b0};
    if (phase >= two_period) begin
      return {1'b1, PERIOD_W'(0)};
    end else if (phase < PHASE_W'(period)) begin
      return {1'b1, phase[PERIOD_W-1:0]};
    end
    return {1'b0, PERIOD_W'(two_period - phase)};
  endfunction

  // carrier
  sid_period_t count_q;
  sid_period_t count_d;
  logic rising_q;
  logic rising_d;
  sid_period_t period_q;
  sid_period_t period_d;
  logic period_waits;
  logic [PERIOD_W:0] restart_reset;
  logic restart_beyond;
  logic restart_rising;
  sid_period_t restart_count;
  logic turning_q;
  logic turning_d;
  logic turning_reset;
  logic zero_next;
  logic top_next;
  logic vertex_next;
  logic period_vertex;
  period_source_e period_source;
  sid_period_t period_candidate[SOURCES];
  sid_time_t half_up_candidate[SOURCES];
  logic rise_mid_next;
  logic fall_mid_next;
  sid_period_t half_period;
  sid_period_t count_next;
  logic rising_next;
  sid_period_t period_next;

  // shadow and gate enable
  logic sample_event_q;
  logic job_event_q;
  logic events_on;
  logic running_q;
  logic shadow_full_q;
  logic compares_ready;
  logic ready_toggle;
  logic ready_seen_q;
  sid_period_t shadow_period;
  logic load_vertex;
  logic shadow_has;
  logic transfer;
  logic lock_lost;
  logic clear_now;
  logic axis_stop;

  assign restart_reset = restart_position(phase_offset, prm_period);
  assign half_period = period_q >> 1;

  // restart position, with flags that compare the phase directly
  assign restart_beyond = phase_offset >= {period_q, 1'b0};
  assign restart_rising = restart_beyond || phase_offset < PHASE_W'(period_q);
  assign restart_count = restart_beyond ? '0 : restart_rising ? phase_offset[PERIOD_W-1:0] :
      PERIOD_W'({period_q, 1'b0} - phase_offset);

  // the last cycle of the rising half, flagged a cycle ahead to keep the compare off the load path
  assign turning_d = cfg.restart ? (phase_offset == PHASE_W'(period_q - sid_period_t'(1))) :
      (rising_q && !turning_q && {1'b0, count_q} + PHASE_W'(2) >= PHASE_W'(period_q));
  assign turning_reset = phase_offset == PHASE_W'(prm_period - sid_period_t'(1));

  assign zero_next = cfg.restart ? (restart_beyond || phase_offset == '0) :
      (!rising_q && count_q <= sid_period_t'(1));
  assign top_next = cfg.restart ? (phase_offset == PHASE_W'(period_q)) : turning_q;
  assign vertex_next = zero_next || top_next;

  // a restart never changes P, even where it lands on a vertex
  assign period_vertex = vertex_next && !cfg.restart;

  // load points
  always_comb begin
    unique case (mode.load_mode)
      LOAD_ZERO: load_vertex = zero_next;
      LOAD_PERIOD: load_vertex = top_next;
      LOAD_BOTH: load_vertex = vertex_next;
      default: load_vertex = 1'b0;
    endcase
  end

  // a disabled or parked axis raises no events, so no unit works for it
  assign events_on = cfg.axis_enable[AXIS] && pm.en_axis[AXIS] && !pm.parked;

  // causes that stop the axis clock
  assign axis_stop = !cfg.axis_enable[AXIS] || pm.parked;

  assign shadow_has = shadow_full_q || compares_ready;
  assign lock_lost = cfg.evt_lock_lost[AXIS];
  // An axis without a valid angle is held off like a disabled one, so compares written before the
  // angle returned never load.
  assign clear_now = !cfg.axis_enable[AXIS] || pm.parked || !pm.en_axis[AXIS] ||
      trip.released[AXIS] || lock_lost || !angle.valid[AXIS];

  // compares for a new PERIOD load at a zero vertex in every load mode, so no low pulse spans it
  logic period_new;
  assign period_new = shadow_period != period_q;
  assign period_waits = period_new && !(zero_next && !cfg.restart);
  assign transfer = shadow_has && !clear_now && (period_new ? !period_waits :
      (load_vertex || mode.load_mode == LOAD_IMMEDIATE));

  always_comb begin
    if (transfer && period_vertex) begin
      period_source = PERIOD_SHADOW;
    end else if (!running_q && zero_next && !cfg.restart) begin
      period_source = PERIOD_ACTIVE;
    end else begin
      period_source = PERIOD_HOLD;
    end
  end

  assign period_candidate[PERIOD_HOLD]   = period_q;
  assign period_candidate[PERIOD_SHADOW] = shadow_period;
  assign period_candidate[PERIOD_ACTIVE] = prm_period;
  always_comb begin
    unique case (period_source)
      PERIOD_SHADOW: period_d = period_candidate[PERIOD_SHADOW];
      PERIOD_ACTIVE: period_d = period_candidate[PERIOD_ACTIVE];
      default: period_d = period_candidate[PERIOD_HOLD];
    endcase
  end

  always_comb begin
    if (cfg.restart) begin
      rising_d = restart_rising;
      count_d  = restart_count;
    end else if (rising_q) begin
      rising_d = !turning_q;
      count_d  = turning_q ? period_d : count_q + sid_period_t'(1);
    end else begin
      rising_d = count_q <= sid_period_t'(1);
      count_d  = (count_q <= sid_period_t'(1)) ? '0 : count_q - sid_period_t'(1);
    end
  end

  // carrier of the next cycle, the reset position included
  assign count_next = rst_ni ? count_d : restart_reset[PERIOD_W-1:0];
  assign rising_next = rst_ni ? rising_d : restart_reset[PERIOD_W];
  assign period_next = rst_ni ? period_d : prm_period;

  // midpoints from the registered carrier, so that they do not wait for the new P
  assign rise_mid_next = rising_q && !turning_q && count_q + sid_period_t'(1) == half_period;
  assign fall_mid_next = !rising_q && count_q > sid_period_t'(1) &&
      count_q - sid_period_t'(1) == half_period;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q   <= restart_reset[PERIOD_W-1:0];
      rising_q  <= restart_reset[PERIOD_W];
      turning_q <= turning_reset;
      period_q  <= prm_period;
    end else begin
      count_q   <= count_d;
      rising_q  <= rising_d;
      turning_q <= turning_d;
      period_q  <= period_d;
    end
  end

  // gate enable
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      shadow_full_q <= 1'b0;
    end else begin
      if (clear_now) begin
        running_q <= 1'b0;
      end else if (transfer) begin
        running_q <= 1'b1;
      end

      if (clear_now || transfer) begin
        shadow_full_q <= 1'b0;
      end else if (compares_ready) begin
        shadow_full_q <= 1'b1;
      end
    end
  end

  // carrier points and event delays
  logic point_next;
  point_e point_kind;
  logic [SLOTS-1:0] slot_active_q;
  logic [15:0] slot_remain_q[SLOTS];
  point_e slot_kind_q[SLOTS];
  logic [SLOTS-1:0] slot_apply_q;
  logic fire;
  point_e fire_kind;
  logic fire_apply;
  logic fire_from_slot;
  logic [$clog2(SLOTS)-1:0] fire_slot;
  logic slot_free;
  logic [$clog2(SLOTS)-1:0] free_index;
  sid_time_t deadline_q;
  sid_time_t deadline_d;
  logic [15:0] dropped_q;

  always_comb begin
    point_next = 1'b0;
    point_kind = POINT_ZERO;
    unique case (mode.sample_mode)
      SMP_ZERO: begin
        point_next = zero_next;
      end
      SMP_PERIOD: begin
        point_next = top_next;
        point_kind = POINT_PERIOD;
      end
      SMP_BOTH: begin
        point_next = vertex_next;
        point_kind = top_next ? POINT_PERIOD : POINT_ZERO;
      end
      default: begin
        point_next = vertex_next || rise_mid_next || fall_mid_next;
        if (top_next) begin
          point_kind = POINT_PERIOD;
        end else if (rise_mid_next) begin
          point_kind = POINT_RISE_MID;
        end else if (fall_mid_next) begin
          point_kind = POINT_FALL_MID;
        end
      end
    endcase
    if (cfg.restart) begin
      point_next = 1'b0;
    end
  end

  always_comb begin
    fire = point_next && event_delay == '0;
    fire_kind = point_kind;
    fire_apply = events.apply_next[AXIS];
    fire_from_slot = 1'b0;
    fire_slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (slot_active_q[i] && slot_remain_q[i] == 16'd1) begin
        fire = 1'b1;
        fire_kind = slot_kind_q[i];
        fire_apply = slot_apply_q[i];
        fire_from_slot = 1'b1;
        fire_slot = i[$clog2(SLOTS)-1:0];
      end
    end
    if (cfg.restart) begin
      fire = 1'b0;
    end
  end

  always_comb begin
    slot_free  = 1'b0;
    free_index = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (!slot_active_q[i]) begin
        slot_free  = 1'b1;
        free_index = i[$clog2(SLOTS)-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_active_q <= '0;
      slot_apply_q  <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_remain_q[i] <= '0;
        slot_kind_q[i]   <= POINT_ZERO;
      end
      dropped_q <= '0;
    end else if (cfg.restart) begin
      slot_active_q <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (slot_active_q[i]) begin
          slot_remain_q[i] <= slot_remain_q[i] - 16'd1;
          if (slot_remain_q[i] == 16'd1) begin
            slot_active_q[i] <= 1'b0;
          end
        end
      end

      // a mark belongs to the set that is still pending, so an apply clears the marks in flight
      if (cfg.apply[AXIS]) begin
        slot_apply_q <= '0;
      end
      if (point_next && event_delay != '0) begin
        if (slot_free) begin
          slot_active_q[free_index] <= 1'b1;
          slot_remain_q[free_index] <= event_delay;
          slot_kind_q[free_index]   <= point_kind;
          slot_apply_q[free_index]  <= events.apply_next[AXIS];
        end else begin
          dropped_q <= dropped_q + 16'd1;
        end
      end
    end
  end

  // loop timer
  sid_period_t timer_q;
  logic timer_wrap;
  assign timer_wrap = (timer_q + sid_period_t'(1)) >= prm_timer;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || cfg.restart) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_wrap ? '0 : timer_q + sid_period_t'(1);
    end
  end

  // Law of the job of the coming carrier point, or of the coming timer event in asynchronous mode.
  // The scheduler applies a ready set only for an event marked here, so the law is known at the
  // carrier point although the job issues later.
  sid_law_e next_law;
  logic job_next;
  logic change_law_q;
  logic change_shadow_q;
  logic job_apply_q;

  assign next_law = events.apply_next[AXIS] ? shadow_mode.law : mode.law;
  assign job_next = mode.async_enable ? (timer_wrap && !cfg.restart) :
      (point_next && (event_delay == '0 || slot_free));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      change_law_q <= 1'b0;
      change_shadow_q <= 1'b0;
      job_apply_q <= 1'b0;
    end else begin
      change_law_q <= job_next && (next_law == LAW_PI || next_law == LAW_DEADBEAT);
      change_shadow_q <= events.apply_next[AXIS];
      job_apply_q <= (mode.async_enable ? events.apply_next[AXIS] : fire_apply) && !cfg.apply[AXIS];
    end
  end

  // distances to the next zero and period vertex
  // Off the vertices they come from the registered carrier and at a vertex they are multiples of the
  // new P, so that no adder follows the load decision.
  sid_time_t next_to_zero;
  sid_time_t next_to_top;
  sid_time_t period_next_t;
  sid_time_t half_up_next;

  for (genvar i = 0; i < SOURCES; i++) begin : g_half_up
    assign half_up_candidate[i] = half_up(period_candidate[i]);
  end

  assign period_next_t = sid_time_t'(period_d);
  always_comb begin
    unique case (period_source)
      PERIOD_SHADOW: half_up_next = half_up_candidate[PERIOD_SHADOW];
      PERIOD_ACTIVE: half_up_next = half_up_candidate[PERIOD_ACTIVE];
      default: half_up_next = half_up_candidate[PERIOD_HOLD];
    endcase
  end

  // a restart cycle issues no event, so its distances are never used
  always_comb begin
    sid_time_t period_t;
    sid_time_t count_t;
    period_t = sid_time_t'(period_q);
    count_t  = sid_time_t'(count_q);
    if (!rising_q && count_q <= sid_period_t'(1)) begin
      next_to_zero = period_next_t << 1;
      next_to_top  = period_next_t;
    end else if (turning_q) begin
      next_to_zero = period_next_t;
      next_to_top  = period_next_t << 1;
    end else if (rising_q) begin
      next_to_zero = (period_t << 1) + ~count_t;
      next_to_top  = period_t + ~count_t;
    end else begin
      next_to_zero = count_t - sid_time_t'(1);
      next_to_top  = count_t + period_t - sid_time_t'(1);
    end
  end

  // deadline of the job event being issued
  always_comb begin
    if (mode.async_enable) begin
      deadline_d = sid_time_t'(prm_timer);
    end else if (mode.load_mode == LOAD_IMMEDIATE) begin
      unique case (mode.sample_mode)
        SMP_ZERO, SMP_PERIOD: deadline_d = period_next_t << 1;
        SMP_BOTH: deadline_d = period_next_t;
        default: begin
          deadline_d = (fire_kind == POINT_ZERO || fire_kind == POINT_FALL_MID) ?
              (period_next_t >> 1) : half_up_next;
        end
      endcase
    end else if (mode.load_mode == LOAD_ZERO) begin
      deadline_d = next_to_zero;
    end else if (mode.load_mode == LOAD_PERIOD) begin
      deadline_d = next_to_top;
    end else begin
      // the nearer vertex is the one the carrier is heading for
      deadline_d = rising_d ? next_to_top : next_to_zero;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sample_event_q <= 1'b0;
      job_event_q <= 1'b0;
      deadline_q <= '0;
    end else begin
      sample_event_q <= fire && events_on;
      job_event_q <= (mode.async_enable ? (timer_wrap && !cfg.restart) : fire) && events_on;
      deadline_q <= deadline_d;
    end
  end

  // reference stage and compare shadow
  sid_period_t shadow_compare[NUM_LEGS];
  logic shadow_hyst;
  logic [DEAD_W-1:0] shadow_dead_high;
  logic [DEAD_W-1:0] shadow_dead_low;
  logic [15:0] shadow_min_pulse;
  logic [DEAD_W-1:0] loaded_dead_high;
  logic [DEAD_W-1:0] loaded_dead_low;
  logic [15:0] loaded_min_pulse;
  logic shadow_resume;
  logic changeover;

  sid_pwm_ref u_ref (
      .clk_i(clk_axis_i),
      .rst_ni(rst_ni),
      .valid_i(vref.valid[AXIS]),
      .law_i(vref.law[AXIS]),
      .v_alpha_i(vref.v_alpha[AXIS]),
      .v_beta_i(vref.v_beta[AXIS]),
      .period_i(prm_period),
      .current_pos_i(comp.current_pos[AXIS]),
      .current_neg_i(comp.current_neg[AXIS]),
      .dead_high_i(dead_high),
      .dead_low_i(dead_low),
      .min_pulse_i(min_pulse),
      .amount_i(comp_amount),
      .running_i(running_q),
      .dead_high_loaded_i(loaded_dead_high),
      .dead_low_loaded_i(loaded_dead_low),
      .min_pulse_loaded_i(loaded_min_pulse),
      .changeover_i(changeover),
      .stop_i(axis_stop),
      .compare_o(shadow_compare),
      .period_o(shadow_period),
      .hyst_o(shadow_hyst),
      .resume_o(shadow_resume),
      .dead_high_o(shadow_dead_high),
      .dead_low_o(shadow_dead_low),
      .min_pulse_o(shadow_min_pulse),
      .ready_toggle_o(ready_toggle)
  );

  // the result toggles in the axis domain, so a pulse is seen once even if the clock stops
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_seen_q <= 1'b0;
    end else begin
      ready_seen_q <= ready_toggle;
    end
  end

  assign compares_ready = ready_toggle ^ ready_seen_q;

  // compares in use, dead time, on-time
  logic [GATES_PER_AXIS-1:0] request;
  logic [DEAD_W-1:0] dead_high_in_use[NUM_LEGS];
  logic [DEAD_W-1:0] dead_low_in_use[NUM_LEGS];
  logic [NUM_LEGS-1:0] started;
  logic hyst_active;
  logic changeover_start;
  sid_period_t compare_in_use[NUM_LEGS];
  sid_period_t ontime[NUM_LEGS];
  logic [NUM_LEGS-1:0] switch_state;
  sid_period_t ontime_obs[NUM_LEGS];

  assign changeover_start = change_law_q && running_q && !clear_now && hyst_active;

  // A changeover for a set that a host reset drops before its apply ends at once, because the job
  // of its carrier point then runs under the hysteresis law.
  logic set_pending_q;
  logic set_pending;
  logic set_dropped;

  assign set_pending = changeover_start ? change_shadow_q : set_pending_q;
  assign set_dropped = set_pending && !events.apply_next[AXIS] && !cfg.apply[AXIS];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      set_pending_q <= 1'b0;
    end else begin
      set_pending_q <= set_pending && events.apply_next[AXIS];
    end
  end

  sid_pwm_out u_out (
      .clk_i(clk_axis_i),
      .clk_carrier_i(clk_i),
      .rst_ni(rst_ni),
      .clock_enable_i(pm.en_axis[AXIS]),
      .rising_i(rising_q),
      .count_next_i(count_next),
      .rising_next_i(rising_next),
      .period_next_i(period_next),
      .transfer_i(transfer),
      .restart_i(cfg.restart),
      .shadow_compare_i(shadow_compare),
      .shadow_hyst_i(shadow_hyst),
      .shadow_resume_i(shadow_resume),
      .shadow_dead_high_i(shadow_dead_high),
      .shadow_dead_low_i(shadow_dead_low),
      .shadow_min_pulse_i(shadow_min_pulse),
      .running_i(running_q),
      .clear_i(clear_now),
      .stop_i(axis_stop),
      .changeover_start_i(changeover_start),
      .changeover_drop_i(set_dropped),
      .sw_valid_i(sw.valid[AXIS]),
      .sw_state_i(sw.state[AXIS]),
      .sample_event_i(sample_event_q),
      .dead_high_loaded_o(loaded_dead_high),
      .dead_low_loaded_o(loaded_dead_low),
      .min_pulse_loaded_o(loaded_min_pulse),
      .request_o(request),
      .dead_high_o(dead_high_in_use),
      .dead_low_o(dead_low_in_use),
      .started_o(started),
      .hyst_o(hyst_active),
      .changeover_o(changeover),
      .compare_o(compare_in_use),
      .ontime_o(ontime),
      .state_o(switch_state)
  );

  // on-times between the carrier points of the sample mode, for the observer
  // A phase counts only while its start bit is set, because both of its gates are off before its
  // first whole pulse.
  logic [NUM_LEGS-1:0] applied_state;

  assign applied_state = switch_state & started;

  sid_pwm_obs #(
      .SLOTS(SLOTS)
  ) u_obs (
      .clk_i(clk_axis_i),
      .rst_ni(rst_ni),
      .state_i(applied_state),
      .point_i(point_next),
      .store_i(point_next && event_delay != '0 && slot_free),
      .store_slot_i(free_index),
      .fire_i(fire),
      .fire_from_slot_i(fire_from_slot),
      .fire_slot_i(fire_slot),
      .sample_event_i(sample_event_q),
      .stop_i(axis_stop),
      .ontime_o(ontime_obs)
  );

  logic [GATES_PER_AXIS-1:0] gate_request;
  // The running flag clears only at the end of the release cycle, so the requests are held low in
  // that cycle too; otherwise the compares from before the trip reach the gates for one cycle.
  assign gate_request = (running_q && !trip.released[AXIS]) ? request : '0;

  // status counters
  logic [COUNT_W-1:0] transfers_q;
  logic [COUNT_W-1:0] lock_losses_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      transfers_q   <= '0;
      lock_losses_q <= '0;
    end else begin
      if (transfer) begin
        transfers_q <= transfers_q + COUNT_W'(1);
      end
      if (lock_lost) begin
        lock_losses_q <= lock_losses_q + COUNT_W'(1);
      end
    end
  end

  // outputs
  assign events.sample_event[AXIS] = sample_event_q;
  assign events.job_event[AXIS] = job_event_q;
  assign events.job_apply[AXIS] = job_apply_q;
  assign events.deadline[AXIS] = deadline_q;
  assign events.compares_ready[AXIS] = compares_ready;

  assign gate.request[AXIS] = gate_request;

  // the guard of the gate stage waits as long as the phase does, and uses the programmed
  // dead times while the phase requests nothing
  for (genvar k = 0; k < NUM_LEGS; k++) begin : g_dead
    assign gate.dead_high[AXIS][k] = (running_q && started[k]) ? dead_high_in_use[k] : dead_high;
    assign gate.dead_low[AXIS][k]  = (running_q && started[k]) ? dead_low_in_use[k] : dead_low;
  end

  assign sw.hyst_active[AXIS] = hyst_active;
  for (genvar k = 0; k < NUM_LEGS; k++) begin : g_ontime
    assign sw.ontime[AXIS][k] = ontime[k];
    assign sw.ontime_obs[AXIS][k] = ontime_obs[k];
  end

  assign cfg.pwm_status[AXIS][0] = {
    8'd0,
    changeover,
    shadow_full_q && period_waits,
    hyst_active,
    started,
    running_q,
    rising_q,
    count_q
  };
  assign cfg.pwm_status[AXIS][1] = {shadow_period, period_q};
  assign cfg.pwm_status[AXIS][2] = {compare_in_use[1], compare_in_use[0]};
  assign cfg.pwm_status[AXIS][3] = {16'd0, compare_in_use[2]};
  assign cfg.pwm_status[AXIS][4] = {lock_losses_q, transfers_q};
  assign cfg.pwm_status[AXIS][5] = {16'd0, dropped_q};
  assign cfg.pwm_status[AXIS][6] = '0;
  assign cfg.pwm_status[AXIS][7] = '0;

endmodule
