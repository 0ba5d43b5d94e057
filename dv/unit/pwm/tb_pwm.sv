module tb_pwm;
  import sid_pkg::*;

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int W_PHASE = CFG_PWM_FIRST;
  localparam int W_EVENT = CFG_PWM_FIRST + 1;
  localparam int W_DEAD = CFG_PWM_FIRST + 2;
  localparam int W_MIN = CFG_PWM_FIRST + 3;
  localparam int W_COMP = CFG_PWM_FIRST + 4;
  localparam int SLOTS = 4;
  localparam int LATENCY = 10;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int seed;
  int checks;

  sid_cfg_if cfg ();
  sid_event_if events ();
  sid_vref_if vref ();
  sid_comp_if comp ();
  sid_switch_if sw ();
  sid_trip_if trip ();
  sid_gate_if gate ();
  sid_pm_if pm ();
  sid_angle_if angle ();

  logic [NUM_AXES-1:0] clk_axis;

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis
    sid_clock_gate u_clock_gate (
        .clk_i(clk),
        .en_i(pm.en_axis[n]),
        .test_en_i(1'b0),
        .clk_o(clk_axis[n])
    );

    sid_pwm #(
        .AXIS(n)
    ) u_dut (
        .clk_i(clk),
        .clk_axis_i(clk_axis[n]),
        .rst_ni(rst_n),
        .cfg(cfg),
        .events(events),
        .vref(vref),
        .comp(comp),
        .sw(sw),
        .trip(trip),
        .gate(gate),
        .pm(pm),
        .angle(angle)
    );
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // reference model, written from the modulator specification

  // what the stimulus reached
  int cov_zero;
  int cov_full;
  int cov_suppress_high;
  int cov_suppress_low;
  int cov_comp_pos;
  int cov_comp_neg;
  int cov_comp_none;
  int cov_deferred;
  int cov_flip;
  int cov_lost;
  int cov_lost_transfer;
  int cov_skipped;
  int cov_period_wait;
  int cov_hold;
  int cov_release;
  int cov_changeover;
  int cov_guard;
  int cov_late_take;
  int cov_resume;
  int cov_early_marked;
  int cov_dropped;
  int cov_drop_end;
  int cov_start_take;
  int cov_changeover_ontime;

  typedef struct {
    int dead_high;
    int dead_low;
    int min_pulse;
  } setting_t;

  typedef struct {
    int left;
    int compare[3];
    int period;
    bit hyst;
    bit resume;
    setting_t setting;
  } reference_t;

  typedef struct {
    longint due;
    int kind;
    bit apply;
    int obs[3];
    bit obs_known;
  } pending_t;

  // carrier and gate enable, clk_i
  int m_count[NUM_AXES];
  bit m_rising[NUM_AXES];
  int m_period[NUM_AXES];
  bit m_running[NUM_AXES];
  bit m_full[NUM_AXES];
  bit m_outstanding[NUM_AXES];
  int m_transfers[NUM_AXES];
  int m_lock_losses[NUM_AXES];
  int m_timer[NUM_AXES];
  pending_t m_due[NUM_AXES][$];
  longint m_now;

  // axis domain
  reference_t m_pipe[NUM_AXES][$];
  int m_shadow[NUM_AXES][3];
  int m_shadow_period[NUM_AXES];
  bit m_shadow_hyst[NUM_AXES];
  bit m_shadow_resume[NUM_AXES];
  bit m_changeover[NUM_AXES];
  bit m_change_law[NUM_AXES];
  bit m_change_shadow[NUM_AXES];
  bit m_set_pending[NUM_AXES];
  bit m_compare_seen[NUM_AXES];
  bit m_guard[NUM_AXES][3];
  bit m_holding[NUM_AXES][3];
  int m_on_run[NUM_AXES][3];
  setting_t m_shadow_setting[NUM_AXES];
  setting_t m_loaded[NUM_AXES];
  bit m_leave[NUM_AXES];
  bit m_hold[NUM_AXES][3];
  int m_dead_high[NUM_AXES][3];
  int m_dead_low[NUM_AXES][3];
  int m_dead_high_next[NUM_AXES][3];
  int m_dead_low_next[NUM_AXES][3];
  int m_target[NUM_AXES][3];
  int m_use[NUM_AXES][3];
  bit m_pending[NUM_AXES][3];
  bit m_held[NUM_AXES][3];
  bit m_lock[NUM_AXES][3];
  bit m_started[NUM_AXES][3];
  bit m_last[NUM_AXES][3];
  int m_run[NUM_AXES][3];
  bit [5:0] m_request[NUM_AXES];
  bit m_hyst[NUM_AXES];
  bit [2:0] m_state[NUM_AXES];
  int m_acc[NUM_AXES][3];
  int m_ontime[NUM_AXES][3];

  // observer on-times: counts since the last carrier point, the counts of the event about to be
  // given, and the counts shown; counts that a stopped axis clock never wrote are unknown
  int m_obs_acc[NUM_AXES][3];
  int m_obs_pending[NUM_AXES][3];
  bit m_obs_pending_known[NUM_AXES];
  int m_ontime_obs[NUM_AXES][3];
  bit m_ontime_obs_known[NUM_AXES];
  int cov_obs_checks;
  int cov_obs_unknown;
  int cov_angle_drop;

  // an edge of the axis clock with the axis disabled or parked clears the reference stage and the
  // counts, so a slot not written since holds zeros
  bit m_stopped[NUM_AXES];
  int cov_stop_drops;

  // expected outputs in the current cycle
  bit e_sample[NUM_AXES];
  bit e_job[NUM_AXES];
  int e_deadline[NUM_AXES];
  bit e_ready[NUM_AXES];
  bit e_job_apply[NUM_AXES];

  function automatic int clamp_period(input int value);
    return (value < 16) ? 16 : value;
  endfunction

  function automatic int prm_period(input int n);
    return clamp_period(int'(cfg.prm[n][PRM_PERIOD][15:0]));
  endfunction

  function automatic sid_prm_mode_t prm_mode(input int n);
    return sid_prm_mode_t'(cfg.prm[n][PRM_MODE]);
  endfunction

  function automatic bit high_state(input int count, input bit rising, input int period,
                                    input int compare);
    int x;
    x = rising ? count : 2 * period - count;
    return x < compare || x >= 2 * period - compare;
  endfunction

  function automatic bit extreme(input int compare, input int period);
    return compare == 0 || compare >= period;
  endfunction

  // compares from v_alpha, v_beta as the specification states them
  function automatic int pulse_limit(input int dead, input int min_pulse, input int dead_old,
                                     input int min_old);
    int across;
    across = dead_old + 2 * min_pulse - min_old;
    return (across > dead + min_pulse) ? across : dead + min_pulse;
  endfunction

  task automatic reference_compares(input int n, input int alpha, input int beta, input int period,
                                    input bit [2:0] pos, input bit [2:0] neg, input setting_t old,
                                    output int compare[3]);
    longint s;
    longint v[3];
    longint hi;
    longint lo;
    longint d;
    longint c;
    longint amount;
    int dead_high;
    int dead_low;
    int min_pulse;
    int high_limit;
    int low_limit;
    dead_high = int'(cfg.cfg[n][W_DEAD][7:0]);
    dead_low = int'(cfg.cfg[n][W_DEAD][15:8]);
    min_pulse = int'(cfg.cfg[n][W_MIN][15:0]);
    amount = longint'(cfg.cfg[n][W_COMP][7:0]);
    s = (longint'(113512) * beta + 16384) >>> 15;
    v[0] = 4 * longint'(alpha);
    v[1] = s - 2 * longint'(alpha);
    v[2] = -s - 2 * longint'(alpha);
    hi = v[0];
    lo = v[0];
    for (int k = 1; k < 3; k++) begin
      if (v[k] > hi) hi = v[k];
      if (v[k] < lo) lo = v[k];
    end
    high_limit = pulse_limit(dead_high, min_pulse, old.dead_high, old.min_pulse);
    low_limit  = pulse_limit(dead_low, min_pulse, old.dead_low, old.min_pulse);
    for (int k = 0; k < 3; k++) begin
      d = (2 * v[k] + 131072 - hi - lo) >>> 1;
      if (d < 0) d = 0;
      if (d > 131072) d = 131072;
      c = d * longint'(period) + 65536;
      if (amount != 0 && pos[k]) cov_comp_pos++;
      else if (amount != 0 && neg[k]) cov_comp_neg++;
      else if (amount != 0) cov_comp_none++;
      if (pos[k]) c += amount * 131072;
      else if (neg[k]) c -= amount * 131072;
      c = c >>> 17;
      if (c < 0) c = 0;
      if (c > longint'(period)) c = longint'(period);
      if (c > 0 && 2 * c < longint'(high_limit)) begin
        cov_suppress_high++;
        c = 0;
      end else if (c < longint'(period) && 2 * (longint'(period) - c) < longint'(low_limit)) begin
        cov_suppress_low++;
        c = longint'(period);
      end
      compare[k] = int'(c);
      if (c == 0) cov_zero++;
      if (c == longint'(period)) cov_full++;
    end
  endtask

  task automatic model_reset(input int n);
    int period;
    int phase;
    period = prm_period(n);
    phase  = int'(cfg.cfg[n][W_PHASE][16:0]);
    if (phase >= 2 * period) phase = 0;
    m_rising[n] = phase < period;
    m_count[n] = m_rising[n] ? phase : 2 * period - phase;
    m_period[n] = period;
    m_running[n] = 0;
    m_full[n] = 0;
    m_outstanding[n] = 0;
    m_transfers[n] = 0;
    m_lock_losses[n] = 0;
    m_timer[n] = 0;
    m_due[n].delete();
    m_pipe[n].delete();
    m_shadow_period[n] = 0;
    m_shadow_hyst[n] = 0;
    m_shadow_resume[n] = 0;
    m_changeover[n] = 0;
    m_change_law[n] = 0;
    m_change_shadow[n] = 0;
    m_set_pending[n] = 0;
    m_compare_seen[n] = 0;
    m_shadow_setting[n] = '{0, 0, 0};
    m_loaded[n] = '{0, 0, 0};
    m_leave[n] = 0;
    m_request[n] = '0;
    m_hyst[n] = 0;
    m_state[n] = '0;
    for (int k = 0; k < 3; k++) begin
      m_shadow[n][k] = 0;
      m_target[n][k] = 0;
      m_use[n][k] = 0;
      m_pending[n][k] = 0;
      m_held[n][k] = 0;
      m_lock[n][k] = 0;
      m_started[n][k] = 0;
      m_last[n][k] = 0;
      m_run[n][k] = 0;
      m_hold[n][k] = 0;
      m_dead_high[n][k] = 0;
      m_dead_low[n][k] = 0;
      m_dead_high_next[n][k] = 0;
      m_dead_low_next[n][k] = 0;
      m_acc[n][k] = 0;
      m_ontime[n][k] = 0;
      m_obs_acc[n][k] = 0;
      m_obs_pending[n][k] = 0;
      m_ontime_obs[n][k] = 0;
      m_guard[n][k] = 0;
      m_holding[n][k] = 0;
      m_on_run[n][k] = 0;
    end
    m_obs_pending_known[n] = 1;
    m_ontime_obs_known[n] = 1;
    m_stopped[n] = 0;
    e_job_apply[n] = 0;
    e_sample[n] = 0;
    e_job[n] = 0;
    e_deadline[n] = 0;
    e_ready[n] = 0;
  endtask

  task automatic model_step(input int n);
    sid_prm_mode_t mode;
    bit enable;
    bit en;
    bit ready;
    bit job;
    bit lost;
    bit skipped;
    bit clear;
    bit zero_next;
    bit top_next;
    bit vertex_next;
    bit period_vertex;
    bit rise_mid;
    bit fall_mid;
    bit load_vertex;
    bit load_now;
    bit transfer;
    bit point;
    int kind;
    int delay;
    int period_next;
    int count_next;
    bit rising_next;
    int active;
    bit fire;
    int fire_kind;
    bit tick;
    int timer_period;
    int half;
    int to_zero;
    int to_top;
    bit vertex;
    int dead_high;
    int dead_low;
    bit [5:0] request_next;
    bit sample_now;
    bit fire_apply;
    bit job_next;
    bit start_changeover;
    bit set_pending;
    bit set_dropped;
    sid_law_e next_law;
    sid_prm_mode_t shadow_mode;
    bit fire_from_due;
    int fire_obs[3];
    bit fire_obs_known;
    int fire_count;
    bit pushed;
    int closed[3];
    bit stop;

    mode = prm_mode(n);
    enable = cfg.axis_enable[n];
    en = pm.en_axis[n];
    ready = e_ready[n];
    job = e_job[n];
    sample_now = e_sample[n];
    delay = int'(cfg.cfg[n][W_EVENT][15:0]);
    timer_period = clamp_period(int'(cfg.prm[n][PRM_TIMER][15:0]));
    dead_high = int'(cfg.cfg[n][W_DEAD][7:0]);
    dead_low = int'(cfg.cfg[n][W_DEAD][15:8]);

    // a job event without new compares leaves the gates running; a loss of lock stops them, and
    // so does an angle that is not valid
    skipped = job && m_outstanding[n] && !ready;
    if (skipped && m_running[n]) cov_skipped++;
    lost = cfg.evt_lock_lost[n];
    if (lost && m_running[n]) cov_lost++;
    if (lost) m_lock_losses[n]++;
    if (!angle.valid[n] && m_running[n]) cov_angle_drop++;
    clear = !enable || pm.parked || !en || trip.released[n] || lost || !angle.valid[n];

    // next carrier position
    zero_next = 0;
    top_next = 0;
    if (cfg.restart) begin
      int phase;
      phase = int'(cfg.cfg[n][W_PHASE][16:0]);
      if (phase >= 2 * m_period[n]) phase = 0;
      rising_next = phase < m_period[n];
      count_next = rising_next ? phase : 2 * m_period[n] - phase;
      zero_next = rising_next && count_next == 0;
      top_next = !rising_next && count_next == m_period[n];
    end else if (m_rising[n]) begin
      top_next = m_count[n] == m_period[n] - 1;
      rising_next = !top_next;
      count_next = m_count[n] + 1;
    end else begin
      zero_next   = m_count[n] == 1;
      rising_next = zero_next;
      count_next  = m_count[n] - 1;
    end
    vertex_next = zero_next || top_next;

    case (mode.load_mode)
      LOAD_ZERO: load_vertex = zero_next;
      LOAD_PERIOD: load_vertex = top_next;
      LOAD_BOTH: load_vertex = vertex_next;
      default: load_vertex = 0;
    endcase
    // compares for a new P load only at a zero vertex, whatever the load mode
    if (m_shadow_period[n] != m_period[n]) begin
      load_now = zero_next && !cfg.restart;
      if ((m_full[n] || ready) && !clear && en && !load_now) cov_period_wait++;
    end else begin
      load_now = load_vertex || mode.load_mode == LOAD_IMMEDIATE;
    end
    transfer = (m_full[n] || ready) && !clear && en && load_now;
    if (lost && (m_full[n] || ready) && en && load_now) begin
      cov_lost_transfer++;
    end
    if (transfer) m_transfers[n]++;

    // a restart keeps P, also on a vertex
    period_vertex = vertex_next && !cfg.restart;
    if (transfer && period_vertex) period_next = m_shadow_period[n];
    else if (!m_running[n] && zero_next && !cfg.restart) period_next = prm_period(n);
    else period_next = m_period[n];
    if (top_next && !cfg.restart) count_next = period_next;

    // carrier points and delayed events
    half = m_period[n] / 2;
    rise_mid = rising_next && !zero_next && count_next == half;
    fall_mid = !rising_next && !top_next && count_next == half;
    kind = top_next ? 2 : rise_mid ? 1 : fall_mid ? 3 : 0;
    case (mode.sample_mode)
      SMP_ZERO: point = zero_next;
      SMP_PERIOD: point = top_next;
      SMP_BOTH: point = vertex_next;
      default: point = vertex_next || rise_mid || fall_mid;
    endcase
    fire = point && delay == 0;
    fire_kind = kind;
    fire_apply = events.apply_next[n];
    fire_from_due = 0;
    fire_obs_known = 1;
    fire_count = 0;
    for (int i = 0; i < m_due[n].size(); i++) begin
      if (m_due[n][i].due == m_now + 1) begin
        fire_kind = m_due[n][i].kind;
        fire_apply = m_due[n][i].apply;
        fire = 1;
        fire_from_due = 1;
        fire_obs = m_due[n][i].obs;
        fire_obs_known = m_due[n][i].obs_known;
        fire_count++;
      end
    end
    // two delays that run out together (after a change of the delay) give one event
    if (fire_count > 1) fire_obs_known = 0;
    // a restart drops the pending events and its own cycle is no carrier point
    if (cfg.restart) begin
      point = 0;
      fire  = 0;
      m_due[n].delete();
    end
    active = 0;
    for (int i = 0; i < m_due[n].size(); i++) if (m_due[n][i].due > m_now) active++;
    for (int i = m_due[n].size() - 1; i >= 0; i--) begin
      if (m_due[n][i].due <= m_now + 1) m_due[n].delete(i);
    end
    if (cfg.apply[n]) begin
      for (int i = 0; i < m_due[n].size(); i++) begin
        if (m_due[n][i].apply && m_due[n][i].due > m_now + 1) cov_early_marked++;
        m_due[n][i].apply = 0;
      end
      if (fire && fire_apply) cov_early_marked++;
    end
    pushed = 0;
    if (point && delay != 0 && active < SLOTS) begin
      pending_t p;
      p.due   = m_now + 1 + delay;
      p.kind  = kind;
      p.apply = events.apply_next[n];
      p.obs_known = 0;
      m_due[n].push_back(p);
      pushed = 1;
    end

    tick = !cfg.restart && m_timer[n] + 1 >= timer_period;
    m_timer[n] = cfg.restart ? 0 : (m_timer[n] + 1 >= timer_period) ? 0 : m_timer[n] + 1;

    // the law of the coming job, taken before its carrier point (or timer event)
    job_next = mode.async_enable ? tick : point && (delay == 0 || active < SLOTS);
    shadow_mode = sid_prm_mode_t'(cfg.prm_shadow[n][PRM_MODE]);
    next_law = events.apply_next[n] ? shadow_mode.law : mode.law;
    start_changeover = m_change_law[n] && m_running[n] && !clear && m_hyst[n];
    m_change_law[n] = job_next && (next_law == LAW_PI || next_law == LAW_DEADBEAT);

    // a set dropped before its apply ends the changeover started for it
    set_pending = start_changeover ? m_change_shadow[n] : m_set_pending[n];
    set_dropped = set_pending && !events.apply_next[n] && !cfg.apply[n];
    if (set_dropped) cov_dropped++;
    m_set_pending[n] = set_pending && events.apply_next[n];
    m_change_shadow[n] = events.apply_next[n];

    // axis domain
    vertex = (m_rising[n] && m_count[n] == 0) || (!m_rising[n] && m_count[n] == m_period[n]);
    e_ready[n] = 0;
    stop = !enable || pm.parked;
    if (en) begin
      if (stop && (vref.valid[n] || m_pipe[n].size() > 0)) cov_stop_drops++;
      if (stop) m_pipe[n].delete();
      if (vref.valid[n] && !stop) begin
        reference_t r;
        bit hyst_law;
        hyst_law = vref.law[n] == LAW_HYST_VAR || vref.law[n] == LAW_HYST_LIM;
        r.setting.dead_high = int'(cfg.cfg[n][W_DEAD][7:0]);
        r.setting.dead_low = int'(cfg.cfg[n][W_DEAD][15:8]);
        r.setting.min_pulse = int'(cfg.cfg[n][W_MIN][15:0]);
        reference_compares(n, int'(vref.v_alpha[n]), int'(vref.v_beta[n]), prm_period(n),
                           comp.current_pos[n], comp.current_neg[n],
                           m_running[n] ? m_loaded[n] : r.setting, r.compare);
        r.left   = LATENCY;
        r.period = prm_period(n);
        r.hyst   = hyst_law;
        r.resume = hyst_law && m_compare_seen[n];
        m_pipe[n].push_back(r);
      end
      m_compare_seen[n] = m_changeover[n] && !stop && (m_compare_seen[n] ||
                                              (vref.valid[n] && vref.law[n] != LAW_HYST_VAR &&
                                               vref.law[n] != LAW_HYST_LIM));

      for (int k = 0; k < 3; k++) begin
        bit same;
        bit flip;
        bit take;
        int compare;
        bit state;
        bit carrier;
        bit hold;
        bit release_now;
        bit start;
        bit started_next;
        int run_next;
        bit follow;
        bit state_request;
        bit allowed;
        bit guarded;
        bit intended;
        int dead_high_next;
        int dead_low_next;
        bit started_now;
        started_now = m_started[n][k];
        same = high_state(m_count[n], m_rising[n], m_period[n], m_use[n][k]) ==
            high_state(m_count[n], m_rising[n], m_period[n], m_target[n][k]);
        flip = vertex && m_held[n][k] && extreme(m_use[n][k], m_period[n]) &&
            extreme(m_target[n][k], m_period[n]);
        hold = m_hold[n][k] || (m_leave[n] && m_started[n][k]);
        // leaving hysteresis, a state ends only with no pulse or a whole one at the gate
        follow = !m_hyst[n] || m_changeover[n];
        state_request = m_last[n][k] ? m_request[n][2*k] : m_request[n][2*k+1];
        allowed = !state_request || m_on_run[n][k] >= m_loaded[n].min_pulse;
        guarded = (m_changeover[n] || m_guard[n][k]) && !allowed;
        if (guarded && m_running[n]) cov_guard++;
        take = m_pending[n][k] && !guarded && (!m_started[n][k] ||
                                               (m_hyst[n] && !m_changeover[n]) || m_leave[n] ||
                                   (!m_hold[n][k] && (!m_lock[n][k] || vertex) && (same || flip)));
        if (take && m_changeover[n]) cov_late_take++;
        compare = take ? m_target[n][k] : m_use[n][k];
        if (take && m_started[n][k] && !same) cov_flip++;
        if (m_pending[n][k] && !take && m_started[n][k] && m_target[n][k] != m_use[n][k]) begin
          cov_deferred++;
        end
        carrier = high_state(m_count[n], m_rising[n], m_period[n], compare);
        release_now = (extreme(compare, m_period[n]) && (carrier == m_last[n][k] || vertex)) ||
            (m_count[n] == compare && m_rising[n] != m_last[n][k]);
        if (hold && !m_hyst[n]) begin
          if (release_now) cov_release++;
          else cov_hold++;
        end
        if (!follow) intended = m_state[n][k];
        else if (hold && !release_now) intended = m_last[n][k];
        else intended = carrier;
        state = guarded ? m_last[n][k] : intended;
        if (m_hyst[n]) start = 1;
        else if (compare == 0) start = m_rising[n] && m_count[n] == 0;
        else if (compare >= m_period[n]) start = !m_rising[n] && m_count[n] == m_period[n];
        else start = !m_rising[n] && m_count[n] == compare;
        started_next = m_running[n] && (m_started[n][k] || start);
        run_next = (state != m_last[n][k]) ? 0 : (m_run[n][k] == 255) ? 255 : m_run[n][k] + 1;
        if (take) begin
          m_dead_high_next[n][k] = m_loaded[n].dead_high;
          m_dead_low_next[n][k]  = m_loaded[n].dead_low;
        end
        // dead times come into use at an edge, and follow the taken compares before the start
        dead_high_next = (state != m_last[n][k] || !m_started[n][k]) ? m_dead_high_next[n][k] :
            m_dead_high[n][k];
        dead_low_next = (state != m_last[n][k] || !m_started[n][k]) ? m_dead_low_next[n][k] :
            m_dead_low[n][k];
        request_next[2*k] = started_next && state &&
            (m_request[n][2*k] || run_next >= dead_high_next);
        request_next[2*k+1] = started_next && !state &&
            (m_request[n][2*k+1] || run_next >= dead_low_next);

        if (cfg.restart && follow) m_hold[n][k] = m_started[n][k];
        else m_hold[n][k] = started_next && hold && !release_now && follow;
        m_guard[n][k] = m_running[n] && !clear &&
            (m_changeover[n] || (transfer && m_shadow_hyst[n] && !m_hyst[n]) ||
             (m_guard[n][k] && !(state != m_last[n][k] && !m_holding[n][k])));
        m_holding[n][k] = guarded && intended != m_last[n][k];
        if (!(request_next[2*k] || request_next[2*k+1])) m_on_run[n][k] = 0;
        else if (state != m_last[n][k]) m_on_run[n][k] = 1;
        else if (m_on_run[n][k] < 65535) m_on_run[n][k]++;
        if (transfer) begin
          m_target[n][k]  = m_shadow[n][k];
          m_pending[n][k] = 1;
        end else if (take) begin
          m_pending[n][k] = 0;
        end
        if (vertex) m_held[n][k] = 1;
        else if (take) m_held[n][k] = 0;
        if (take && m_started[n][k] && !same && follow) m_lock[n][k] = 1;
        else if (vertex) m_lock[n][k] = 0;
        m_use[n][k] = compare;
        m_started[n][k] = started_next;
        m_last[n][k] = state;
        m_run[n][k] = run_next;
        m_dead_high[n][k] = dead_high_next;
        m_dead_low[n][k] = dead_low_next;

        if (sample_now) begin
          m_ontime[n][k] = m_acc[n][k];
          m_acc[n][k] = state;
        end else if (state && m_acc[n][k] != 65535) begin
          m_acc[n][k]++;
        end
        if (stop) m_acc[n][k] = 0;

        // observer counts close in the cycle before each carrier point
        closed[k] = (state && started_now && m_obs_acc[n][k] != 65535) ? m_obs_acc[n][k] + 1 :
            m_obs_acc[n][k];
        m_obs_acc[n][k] = (point || stop) ? 0 : closed[k];
      end

      if (sample_now) begin
        m_ontime_obs[n] = m_obs_pending[n];
        m_ontime_obs_known[n] = m_obs_pending_known[n];
      end
      if (pushed) begin
        m_due[n][$].obs = closed;
        m_due[n][$].obs_known = 1;
      end
      if (fire) begin
        m_obs_pending[n] = fire_from_due ? fire_obs : closed;
        m_obs_pending_known[n] = fire_from_due ? fire_obs_known : 1;
      end
      if (stop) begin
        foreach (m_due[n][i]) begin
          m_due[n][i].obs = '{0, 0, 0};
          m_due[n][i].obs_known = 1;
        end
        m_obs_pending[n] = '{0, 0, 0};
        m_obs_pending_known[n] = 1;
      end
      m_stopped[n] = stop;
      m_request[n] = request_next;
      m_leave[n] = transfer && m_hyst[n] && !m_shadow_hyst[n] && !m_changeover[n];
      if (start_changeover && (!transfer || m_shadow_hyst[n]) && !m_changeover[n]) begin
        cov_changeover++;
        if (transfer) cov_start_take++;
      end
      if (m_changeover[n] && transfer && m_shadow_hyst[n] && m_shadow_resume[n]) cov_resume++;
      if (set_dropped && (m_changeover[n] || start_changeover)) cov_drop_end++;
      m_changeover[n] = ((m_changeover[n] && m_running[n] && !clear &&
                          (!transfer || (m_shadow_hyst[n] && !m_shadow_resume[n]))) ||
                         (start_changeover && (!transfer || m_shadow_hyst[n]))) && !set_dropped;
      if (transfer) begin
        m_hyst[n]   = m_shadow_hyst[n];
        m_loaded[n] = m_shadow_setting[n];
      end
      if (sw.valid[n]) m_state[n] = sw.state[n];

      for (int i = 0; i < m_pipe[n].size(); i++) m_pipe[n][i].left--;
      if (m_pipe[n].size() > 0 && m_pipe[n][0].left == 0) begin
        m_shadow[n] = m_pipe[n][0].compare;
        m_shadow_period[n] = m_pipe[n][0].period;
        m_shadow_hyst[n] = m_pipe[n][0].hyst;
        m_shadow_resume[n] = m_pipe[n][0].resume;
        m_shadow_setting[n] = m_pipe[n][0].setting;
        void'(m_pipe[n].pop_front());
        e_ready[n] = 1;
      end
    end else if (pushed && m_stopped[n]) begin
      m_due[n][$].obs = '{0, 0, 0};
      m_due[n][$].obs_known = 1;
    end

    // clk_i state
    if (clear) m_running[n] = 0;
    else if (transfer) m_running[n] = 1;
    if (clear || transfer) m_full[n] = 0;
    else if (ready) m_full[n] = 1;
    if (job) m_outstanding[n] = 1;
    else if (ready || !enable || pm.parked || trip.released[n]) m_outstanding[n] = 0;

    m_count[n] = count_next;
    m_rising[n] = rising_next;
    m_period[n] = period_next;

    // outputs of the next cycle
    e_sample[n] = fire && enable && en && !pm.parked;
    e_job[n] = (mode.async_enable ? tick : fire) && enable && en && !pm.parked;
    e_job_apply[n] = (mode.async_enable ? events.apply_next[n] : fire_apply) && !cfg.apply[n];
    to_zero = m_rising[n] ? 2 * m_period[n] - m_count[n] : m_count[n];
    to_top = m_rising[n] ? m_period[n] - m_count[n] : m_count[n] + m_period[n];
    if (mode.async_enable) begin
      e_deadline[n] = timer_period;
    end else if (mode.load_mode == LOAD_IMMEDIATE) begin
      case (mode.sample_mode)
        SMP_ZERO, SMP_PERIOD: e_deadline[n] = 2 * m_period[n];
        SMP_BOTH: e_deadline[n] = m_period[n];
        default:
        e_deadline[n] = (fire_kind == 0 || fire_kind == 3) ? m_period[n] / 2 :
            m_period[n] - m_period[n] / 2;
      endcase
    end else if (mode.load_mode == LOAD_ZERO) begin
      e_deadline[n] = to_zero;
    end else if (mode.load_mode == LOAD_PERIOD) begin
      e_deadline[n] = to_top;
    end else begin
      e_deadline[n] = (to_zero < to_top) ? to_zero : to_top;
    end
  endtask

  always @(posedge clk) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      if (!rst_n) model_reset(n);
      else model_step(n);
    end
    m_now = rst_n ? m_now + 1 : 0;
  end

  // comparison with the design, in the middle of each cycle

  bit check_enable;
  int report_limit;

  task automatic mismatch(input int n, input string what, input longint got, input longint want);
    errors++;
    if (report_limit > 0) begin
      report_limit--;
      $display("cycle %0d axis %0d: %s is %0d, expected %0d", cycle, n, what, got, want);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && check_enable) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        bit [5:0] want_request;
        // requests are held low in the cycle of a release, as while the running flag is low
        want_request = (m_running[n] && !trip.released[n]) ? m_request[n] : '0;
        checks++;
        if (gate.request[n] !== want_request) mismatch(n, "request", gate.request[n], want_request);
        if (cfg.pwm_status[n][0][17] !== m_running[n]) begin
          mismatch(n, "running", cfg.pwm_status[n][0][17], m_running[n]);
        end
        // the gate stage's guard gets each started phase's dead times, CFG_PWM_DEAD otherwise
        for (int k = 0; k < 3; k++) begin
          int want_high;
          int want_low;
          bit in_use;
          in_use = m_running[n] && m_started[n][k];
          want_high = in_use ? m_dead_high[n][k] : int'(cfg.cfg[n][W_DEAD][7:0]);
          want_low = in_use ? m_dead_low[n][k] : int'(cfg.cfg[n][W_DEAD][15:8]);
          if (int'(gate.dead_high[n][k]) != want_high) begin
            mismatch(n, $sformatf("guard dead_high %0d", k), gate.dead_high[n][k], want_high);
          end
          if (int'(gate.dead_low[n][k]) != want_low) begin
            mismatch(n, $sformatf("guard dead_low %0d", k), gate.dead_low[n][k], want_low);
          end
        end
        if (events.sample_event[n] !== e_sample[n]) begin
          mismatch(n, "sample_event", events.sample_event[n], e_sample[n]);
        end
        if (events.job_event[n] !== e_job[n])
          mismatch(n, "job_event", events.job_event[n], e_job[n]);
        if (e_job[n] && events.job_apply[n] !== e_job_apply[n]) begin
          mismatch(n, "job_apply", events.job_apply[n], e_job_apply[n]);
        end
        if (cfg.pwm_status[n][0][23] !== m_changeover[n]) begin
          mismatch(n, "changeover", cfg.pwm_status[n][0][23], m_changeover[n]);
        end
        if (e_job[n] && events.deadline[n] !== sid_time_t'(e_deadline[n])) begin
          mismatch(n, "deadline", events.deadline[n], e_deadline[n]);
        end
        if (events.compares_ready[n] !== e_ready[n]) begin
          mismatch(n, "compares_ready", events.compares_ready[n], e_ready[n]);
        end
        if (cfg.pwm_status[n][0][15:0] !== m_count[n][15:0]) begin
          mismatch(n, "carrier", cfg.pwm_status[n][0][15:0], m_count[n]);
        end
        if (cfg.pwm_status[n][1][15:0] !== m_period[n][15:0]) begin
          mismatch(n, "period", cfg.pwm_status[n][1][15:0], m_period[n]);
        end
        if (cfg.pwm_status[n][4][15:0] !== m_transfers[n][15:0]) begin
          mismatch(n, "transfer count", cfg.pwm_status[n][4][15:0], m_transfers[n][15:0]);
        end
        if (cfg.pwm_status[n][4][31:16] !== m_lock_losses[n][15:0]) begin
          mismatch(n, "lock loss count", cfg.pwm_status[n][4][31:16], m_lock_losses[n][15:0]);
        end
        // the on-time words change only in the cycle after a sample event
        if (pm.en_axis[n]) begin
          for (int k = 0; k < 3; k++) begin
            if (sw.ontime[n][k] !== m_ontime[n][k][15:0]) begin
              mismatch(n, $sformatf("ontime[%0d]", k), sw.ontime[n][k], m_ontime[n][k]);
            end
          end
        end
        if (pm.en_axis[n] && m_ontime_obs_known[n]) begin
          cov_obs_checks++;
          for (int k = 0; k < 3; k++) begin
            if (sw.ontime_obs[n][k] !== m_ontime_obs[n][k][15:0]) begin
              mismatch(n, $sformatf("ontime_obs[%0d]", k), sw.ontime_obs[n][k],
                       m_ontime_obs[n][k]);
            end
          end
        end else begin
          cov_obs_unknown++;
        end
      end
    end
  end

  // pulse and edge monitors on the requests

  bit pulse_check;
  int pulse_floor[NUM_AXES];
  int gap_floor_high[NUM_AXES];
  int gap_floor_low[NUM_AXES];
  int gap_checks;
  int near_min_pulses;
  longint settings_changed[NUM_AXES];
  int min_before[NUM_AXES];
  int dead_high_before[NUM_AXES];
  int dead_low_before[NUM_AXES];
  longint off_since[NUM_AXES][6];
  longint running_cycles;
  longint loads;
  bit [15:0] last_transfers[NUM_AXES];
  longint pulse_quiet_until;
  int pulse_checks;
  int high_edges[NUM_AXES][3];
  longint last_edge[NUM_AXES][6];
  bit [5:0] last_request[NUM_AXES];

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        last_request[n] = '0;
        last_transfers[n] = '0;
        for (int g = 0; g < 6; g++) begin
          last_edge[n][g] = -1;
          off_since[n][g] = cycle;
        end
      end
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        int min_pulse;
        int dead[2];
        bit running;
        running = cfg.pwm_status[n][0][17];
        min_pulse = pulse_floor[n];
        dead[0]   = gap_floor_high[n];
        dead[1]   = gap_floor_low[n];
        for (int g = 0; g < 6; g++) begin
          bit now;
          now = gate.request[n][g];
          // every turn-on follows the other gate of its leg by the dead time
          if (now && !last_request[n][g] && pulse_check) begin
            gap_checks++;
            if (cycle - off_since[n][g^1] < dead[g%2]) begin
              mismatch(n, $sformatf("dead time before gate %0d", g), cycle - off_since[n][g^1],
                       dead[g%2]);
            end
          end
          if (!now && last_request[n][g]) off_since[n][g] = cycle;
          if (now != last_request[n][g]) begin
            // a pulse that ends while the axis runs must be as wide as the minimum
            if (pulse_check && cycle > pulse_quiet_until && !now && running &&
                last_edge[n][g] >= 0) begin
              pulse_checks++;
              if (cycle - last_edge[n][g] < min_pulse + 8) near_min_pulses++;
              if (cycle - last_edge[n][g] < min_pulse) begin
                mismatch(n, $sformatf("pulse width of gate %0d", g), cycle - last_edge[n][g],
                         min_pulse);
              end
            end
            last_edge[n][g] = now ? cycle : -1;
          end
          if (!running) last_edge[n][g] = -1;
        end
        last_request[n] = gate.request[n];
        if (running) running_cycles++;
        if (running && cfg.pwm_status[n][4][15:0] != last_transfers[n]) loads++;
        last_transfers[n] = cfg.pwm_status[n][4][15:0];
      end
    end
  end

  // The gate enable falls with angle.valid: no request in a cycle after one with the angle not
  // valid, and the running flag rises again only at compares ready after the last such cycle.
  bit [NUM_AXES-1:0] angle_fresh;
  bit [NUM_AXES-1:0] angle_low_before;
  bit [NUM_AXES-1:0] running_before;
  int angle_returns;

  always @(negedge clk) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      bit running;
      running = cfg.pwm_status[n][0][17];
      if (!rst_n) begin
        angle_fresh[n] = 0;
        angle_low_before[n] = 0;
      end else begin
        if (angle_low_before[n] && (gate.request[n] != '0 || running)) begin
          mismatch(n, "requests or running flag after a cycle without a valid angle",
                   gate.request[n], 0);
        end
        if (running && !running_before[n] && !angle_fresh[n]) begin
          mismatch(n, "running flag set by compares from before the angle returned", 1, 0);
        end
        if (running && !running_before[n]) angle_returns++;
        if (!angle.valid[n]) angle_fresh[n] = 0;
        else if (events.compares_ready[n]) angle_fresh[n] = 1;
        angle_low_before[n] = !angle.valid[n];
      end
      running_before[n] = running;
    end
  end

  // Observer on-times counted here from the carrier and the compares in use, for runs with a
  // fixed reference where the switching state is the carrier against the compare: the counts of
  // the interval that ends at the carrier point of each sample event show in the cycle after it.
  bit obs_watch;
  int obs_watch_checks;
  int obs_round;
  int obs_round_checks[15];
  int obs_acc[NUM_AXES][3];
  longint obs_history[NUM_AXES][longint];
  longint obs_since[NUM_AXES];
  int obs_use_before[NUM_AXES][3];
  int obs_period_before[NUM_AXES];
  bit obs_event_before[NUM_AXES];
  longint obs_event_cycle[NUM_AXES];

  always @(negedge clk) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      sid_prm_mode_t mode;
      int count;
      int period;
      bit rising;
      bit point;
      int use_now[3];
      int delay;
      mode = prm_mode(n);
      count = int'(cfg.pwm_status[n][0][15:0]);
      rising = cfg.pwm_status[n][0][16];
      period = int'(cfg.pwm_status[n][1][15:0]);
      use_now[0] = int'(cfg.pwm_status[n][2][15:0]);
      use_now[1] = int'(cfg.pwm_status[n][2][31:16]);
      use_now[2] = int'(cfg.pwm_status[n][3][15:0]);
      delay = int'(cfg.cfg[n][W_EVENT][15:0]);

      // the counts shown one cycle after an event belong to its carrier point
      if (obs_watch && obs_event_before[n] &&
          obs_history[n].exists(obs_event_cycle[n] - delay)) begin
        longint packed_counts;
        packed_counts = obs_history[n][obs_event_cycle[n] - delay];
        obs_watch_checks++;
        obs_round_checks[obs_round]++;
        for (int k = 0; k < 3; k++) begin
          int want;
          want = int'((packed_counts >> (k * 16)) & 65535);
          checks++;
          if (int'(sw.ontime_obs[n][k]) != want) begin
            mismatch(n, $sformatf("ontime_obs[%0d] against the count of the testbench", k),
                     sw.ontime_obs[n][k], want);
          end
        end
      end
      obs_event_before[n] = events.sample_event[n];
      obs_event_cycle[n] = cycle;

      if (!obs_watch || !rst_n || !pm.en_axis[n]) begin
        obs_since[n] = -1;
        obs_history[n].delete();
        continue;
      end
      // an interval in which the compares or P changed, or hysteresis ran, is not counted
      if (period != obs_period_before[n] || cfg.pwm_status[n][0][21] ||
          use_now[0] != obs_use_before[n][0] || use_now[1] != obs_use_before[n][1] ||
          use_now[2] != obs_use_before[n][2]) begin
        obs_since[n] = -1;
      end
      obs_period_before[n] = period;
      obs_use_before[n] = use_now;
      unique case (mode.sample_mode)
        SMP_ZERO: point = rising && count == 0;
        SMP_PERIOD: point = !rising && count == period;
        SMP_BOTH: point = (rising && count == 0) || (!rising && count == period);
        default: begin
          point = (rising && count == 0) || (!rising && count == period) ||
              (count == period / 2);
        end
      endcase
      if (point) begin
        // only an interval watched from its first cycle is kept
        if (obs_since[n] >= 0) begin
          obs_history[n][cycle] = longint'(obs_acc[n][0]) | (longint'(obs_acc[n][1]) << 16) |
              (longint'(obs_acc[n][2]) << 32);
        end
        obs_since[n] = cycle;
        for (int k = 0; k < 3; k++) obs_acc[n][k] = 0;
      end
      for (int k = 0; k < 3; k++) begin
        obs_acc[n][k] += int'(high_state(count, rising, period, use_now[k]) &&
                              cfg.pwm_status[n][0][18+k]);
      end
    end
  end

  // Over a sample interval covered by a changeover the on-time of each phase is that of its
  // compare to within its dead time plus the minimum pulse, and one cycle for the carrier point.
  bit ontime_watch;
  bit [NUM_AXES-1:0] covered;
  bit [NUM_AXES-1:0] judge;
  longint since_event[NUM_AXES];
  int held_compare[NUM_AXES][3];
  int judged_compare[NUM_AXES][3];
  bit [NUM_AXES-1:0] event_before;

  always @(negedge clk) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      sid_prm_mode_t mode;
      bit plain;
      int use_now[3];
      mode = prm_mode(n);
      plain = ontime_watch && rst_n && mode.sample_mode == SMP_ZERO &&
          mode.load_mode == LOAD_ZERO && !mode.async_enable && cfg.cfg[n][W_EVENT][15:0] == 0;
      use_now[0] = int'(cfg.pwm_status[n][2][15:0]);
      use_now[1] = int'(cfg.pwm_status[n][2][31:16]);
      use_now[2] = int'(cfg.pwm_status[n][3][15:0]);

      // the counts of the interval that ended at the last event show one cycle after it
      if (judge[n] && event_before[n]) begin
        int bound;
        bound = int'(cfg.cfg[n][W_DEAD][7:0]);
        if (int'(cfg.cfg[n][W_DEAD][15:8]) > bound) bound = int'(cfg.cfg[n][W_DEAD][15:8]);
        bound += int'(cfg.cfg[n][W_MIN][15:0]) + 1;
        cov_changeover_ontime++;
        for (int k = 0; k < 3; k++) begin
          int want;
          int got;
          want = (judged_compare[n][k] >= m_period[n]) ? 2 * m_period[n] :
              2 * judged_compare[n][k];
          got = int'(sw.ontime[n][k]);
          checks++;
          if (got - want > bound || want - got > bound) begin
            mismatch(n, $sformatf("on-time of phase %0d over a changeover interval", k), got,
                     want);
          end
        end
      end
      if (event_before[n]) judge[n] = 0;
      event_before[n] = events.sample_event[n];

      if (!plain) begin
        covered[n] = 0;
        since_event[n] = -1;
      end else if (events.sample_event[n]) begin
        // an interval cut by a restart is not a carrier period
        if (covered[n] && since_event[n] == 2 * longint'(m_period[n]) - 1) begin
          judge[n] = 1;
          for (int k = 0; k < 3; k++) judged_compare[n][k] = held_compare[n][k];
        end
        covered[n] = 1;
        since_event[n] = 0;
      end else if (since_event[n] >= 0) begin
        since_event[n]++;
        if (!cfg.pwm_status[n][0][23] || !cfg.pwm_status[n][0][17]) covered[n] = 0;
        for (int k = 0; k < 3; k++) begin
          if (since_event[n] == 1) held_compare[n][k] = use_now[k];
          else if (use_now[k] != held_compare[n][k]) covered[n] = 0;
        end
      end
    end
  end

  // Under law changes the pulses of hysteresis are not held to the minimum, but every pulse that
  // ends in a changeover, or starts under a compare law or a changeover, is.
  bit law_pulse_check;
  int law_pulses;
  longint law_rise[NUM_AXES][6];
  bit law_rise_ok[NUM_AXES][6];
  bit [5:0] law_last[NUM_AXES];
  bit law_mode_ok[NUM_AXES];
  bit law_changeover[NUM_AXES];

  // a pulse that spans a change of MIN_PULSE is held to the smaller value
  function automatic longint law_floor(input int n);
    longint now;
    now = longint'(cfg.cfg[n][W_MIN][15:0]);
    if (cycle - settings_changed[n] < 6 * longint'(m_period[n]) + 400 && min_before[n] < now) begin
      return min_before[n];
    end
    return now;
  endfunction

  always @(negedge clk) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      bit mode_ok;
      bit running;
      running = cfg.pwm_status[n][0][17];
      mode_ok = !cfg.pwm_status[n][0][21] || cfg.pwm_status[n][0][23];
      for (int g = 0; g < 6; g++) begin
        bit now;
        now = gate.request[n][g];
        if (now && !law_last[n][g]) begin
          law_rise[n][g] = cycle;
          law_rise_ok[n][g] = mode_ok;
        end else if (!now && law_last[n][g] && law_pulse_check && running && rst_n &&
                     (law_changeover[n] || law_rise_ok[n][g])) begin
          law_pulses++;
          if (cycle - law_rise[n][g] < law_floor(n)) begin
            mismatch(n, $sformatf("pulse of gate %0d at a law change", g), cycle - law_rise[n][g],
                     law_floor(n));
          end
        end
        if (!running) law_rise_ok[n][g] = 0;
      end
      law_last[n] = gate.request[n];
      law_mode_ok[n] = mode_ok;
      law_changeover[n] = cfg.pwm_status[n][0][23];
    end
  end

  // Around a change of the settings a pulse may be formed under the old and the new values, so
  // it is held to the smaller of the two for a few carrier periods.
  always @(negedge clk) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      int min_now;
      int high_now;
      int low_now;
      min_now  = int'(cfg.cfg[n][W_MIN][15:0]);
      high_now = int'(cfg.cfg[n][W_DEAD][7:0]);
      low_now  = int'(cfg.cfg[n][W_DEAD][15:8]);
      if (!rst_n) begin
        settings_changed[n] = -1_000_000;
        min_before[n] = min_now;
        dead_high_before[n] = high_now;
        dead_low_before[n] = low_now;
      end
      if (cycle - settings_changed[n] < 6 * longint'(m_period[n]) + 400) begin
        pulse_floor[n] = (min_before[n] < min_now) ? min_before[n] : min_now;
        gap_floor_high[n] = (dead_high_before[n] < high_now) ? dead_high_before[n] : high_now;
        gap_floor_low[n] = (dead_low_before[n] < low_now) ? dead_low_before[n] : low_now;
      end else begin
        pulse_floor[n] = min_now;
        gap_floor_high[n] = high_now;
        gap_floor_low[n] = low_now;
      end
    end
  end

  task automatic change_settings(input int n, input int dead_high, input int dead_low,
                                 input int min_pulse);
    min_before[n] = pulse_floor[n];
    dead_high_before[n] = gap_floor_high[n];
    dead_low_before[n] = gap_floor_low[n];
    settings_changed[n] = cycle;
    cfg.cfg[n][W_DEAD] = sid_word_t'({dead_low[7:0], dead_high[7:0]});
    cfg.cfg[n][W_MIN] = sid_word_t'(min_pulse);
  endtask

  // scheduler and datapath stand-in: a vref some cycles after each job event

  int lat_min;
  int lat_max;
  int skip_percent;
  int amplitude;
  bit hyst_law;
  longint vref_due[NUM_AXES];
  longint last_vref[NUM_AXES];
  bit bfm_enable;
  bit force_vref[NUM_AXES];
  int lock_rate;
  bit lock_at_load[NUM_AXES];
  bit fixed_ref;
  int fixed_alpha;
  int fixed_jitter;
  int angle_rate;
  longint angle_back[NUM_AXES];

  // law changes as the scheduler makes them: a commit makes apply_next high after its
  // preparation, and the set is applied with the job of an event that carries job_apply
  bit law_plan;
  bit quick_return;
  int drop_rate;
  int early_rate;
  int cov_early_apply;
  longint pick_at[NUM_AXES];
  bit pick_drop[NUM_AXES];
  int cov_host_drop;
  int commit_rate;
  longint apply_at[NUM_AXES];
  sid_law_e vref_law[NUM_AXES];

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // the current cycle would transfer the shadow, by the model
  function automatic bit transfer_due(input int n);
    sid_prm_mode_t mode;
    bit vertex_next;
    mode = prm_mode(n);
    unique case (mode.load_mode)
      LOAD_ZERO: vertex_next = !m_rising[n] && m_count[n] == 1;
      LOAD_PERIOD: vertex_next = m_rising[n] && m_count[n] == m_period[n] - 1;
      LOAD_BOTH: begin
        vertex_next = (!m_rising[n] && m_count[n] == 1) ||
            (m_rising[n] && m_count[n] == m_period[n] - 1);
      end
      default: vertex_next = 1;
    endcase
    return (m_full[n] || e_ready[n]) && pm.en_axis[n] && vertex_next;
  endfunction

  always @(negedge clk) begin
    vref.valid <= '0;
    cfg.apply <= '0;
    sw.valid <= '0;
    cfg.evt_lock_lost <= '0;
    if (!rst_n) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        vref_due[n]  = -1;
        last_vref[n] = -100;
        apply_at[n]  = -1;
        pick_at[n]   = -1;
        pick_drop[n] = 0;
      end
      events.apply_next <= '0;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        // the angle of an axis is lost for a while, as a sensorless axis loses it
        if (angle_back[n] >= 0 && cycle >= angle_back[n]) begin
          angle.valid[n] <= 1'b1;
          angle_back[n] = -1;
        end else if (bfm_enable && angle_rate > 0 && angle_back[n] < 0 &&
                     $urandom_range(angle_rate - 1) == 0) begin
          angle.valid[n] <= 1'b0;
          angle_back[n] = cycle + random_range(1, 3 * m_period[n]);
        end
        if (force_vref[n]) begin
          vref_due[n]   = cycle;
          force_vref[n] = 0;
        end else if (!bfm_enable) begin
          continue;
        end
        if (lock_at_load[n] && transfer_due(n)) begin
          cfg.evt_lock_lost[n] <= 1'b1;
          lock_at_load[n] = 0;
        end else if (lock_rate > 0 && $urandom_range(lock_rate - 1) == 0) begin
          cfg.evt_lock_lost[n] <= 1'b1;
        end
        if (law_plan) begin
          sid_prm_mode_t active;
          sid_prm_mode_t shadow;
          active = sid_prm_mode_t'(cfg.prm[n][PRM_MODE]);
          shadow = sid_prm_mode_t'(cfg.prm_shadow[n][PRM_MODE]);
          if (!events.apply_next[n] && apply_at[n] < 0 && $urandom_range(commit_rate - 1) == 0) begin
            shadow = active;
            unique case ($urandom_range(3))
              0: shadow.law = LAW_PI;
              1: shadow.law = LAW_HYST_LIM;
              default: shadow.law = active.law == LAW_DEADBEAT ? LAW_HYST_VAR : LAW_DEADBEAT;
            endcase
            cfg.prm_shadow[n][PRM_MODE] = sid_word_t'(shadow);
            apply_at[n] = cycle + random_range(0, 3 * m_period[n]);
          end
          if (apply_at[n] >= 0 && cycle >= apply_at[n]) begin
            events.apply_next[n] <= 1'b1;
            apply_at[n] = -1;
          end else if (early_rate > 0 && events.apply_next[n] && pick_at[n] < 0 &&
                       marked_in_flight(n) && $urandom_range(early_rate - 1) == 0) begin
            // an apply without a job (a trip, say) before the marked event's pick
            cfg.prm[n][PRM_MODE] = sid_word_t'(shadow);
            cfg.apply[n] <= 1'b1;
            events.apply_next[n] <= 1'b0;
            cov_early_apply++;
          end

          // the set is applied some cycles after the marked event, when its slot is picked,
          // unless a host reset drops the commit first
          if (pick_at[n] >= 0 && cycle >= pick_at[n]) begin
            events.apply_next[n] <= 1'b0;
            if (pick_drop[n]) begin
              cov_host_drop++;
            end else begin
              cfg.prm[n][PRM_MODE] = sid_word_t'(shadow);
              cfg.apply[n] <= 1'b1;
              // a change back to hysteresis before the next event
              if (quick_return && shadow.law inside {LAW_PI, LAW_DEADBEAT}) begin
                shadow.law = LAW_HYST_VAR;
                cfg.prm_shadow[n][PRM_MODE] = sid_word_t'(shadow);
                apply_at[n] = cycle + 2;
              end
            end
            pick_at[n] = -1;
          end
          if (events.job_event[n]) begin
            bit applied;
            applied = events.job_apply[n] && events.apply_next[n] && pick_at[n] < 0;
            if (applied) begin
              pick_at[n] = cycle + random_range(1, 15);
              pick_drop[n] = drop_rate > 0 && $urandom_range(drop_rate - 1) == 0;
              applied = !pick_drop[n];
            end
            if (vref_due[n] < 0) vref_law[n] = applied ? shadow.law : active.law;
          end
        end
        if (events.job_event[n] && vref_due[n] < 0 && $urandom_range(99) >= skip_percent) begin
          vref_due[n] = cycle + random_range(lat_min, lat_max);
        end
        if (vref_due[n] >= 0 && cycle >= vref_due[n] && cycle - last_vref[n] >= 3) begin
          vref.valid[n] <= 1'b1;
          if (law_plan) begin
            vref.law[n] <= vref_law[n];
          end else begin
            vref.law[n] <= hyst_law ? LAW_HYST_VAR : (($urandom_range(1) == 0) ? LAW_PI :
                LAW_DEADBEAT);
          end
          if (fixed_ref) begin
            vref.v_alpha[n] <= sid_q15_t'(fixed_alpha + random_range(-fixed_jitter, fixed_jitter));
            vref.v_beta[n]  <= '0;
          end else begin
            vref.v_alpha[n] <= sid_q15_t'(random_range(-amplitude, amplitude));
            vref.v_beta[n]  <= sid_q15_t'(random_range(-amplitude, amplitude));
          end
          vref_due[n]  = -1;
          last_vref[n] = cycle;
        end
        if ($urandom_range(15) == 0) begin
          sw.valid[n] <= 1'b1;
          sw.state[n] <= 3'($urandom_range(7));
        end
        if ($urandom_range(199) == 0) begin
          int sign;
          sign = $urandom_range(2);
          comp.current_pos[n] <= sign == 1 ? 3'($urandom_range(7)) : 3'b000;
          comp.current_neg[n] <= sign == 2 ? 3'($urandom_range(7)) : 3'b000;
        end
      end
    end
  end

  // an event whose carrier point saw the set ready waits for its delay
  function automatic bit marked_in_flight(input int n);
    foreach (m_due[n][i]) if (m_due[n][i].apply) return 1;
    return 0;
  endfunction

  function automatic bit in_flight(input int n);
    return cycle - last_vref[n] < LATENCY + 3;
  endfunction

  // test steps

  task automatic step(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_quiet();
    for (int n = 0; n < NUM_AXES; n++) begin
      while (in_flight(n)) step(1);
    end
  endtask

  task automatic set_mode(input int n, input sid_sample_mode_e sample_mode,
                          input sid_load_mode_e load_mode, input bit async_enable);
    sid_prm_mode_t mode;
    sid_prm_mode_t pending;
    mode = '0;
    mode.law = hyst_law ? LAW_HYST_VAR : LAW_PI;
    mode.sample_mode = sample_mode;
    mode.load_mode = load_mode;
    mode.async_enable = async_enable;
    cfg.prm[n][PRM_MODE] = sid_word_t'(mode);
    // a commit still pending changes only the law
    pending = sid_prm_mode_t'(cfg.prm_shadow[n][PRM_MODE]);
    mode.law = pending.law;
    cfg.prm_shadow[n][PRM_MODE] = sid_word_t'(mode);
  endtask

  task automatic set_axis(input int n, input int period, input int dead_high, input int dead_low,
                          input int min_pulse, input int delay);
    cfg.prm[n][PRM_PERIOD] = sid_word_t'(period);
    change_settings(n, dead_high, dead_low, min_pulse);
    cfg.cfg[n][W_EVENT] = sid_word_t'(delay);
  endtask

  task automatic pause_bfm();
    bfm_enable = 0;
    step(1);
    wait_quiet();
  endtask

  task automatic set_enable(input int n, input bit value);
    pause_bfm();
    cfg.axis_enable[n] = value;
    pm.en_axis[n] = value && !pm.parked;
    bfm_enable = 1;
  endtask

  task automatic set_park(input bit value);
    pause_bfm();
    pm.parked = value;
    for (int n = 0; n < NUM_AXES; n++) pm.en_axis[n] = cfg.axis_enable[n] && !value;
    bfm_enable = 1;
  endtask

  task automatic set_gate(input int n, input bit value);
    pause_bfm();
    pm.en_axis[n] = value;
    bfm_enable = 1;
  endtask

  task automatic pulse_restart();
    cfg.restart = 1'b1;
    step(1);
    cfg.restart = 1'b0;
  endtask

  // a restart in the cycle in which a delayed event of axis 0 is due
  task automatic restart_on_event();
    bit due;
    do begin
      step(1);
      due = 0;
      foreach (m_due[0][i]) if (m_due[0][i].due == m_now + 1) due = 1;
    end while (!due);
    pulse_restart();
  endtask

  task automatic pulse_released(input int n);
    trip.released[n] = 1'b1;
    step(1);
    trip.released[n] = 1'b0;
  endtask

  task automatic all_axes(input int period, input int dead_high, input int dead_low,
                          input int min_pulse, input int delay, input sid_sample_mode_e sample_mode,
                          input sid_load_mode_e load_mode, input bit async_enable);
    pause_bfm();
    pulse_quiet_until = cycle + 200 + 3 * ((period > m_period[0]) ? period : m_period[0]);
    for (int n = 0; n < NUM_AXES; n++) begin
      set_axis(n, period, dead_high, dead_low, min_pulse, delay);
      set_mode(n, sample_mode, load_mode, async_enable);
    end
    bfm_enable = 1;
  endtask

  // immediate loads whose load point falls near a vertex
  task automatic immediate_near_vertices(input int n);
    int period;
    bfm_enable = 0;
    step(LATENCY + 3);
    for (int offset = -3; offset <= 3; offset++) begin
      for (int top = 0; top < 2; top++) begin
        period = m_period[n];
        // the load point is LATENCY + 1 cycles after the valid, which follows the request
        if (top == 1) begin
          while (!(m_rising[n] && m_count[n] == period - (LATENCY + 2) + offset)) step(1);
        end else begin
          while (!(!m_rising[n] && m_count[n] == LATENCY + 2 - offset)) step(1);
        end
        force_vref[n] = 1;
        step(random_range(20, 60));
      end
    end
    bfm_enable = 1;
  endtask

  // sample events of the four axes follow the quarter stagger exactly
  longint first_event[NUM_AXES];
  logic [15:0] dropped_before;
  task automatic stagger_check(input int period);
    for (int n = 0; n < NUM_AXES; n++) first_event[n] = -1;
    while (first_event[0] < 0 || first_event[1] < 0 || first_event[2] < 0 ||
           first_event[3] < 0) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (events.sample_event[n] && first_event[n] < 0 && (n == 0 || first_event[0] >= 0)) begin
          first_event[n] = cycle;
        end
      end
      step(1);
    end
    for (int n = 1; n < NUM_AXES; n++) begin
      longint gap;
      gap = first_event[n] - first_event[0];
      checks++;
      if (gap != longint'(2 * period - n * period / 2)) begin
        mismatch(n, "stagger", gap, 2 * period - n * period / 2);
      end
    end
  endtask

  task automatic run_random(input int count);
    step(count);
  endtask

  // alpha that puts phases b and c at a compare c, phase a at P - c
  function automatic int alpha_for_compare(input int compare, input int period);
    longint duty;
    duty = (longint'(compare) * 131072) / period;
    return int'((131072 - 2 * duty) / 6);
  endfunction

  // one setting changed on every axis while the modulator runs; the monitors check every pulse
  task automatic change_while_running(input int what, input bit near_min);
    int period;
    int dead_high;
    int dead_low;
    int min_pulse;
    period = random_range(300, 600);
    dead_high = random_range(5, 40);
    dead_low = random_range(5, 40);
    min_pulse = random_range(10, 60);
    unique case (what)
      0:
      period = (random_range(0, 1) == 1) ? period + random_range(1, 60) :
          period - random_range(1, 60);
      1: dead_high = random_range(0, 80);
      2: dead_low = random_range(0, 80);
      3: min_pulse = random_range(0, 120);
      default: ;
    endcase
    if (near_min) begin
      int dead_max;
      dead_max = (dead_high > dead_low) ? dead_high : dead_low;
      fixed_alpha = alpha_for_compare((dead_max + min_pulse) / 2, period);
    end
    if (what == 4) begin
      pulse_restart();
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        cfg.prm[n][PRM_PERIOD] = sid_word_t'(period);
        change_settings(n, dead_high, dead_low, min_pulse);
      end
    end
  endtask

  // The axis clock as the power manager gates it: the enable is a register of the axis enable and
  // of the park state, so the clock takes one edge with the cause present, and returns one cycle
  // after the enable. Parked falls two cycles after the park state has left PARKED.
  bit pm_follow;
  bit park_hold;

  always @(posedge clk) begin
    if (pm_follow) pm.en_axis <= cfg.axis_enable & ~{NUM_AXES{park_hold}};
  end

  task automatic stop_axis(input int n, input bit park);
    if (park) begin
      pm.parked = 1'b1;
      park_hold = 1'b1;
    end else begin
      cfg.axis_enable[n] = 1'b0;
    end
  endtask

  // protection releases the override in the first cycle without a cause
  task automatic start_axis(input int n, input bit park);
    if (park) begin
      park_hold = 1'b0;
      step(2);
      pm.parked = 1'b0;
      trip.released = cfg.axis_enable;
    end else begin
      cfg.axis_enable[n] = 1'b1;
      trip.released[n] = 1'b1;
    end
    step(1);
    trip.released = '0;
  endtask

  // A reference whose valid comes d cycles before a disable or park, for d from 0 to 10, never
  // loads: after the axis returns the gates stay off until compares written since then have loaded.
  task automatic stop_in_flight();
    int failures;
    int period;
    period = 200;
    failures = 0;
    all_axes(period, 5, 7, 10, 0, SMP_ZERO, LOAD_ZERO, 0);
    run_random(3000);
    pm_follow = 1;
    park_hold = 0;
    fixed_ref = 1;
    fixed_jitter = 0;
    for (int park = 0; park < 2; park++) begin
      for (int offset = 0; offset <= 10; offset++) begin
        int want[3];
        bit early;
        bit back;
        setting_t setting;
        pause_bfm();
        while (!cfg.pwm_status[0][0][17]) step(1);
        step(random_range(0, 2 * period));

        fixed_alpha = alpha_for_compare(30 + 5 * offset, period);
        @(posedge clk);
        force_vref[0] = 1;
        @(negedge clk);
        step(offset);
        stop_axis(0, park == 1);
        step(random_range(100, 400));
        start_axis(0, park == 1);

        early = 0;
        for (int i = 0; i < 6 * period; i++) begin
          checks++;
          if (cfg.pwm_status[0][0][17] || gate.request[0] != '0 || events.compares_ready[0]) begin
            early = 1;
          end
          step(1);
        end
        if (early) begin
          failures++;
          mismatch(0, $sformatf("gates or compares after a %s %0d cycles after the valid",
                                park ? "park" : "disable", offset), 1, 0);
        end

        // a reference written after the return sets the gates running with its own compares
        fixed_alpha = alpha_for_compare(120 - 5 * offset, period);
        setting.dead_high = int'(cfg.cfg[0][W_DEAD][7:0]);
        setting.dead_low = int'(cfg.cfg[0][W_DEAD][15:8]);
        setting.min_pulse = int'(cfg.cfg[0][W_MIN][15:0]);
        reference_compares(0, fixed_alpha, 0, prm_period(0), comp.current_pos[0],
                           comp.current_neg[0], setting, want);
        @(posedge clk);
        force_vref[0] = 1;
        @(negedge clk);
        back = 0;
        for (int i = 0; i < LATENCY + 4 * period && !back; i++) begin
          step(1);
          back = cfg.pwm_status[0][0][17];
        end
        step(3);
        checks++;
        if (!back) begin
          failures++;
          mismatch(0, "running after compares written since the return", 0, 1);
        end else if (int'(cfg.pwm_status[0][2][15:0]) != want[0] ||
                     int'(cfg.pwm_status[0][2][31:16]) != want[1] ||
                     int'(cfg.pwm_status[0][3][15:0]) != want[2]) begin
          failures++;
          mismatch(0, "compare in use of phase 0 after the return", cfg.pwm_status[0][2][15:0],
                   want[0]);
        end
        $display("cycle %0d: %s %0d cycles after the valid: %s", cycle, park ? "park" : "disable",
                 offset, early ? "old compares loaded" : "gates off until new compares");
      end
    end
    fixed_ref = 0;

    // stops of random length on random axes while jobs run, half of them with a reference in
    // flight, against the model
    lat_min = 3;
    lat_max = 40;
    bfm_enable = 1;
    for (int i = 0; i < 80; i++) begin
      int n;
      bit park;
      n = random_range(0, NUM_AXES - 1);
      park = random_range(0, 3) == 0;
      step(random_range(5, 600));
      if (i % 2 == 0) begin
        while (!vref.valid[n]) step(1);
        step(random_range(0, LATENCY + 1));
      end
      stop_axis(n, park);
      step(random_range(1, 300));
      start_axis(n, park);
    end
    step(3000);

    $display("references dropped at a stop %0d, model checks %0d (%0d observer counts unknown)",
             cov_stop_drops, cov_obs_checks, cov_obs_unknown);
    if (errors == 0 && failures == 0 && cov_stop_drops >= 50 && checks > 10000) begin
      $display("TEST PASSED tb_pwm stop_in_flight (%0d checks)", checks);
    end else begin
      $display("TEST FAILED tb_pwm stop_in_flight (%0d errors, %0d offsets failed)", errors,
               failures);
      $error("tb_pwm stop_in_flight failed");
    end
    $finish;
    // after $finish, verilator still runs the caller on to its next wait
    forever step(1);
  endtask

  initial begin
    longint watchdog;
    string test_name;
    errors = 0;
    cov_zero = 0;
    cov_full = 0;
    cov_suppress_high = 0;
    cov_suppress_low = 0;
    cov_comp_pos = 0;
    cov_comp_neg = 0;
    cov_comp_none = 0;
    cov_deferred = 0;
    cov_flip = 0;
    cov_lost = 0;
    cov_lost_transfer = 0;
    cov_skipped = 0;
    lock_rate = 0;
    fixed_ref = 0;
    fixed_alpha = 0;
    fixed_jitter = 0;
    gap_checks = 0;
    near_min_pulses = 0;
    cov_period_wait = 0;
    cov_hold = 0;
    cov_release = 0;
    cov_changeover = 0;
    cov_guard = 0;
    cov_late_take = 0;
    cov_resume = 0;
    cov_dropped = 0;
    cov_drop_end = 0;
    cov_start_take = 0;
    cov_host_drop = 0;
    cov_changeover_ontime = 0;
    law_plan = 0;
    quick_return = 0;
    drop_rate = 0;
    early_rate = 0;
    cov_early_apply = 0;
    cov_early_marked = 0;
    law_pulse_check = 0;
    law_pulses = 0;
    ontime_watch = 0;
    commit_rate = 1000;
    events.apply_next = '0;
    checks = 0;
    pulse_checks = 0;
    report_limit = 20;
    check_enable = 0;
    pulse_check = 1;
    bfm_enable = 0;
    pulse_quiet_until = 0;
    lat_min = 20;
    lat_max = 120;
    skip_percent = 0;
    amplitude = 18000;
    hyst_law = 0;
    rst_n = 1'b0;
    cfg.restart = 1'b0;
    cfg.axis_enable = '0;
    pm.parked = 1'b0;
    pm.en_axis = '1;
    trip.released = '0;
    cfg.evt_lock_lost = '0;
    trip.tripped = '0;
    trip.override = '0;
    vref.valid = '0;
    sw.valid = '0;
    angle.valid = '1;
    angle_rate = 0;
    angle_returns = 0;
    obs_watch = 0;
    obs_watch_checks = 0;
    obs_round = 0;
    foreach (obs_round_checks[i]) obs_round_checks[i] = 0;
    cov_obs_checks = 0;
    cov_obs_unknown = 0;
    cov_angle_drop = 0;
    cov_stop_drops = 0;
    pm_follow = 0;
    park_hold = 0;
    for (int n = 0; n < NUM_AXES; n++) begin
      angle_back[n] = -1;
      cfg.cfg[n] = '0;
      cfg.prm[n] = '0;
      cfg.prm_shadow[n] = '0;
      law_last[n] = '0;
      covered[n] = 0;
      judge[n] = 0;
      since_event[n] = -1;
      law_changeover[n] = 0;
      law_mode_ok[n] = 0;
      comp.current_pos[n] = '0;
      comp.current_neg[n] = '0;
      sw.state[n] = '0;
      vref.law[n] = LAW_PI;
      vref.v_alpha[n] = '0;
      vref.v_beta[n] = '0;
      force_vref[n] = 0;
      lock_at_load[n] = 0;
      cfg.cfg[n][W_PHASE] = sid_word_t'(n * 100);
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    void'($urandom(seed));
    all_axes(200, 5, 7, 10, 0, SMP_ZERO, LOAD_ZERO, 0);
    step(4);
    rst_n = 1'b1;
    check_enable = 1;
    bfm_enable = 1;
    step(50);
    for (int n = 0; n < NUM_AXES; n++) set_enable(n, 1);
    if (test_name == "stop_in_flight") stop_in_flight();

    // every load mode under every sample mode
    $display("cycle %0d: every load mode under every sample mode", cycle);
    for (int load = 0; load < 4; load++) begin
      for (int sample = 0; sample < 4; sample ++) begin
        all_axes(200, 5, 7, 10, sample * 7, sid_sample_mode_e'(sample), sid_load_mode_e'(load), 0);
        run_random(3000);
      end
    end

    // immediate loads at and near the vertices
    $display("cycle %0d: immediate loads at and near the vertices", cycle);
    all_axes(300, 6, 9, 12, 0, SMP_BOTH, LOAD_IMMEDIATE, 0);
    run_random(2000);
    immediate_near_vertices(0);
    immediate_near_vertices(1);

    // 0% and 100% with dead time and minimum pulse
    $display("cycle %0d: 0%% and 100%% with dead time and minimum pulse", cycle);
    amplitude = 32767;
    for (int load = 0; load < 4; load++) begin
      all_axes(250, 20, 30, 40, 0, SMP_BOTH, sid_load_mode_e'(load), 0);
      run_random(6000);
    end
    amplitude = 18000;

    // frequent immediate loads against a wide minimum pulse
    $display("cycle %0d: frequent immediate loads against a wide minimum pulse", cycle);
    amplitude = 32767;
    lat_min   = 3;
    lat_max   = 60;
    all_axes(200, 10, 10, 30, 0, SMP_QUAD, LOAD_IMMEDIATE, 0);
    run_random(20000);
    all_axes(200, 10, 10, 30, 0, SMP_QUAD, LOAD_BOTH, 0);
    run_random(20000);
    amplitude = 18000;
    lat_min   = 20;
    lat_max   = 120;

    // dead time 0 and 255
    $display("cycle %0d: dead time 0 and 255", cycle);
    all_axes(1000, 0, 0, 0, 0, SMP_ZERO, LOAD_BOTH, 0);
    run_random(8000);
    all_axes(1000, 255, 255, 20, 0, SMP_ZERO, LOAD_BOTH, 0);
    run_random(8000);
    all_axes(1000, 255, 3, 0, 0, SMP_PERIOD, LOAD_IMMEDIATE, 0);
    run_random(8000);

    // period at its minimum, below it, and changed while running
    $display("cycle %0d: period at its minimum, below it, and changed while running", cycle);
    pulse_check = 0;
    lat_min = 4;
    lat_max = 10;
    all_axes(16, 1, 1, 2, 0, SMP_ZERO, LOAD_ZERO, 0);
    run_random(1000);
    all_axes(0, 0, 0, 0, 0, SMP_BOTH, LOAD_IMMEDIATE, 0);
    run_random(1000);
    lat_min = 20;
    lat_max = 120;
    for (int i = 0; i < 12; i++) begin
      all_axes(random_range(100, 700), 4, 4, 8, 0, SMP_ZERO, sid_load_mode_e'(i % 4), 0);
      run_random(random_range(300, 3000));
    end
    pulse_check = 1;

    // an event delay longer than four sample intervals loses carrier points
    pulse_check = 0;
    all_axes(100, 2, 2, 4, 230, SMP_QUAD, LOAD_BOTH, 0);
    dropped_before = cfg.pwm_status[0][5][15:0];
    run_random(2000);
    checks++;
    if (cfg.pwm_status[0][5][15:0] == dropped_before) begin
      mismatch(0, "dropped carrier points", 0, 1);
    end
    all_axes(100, 2, 2, 4, 0, SMP_QUAD, LOAD_BOTH, 0);
    run_random(1000);
    pulse_check = 1;

    // phase offsets and a common restart
    $display("cycle %0d: phase offsets and a common restart", cycle);
    for (int n = 0; n < NUM_AXES; n++) set_enable(n, 0);
    all_axes(1000, 5, 5, 10, 0, SMP_ZERO, LOAD_ZERO, 0);
    for (int n = 0; n < NUM_AXES; n++) cfg.cfg[n][W_PHASE] = sid_word_t'(n * 500);
    step(4000);
    pulse_restart();
    // events come only from enabled axes; enabling leaves the carriers where they are
    for (int n = 0; n < NUM_AXES; n++) set_enable(n, 1);
    stagger_check(1000);
    for (int n = 0; n < NUM_AXES; n++) set_enable(n, 0);
    for (int n = 0; n < NUM_AXES; n++) cfg.prm[n][PRM_PERIOD] = 32'd800;
    pulse_restart();
    step(4000);
    for (int n = 0; n < NUM_AXES; n++) cfg.prm[n][PRM_PERIOD] = 32'd1000;
    step(4000);
    cfg.cfg[0][W_PHASE] = 32'd5000;
    pulse_restart();
    step(3000);
    for (int load = 0; load < 4; load++) begin
      all_axes(1000, 5, 5, 10, load * 150, SMP_QUAD, sid_load_mode_e'(load), 0);
      for (int i = 0; i < 3; i++) begin
        pulse_restart();
        step(random_range(300, 1500));
      end
      if (load > 0) restart_on_event();
    end
    all_axes(1000, 5, 5, 10, 0, SMP_ZERO, LOAD_ZERO, 0);
    for (int n = 0; n < NUM_AXES; n++) set_enable(n, 1);
    run_random(6000);

    // asynchronous mode, timer not a divisor of the carrier
    $display("cycle %0d: asynchronous mode, timer not a divisor of the carrier", cycle);
    for (int n = 0; n < NUM_AXES; n++) cfg.prm[n][PRM_TIMER] = sid_word_t'(137 + 50 * n);
    all_axes(200, 5, 7, 10, 30, SMP_BOTH, LOAD_BOTH, 1);
    lat_min = 20;
    lat_max = 100;
    run_random(6000);
    all_axes(200, 5, 7, 10, 30, SMP_QUAD, LOAD_IMMEDIATE, 1);
    run_random(6000);
    lat_min = 20;
    lat_max = 120;

    // dead-time compensation through zero current
    $display("cycle %0d: dead-time compensation through zero current", cycle);
    all_axes(400, 8, 8, 10, 0, SMP_BOTH, LOAD_BOTH, 0);
    pause_bfm();
    for (int n = 0; n < NUM_AXES; n++) cfg.cfg[n][W_COMP] = sid_word_t'(12);
    bfm_enable = 1;
    for (int i = 0; i < 30; i++) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        comp.current_pos[n] = (i % 3 == 0) ? 3'b111 : 3'b000;
        comp.current_neg[n] = (i % 3 == 2) ? 3'b111 : 3'b000;
      end
      run_random(random_range(100, 500));
    end

    // PERIOD, dead times, minimum pulse and a restart changed while running at 0% and 100% duty
    // and near the minimum pulse
    $display("cycle %0d: settings changed at 0%%, 100%% and near the minimum pulse", cycle);
    pause_bfm();
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.cfg[n][W_COMP]  = '0;
      comp.current_pos[n] = '0;
      comp.current_neg[n] = '0;
    end
    all_axes(400, 12, 16, 30, 0, SMP_BOTH, LOAD_BOTH, 0);
    step(4000);
    fixed_ref = 1;
    lat_min   = 10;
    lat_max   = 200;
    for (int near_min = 0; near_min < 2; near_min++) begin
      fixed_alpha  = near_min ? alpha_for_compare(23, 400) : 32767;
      fixed_jitter = near_min ? 900 : 0;
      for (int what = 0; what < 5; what++) begin
        for (int load = 0; load < 4; load++) begin
          for (int n = 0; n < NUM_AXES; n++) begin
            set_mode(n, (load % 2 == 0) ? SMP_BOTH : SMP_QUAD, sid_load_mode_e'(load), 0);
          end
          for (int i = 0; i < 4; i++) begin
            step(random_range(1500, 4000));
            change_while_running(what, near_min == 1);
          end
          step(3000);
        end
      end
    end
    fixed_ref = 0;
    lat_min   = 20;
    lat_max   = 120;

    // hysteresis law, skipped jobs, loss of lock, disable, park and release
    $display("cycle %0d: hysteresis law, skipped jobs, loss of lock, disable, park and release",
             cycle);
    pulse_check = 0;
    hyst_law = 1;
    run_random(4000);
    hyst_law = 0;
    run_random(2000);
    pulse_check  = 1;
    skip_percent = 30;
    run_random(6000);
    skip_percent = 0;
    lock_rate = 1500;
    run_random(12000);
    lock_rate = 0;
    for (int i = 0; i < 4; i++) begin
      for (int n = 0; n < NUM_AXES; n++) lock_at_load[n] = 1;
      run_random(2500);
    end
    all_axes(400, 8, 8, 10, 0, SMP_QUAD, LOAD_IMMEDIATE, 0);
    lock_rate = 400;
    run_random(8000);
    lock_rate = 0;
    for (int i = 0; i < 4; i++) begin
      for (int n = 0; n < NUM_AXES; n++) lock_at_load[n] = 1;
      run_random(2500);
    end
    all_axes(400, 8, 8, 10, 0, SMP_BOTH, LOAD_BOTH, 0);
    set_enable(2, 0);
    run_random(1500);
    set_enable(2, 1);
    set_park(1);
    run_random(1500);
    set_park(0);
    run_random(1500);
    pulse_released(1);
    run_random(1500);
    set_gate(3, 0);
    run_random(700);
    set_gate(3, 1);
    run_random(2000);

    // law changes from and to hysteresis, applied as the scheduler applies them
    $display("cycle %0d: changeover from hysteresis", cycle);
    pulse_check = 0;
    hyst_law = 1;
    law_plan = 1;
    law_pulse_check = 1;
    ontime_watch = 1;
    commit_rate = 1200;
    all_axes(300, 6, 9, 40, 0, SMP_ZERO, LOAD_ZERO, 0);
    drop_rate = 4;
    run_random(60000);
    drop_rate = 0;
    all_axes(300, 12, 4, 90, 0, SMP_BOTH, LOAD_BOTH, 0);
    run_random(40000);
    lat_min = 20;
    lat_max = 500;
    all_axes(300, 6, 9, 40, 0, SMP_BOTH, LOAD_ZERO, 0);
    run_random(40000);
    lat_max = 250;
    quick_return = 1;
    run_random(30000);
    quick_return = 0;
    lat_max = 500;
    all_axes(300, 6, 9, 60, 37, SMP_BOTH, LOAD_IMMEDIATE, 0);
    early_rate = 40;
    run_random(30000);
    early_rate = 0;
    lat_max = 120;
    for (int n = 0; n < NUM_AXES; n++) cfg.prm[n][PRM_TIMER] = sid_word_t'(251 + 40 * n);
    all_axes(300, 6, 9, 40, 0, SMP_QUAD, LOAD_BOTH, 1);
    run_random(30000);
    all_axes(300, 6, 9, 40, 0, SMP_ZERO, LOAD_ZERO, 0);
    lock_rate = 3000;
    for (int i = 0; i < 6; i++) begin
      run_random(5000);
      pulse_restart();
    end
    lock_rate = 0;
    set_enable(1, 0);
    run_random(1500);
    set_enable(1, 1);
    set_park(1);
    run_random(1500);
    set_park(0);
    pulse_released(2);
    set_gate(3, 0);
    run_random(700);
    set_gate(3, 1);
    run_random(10000);
    law_plan = 0;
    law_pulse_check = 0;
    ontime_watch = 0;
    hyst_law = 0;
    lat_min = 20;
    lat_max = 120;
    pause_bfm();
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.prm_shadow[n] = '0;
      events.apply_next[n] = 1'b0;
    end
    all_axes(400, 8, 8, 10, 0, SMP_BOTH, LOAD_BOTH, 0);
    run_random(4000);
    pulse_check = 1;

    // observer on-times in every sample mode, with event delays of zero, shorter than the sample
    // interval and longer than two intervals, against the count of the testbench
    $display("cycle %0d: observer on-times", cycle);
    fixed_ref = 1;
    fixed_jitter = 0;
    obs_watch = 1;
    for (int sample = 0; sample < 5; sample++) begin
      int interval;
      sid_sample_mode_e sample_mode;
      sample_mode = sid_sample_mode_e'(sample % 4);
      interval = (sample_mode == SMP_BOTH) ? 300 : (sample_mode == SMP_QUAD) ? 150 : 600;
      for (int i = 0; i < 3; i++) begin
        int delay;
        delay = (i == 0) ? 0 : (i == 1) ? 13 : 2 * interval + 77;
        fixed_alpha = alpha_for_compare(40 + 30 * i + 10 * sample, 300);
        obs_round = 3 * sample + i;
        // the last round runs in asynchronous mode, where sample events keep to the carrier
        all_axes(300, 6, 9, 10, delay, sample_mode, LOAD_BOTH, sample == 4);
        run_random(4000 + delay);
      end
    end
    obs_watch = 0;
    fixed_ref = 0;
    foreach (obs_round_checks[i]) begin
      if (obs_round_checks[i] < 12) begin
        mismatch(0, $sformatf("observer on-time events counted in round %0d", i),
                 obs_round_checks[i], 12);
      end
    end

    // the gate enable falls with the angle and returns with the first compares computed since
    $display("cycle %0d: gate enable on the angle", cycle);
    all_axes(400, 8, 8, 10, 0, SMP_BOTH, LOAD_BOTH, 0);
    run_random(3000);
    for (int i = 0; i < 6; i++) begin
      while (!cfg.pwm_status[0][0][17]) step(1);
      step(random_range(0, 400));
      angle.valid[0] = 1'b0;
      step(1);
      angle.valid[0] = 1'b1;
      checks++;
      if (gate.request[0] != '0 || cfg.pwm_status[0][0][17]) begin
        mismatch(0, "gates after a one-cycle loss of the angle", gate.request[0], 0);
      end
      step(random_range(800, 2000));
      checks++;
      if (!cfg.pwm_status[0][0][17]) mismatch(0, "running after the angle returned", 0, 1);
    end
    angle_rate = 1500;
    run_random(20000);
    all_axes(400, 8, 8, 10, 0, SMP_QUAD, LOAD_IMMEDIATE, 0);
    run_random(20000);
    pulse_check = 0;
    hyst_law = 1;
    run_random(10000);
    hyst_law = 0;
    run_random(2000);
    pulse_check = 1;
    angle_rate = 0;
    run_random(3000);

    // reset in mid-period
    $display("cycle %0d: reset in mid-period", cycle);
    step(137);
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    run_random(4000);

    // largest period
    $display("cycle %0d: largest period", cycle);
    pulse_check = 0;
    all_axes(65535, 10, 10, 20, 0, SMP_ZERO, LOAD_ZERO, 0);
    run_random(150000);

    $display("compares: %0d at 0%%, %0d at 100%%, %0d and %0d suppressed (high, low)", cov_zero,
             cov_full, cov_suppress_high, cov_suppress_low);
    $display("compensation: %0d up, %0d down, %0d none; %0d deferred cycles, %0d flips",
             cov_comp_pos, cov_comp_neg, cov_comp_none, cov_deferred, cov_flip);
    $display("lock losses: %0d while running, %0d against a transfer; %0d skipped job events",
             cov_lost, cov_lost_transfer, cov_skipped);
    $display("new periods waiting %0d cycles; holds %0d cycles, %0d releases; %0d dead-time gaps",
             cov_period_wait, cov_hold, cov_release, gap_checks);
    $display("%0d pulses within 8 cycles of the minimum", near_min_pulses);
    $display("changeovers %0d, guarded cycles %0d, late takes %0d, resumes %0d", cov_changeover,
             cov_guard, cov_late_take, cov_resume);
    $display("commits dropped before the apply %0d (%0d seen pending), changeovers ended by a drop %0d",
             cov_host_drop, cov_dropped, cov_drop_end);
    $display("changeovers started with a hysteresis transfer in their first cycle %0d",
             cov_start_take);
    $display("applies without a job while a marked event was in flight or due %0d",
             cov_early_marked);
    $display("%0d changeover intervals judged, %0d pulses checked at law changes",
             cov_changeover_ontime, law_pulses);
    $display("observer on-times: %0d cycles checked against the model (%0d unknown)",
             cov_obs_checks, cov_obs_unknown);
    $display("observer on-times: %0d events checked against the count", obs_watch_checks);
    $display("angle lost in %0d running cycles, %0d starts of the running flag", cov_angle_drop,
             angle_returns);
    if (cov_zero == 0 || cov_full == 0 || cov_suppress_high == 0 || cov_suppress_low == 0 ||
        cov_comp_pos == 0 || cov_comp_neg == 0 || cov_comp_none == 0 || cov_deferred == 0 ||
        cov_flip == 0 || cov_lost == 0 || cov_lost_transfer == 0 || cov_skipped == 0 ||
        cov_period_wait == 0 || cov_hold == 0 || cov_release == 0 || near_min_pulses < 100 ||
        cov_changeover < 20 || cov_guard == 0 || cov_late_take == 0 || cov_resume == 0 ||
        cov_drop_end == 0 || cov_early_marked == 0 ||
        cov_changeover_ontime < 10 || law_pulses < 100 || obs_watch_checks < 500 ||
        cov_angle_drop < 20) begin
      errors++;
      $display("a case of the test plan was not reached");
    end
    if (errors == 0 && checks > 100000 && pulse_checks > 1000 && gap_checks > 1000) begin
      $display("TEST PASSED tb_pwm (%0d checks, %0d pulses)", checks, pulse_checks);
    end else begin
      $display("running %0d cycles, %0d loads", running_cycles, loads);
      $display("TEST FAILED tb_pwm (%0d errors, %0d checks, %0d pulses)", errors, checks,
               pulse_checks);
      $error("tb_pwm failed");
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("TEST FAILED tb_pwm (watchdog at cycle %0d)", cycle);
    $error("watchdog");
    $finish;
  end

endmodule
