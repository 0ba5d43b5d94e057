module tb_sched;
  import sid_pkg::*;

  localparam longint WATCHDOG_CYCLES = 1_000_000;
  localparam longint TIME_WRAP = longint'(1) << TIME_W;
  localparam int CTRL_WORD = CFG_SCHED_FIRST;
  localparam int ST_JOBS = ST_SCHED_FIRST + 0;
  localparam int ST_OVERRUN = ST_SCHED_FIRST + 1;
  localparam int ST_SKIPPED = ST_SCHED_FIRST + 2;
  localparam int ST_LATENCY = ST_SCHED_FIRST + 3;
  localparam int ST_APPLY = ST_SCHED_FIRST + 4;
  localparam int ST_STATE = ST_SCHED_FIRST + 5;
  localparam int ST_GATE_SKIPS = ST_SCHED_FIRST + 6;
  localparam int EVENT_WORD = CFG_PWM_FIRST + 1;
  localparam int AGE_MAX = 65535;

  logic clk;
  logic rst_n;
  longint cycle;
  longint release_cycle;
  int errors;

  sid_cfg_if cfg ();
  sid_pm_if pm ();
  sid_event_if events ();
  sid_sample_if sample ();
  sid_angle_if angle ();
  sid_switch_if sw ();
  sid_job_if job ();
  sid_vref_if vref ();
  sid_trip_if trip ();
  sid_fault_if fault ();

  sid_sched u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg(cfg),
      .pm(pm),
      .events(events),
      .sample(sample),
      .angle(angle),
      .sw(sw),
      .job(job),
      .vref(vref),
      .trip(trip),
      .fault(fault)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // test controls, copied onto the interfaces by the drivers below
  logic [NUM_AXES-1:0] tb_axis_enable;
  sid_word_t tb_ctrl[NUM_AXES];
  sid_word_t tb_ref[NUM_AXES];
  sid_omega_t tb_omega[NUM_AXES];
  logic [NUM_AXES-1:0] tb_angle_valid;
  logic [NUM_AXES-1:0] tb_sensorless;
  sid_omega_t tb_omega_obs[NUM_AXES];
  int tb_event_delay[NUM_AXES];
  logic [NUM_AXES-1:0] sample_event_prev;
  longint invalid_from[NUM_AXES];
  longint invalid_to[NUM_AXES];
  logic invalid_cycling;
  logic [NUM_AXES-1:0] tb_override;
  logic [NUM_AXES-1:0] tb_tripped;
  logic tb_park_stop;
  logic tb_parked;
  logic tb_dp_block;
  int dp_len_control;
  int dp_len_prep;
  int dp_write_delay;
  logic [EVENT_TAG_W-1:0] tb_tag_next[NUM_AXES];
  sid_prm_mode_t shadow_mode[NUM_AXES];
  logic [NUM_AXES-1:0] commit_request;
  logic [NUM_AXES-1:0] load_request;

  // scheduled stimulus
  typedef enum int {
    STIM_EVENT,
    STIM_SAMPLE,
    STIM_PAIR,
    STIM_READY,
    STIM_VREF,
    STIM_RELEASE,
    STIM_SAMPLE_EVENT
  } stim_kind_e;

  typedef struct {
    longint at;
    stim_kind_e kind;
    int axis;
    int deadline;
    logic [CH_PER_AXIS*SAMPLE_W-1:0] data;
    logic [CH_PER_AXIS-1:0] settled;
    logic [CH_PER_AXIS-1:0] fault;
    sid_pair_e pair;
    logic stale;
    sid_trig_t sin_value;
    sid_trig_t cos_value;
  } stim_t;

  stim_t stim_q[$];

  function automatic stim_t blank_stim();
    stim_t item;
    item.at = 0;
    item.kind = STIM_EVENT;
    item.axis = 0;
    item.deadline = 0;
    item.data = '0;
    item.settled = '0;
    item.fault = '0;
    item.pair = PAIR_PARK;
    item.stale = 1'b0;
    item.sin_value = '0;
    item.cos_value = '0;
    return item;
  endfunction

  task automatic push_stim(input stim_t item);
    stim_q.push_back(item);
  endtask

  task automatic schedule_event(input int axis, input longint at, input int deadline);
    stim_t item;
    item = blank_stim();
    item.kind = STIM_EVENT;
    item.at = at;
    item.axis = axis;
    item.deadline = deadline;
    push_stim(item);
  endtask

  task automatic schedule_samples(input int axis, input longint at, input logic [3:0] settled,
                                  input logic [3:0] fault_bits);
    stim_t item;
    item = blank_stim();
    item.kind = STIM_SAMPLE;
    item.at = at;
    item.axis = axis;
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      item.data[c*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'($urandom);
    end
    item.settled = settled;
    item.fault   = fault_bits;
    push_stim(item);
  endtask

  task automatic schedule_pair(input int axis, input longint at, input sid_pair_e pair,
                               input logic stale = 1'b0);
    stim_t item;
    item = blank_stim();
    item.kind = STIM_PAIR;
    item.at = at;
    item.axis = axis;
    item.pair = pair;
    item.stale = stale;
    item.sin_value = sid_trig_t'($urandom);
    item.cos_value = sid_trig_t'($urandom);
    push_stim(item);
  endtask

  task automatic schedule_pair_value(input int axis, input longint at, input sid_pair_e pair,
                                     input logic stale, input sid_trig_t sin_value,
                                     input sid_trig_t cos_value);
    stim_t item;
    item = blank_stim();
    item.kind = STIM_PAIR;
    item.at = at;
    item.axis = axis;
    item.pair = pair;
    item.stale = stale;
    item.sin_value = sin_value;
    item.cos_value = cos_value;
    push_stim(item);
  endtask

  task automatic schedule_pulse(input stim_kind_e kind, input int axis, input longint at);
    stim_t item;
    item = blank_stim();
    item.kind = kind;
    item.at = at;
    item.axis = axis;
    push_stim(item);
  endtask

  // an event with both pairs and its samples; returns the cycle of the last input
  task automatic full_event(input int axis, input longint at, input int deadline,
                            input int pair_delay, input int sample_delay, input logic [3:0] settled,
                            input logic [3:0] fault_bits, output longint last);
    schedule_event(axis, at, deadline);
    schedule_pair(axis, at + longint'(pair_delay), PAIR_PARK);
    schedule_pair(axis, at + longint'(pair_delay) + 1, PAIR_OUT);
    schedule_samples(axis, at + longint'(sample_delay), settled, fault_bits);
    last = at + longint'(sample_delay);
    if (pair_delay + 1 > sample_delay) last = at + longint'(pair_delay) + 1;
  endtask

  // stimulus driver, on the falling edge
  // A pair carries the tag of the latest event driven before this cycle, or the one before it.
  // the modulator's mark of an event: apply_next before its carrier point, here the cycle before
  // the event; some events are left unmarked, as when the set became ready after their point
  logic [NUM_AXES-1:0] apply_prev;
  int unmarked_percent = 0;

  always @(negedge clk) begin
    logic pair_sent;
    sid_prm_mode_t event_mode;
    logic [EVENT_TAG_W-1:0] tag_latest[NUM_AXES];
    events.job_event = '0;
    events.sample_event = '0;
    events.job_apply = '0;
    sample.valid = '0;
    angle.res_valid = 1'b0;
    events.compares_ready = '0;
    vref.valid = '0;
    trip.released = '0;
    pair_sent = 1'b0;
    for (int n = 0; n < NUM_AXES; n++) begin
      tag_latest[n] = tb_tag_next[n] - 1'b1;
    end

    for (int i = 0; i < stim_q.size();) begin
      stim_t item;
      logic  take;
      item = stim_q[i];
      take = 1'b0;
      if (item.kind == STIM_PAIR) begin
        take = (item.at <= cycle) && !pair_sent;
      end else begin
        take = item.at <= cycle;
      end
      if (take) begin
        case (item.kind)
          STIM_EVENT: begin
            // in asynchronous mode the job event is the timer, apart from the sample events
            events.job_event[item.axis] = 1'b1;
            event_mode = sid_prm_mode_t'(cfg.prm[item.axis][PRM_MODE]);
            if (!event_mode.async_enable) events.sample_event[item.axis] = 1'b1;
            events.job_apply[item.axis] = apply_prev[item.axis] &&
                ($urandom_range(99) >= unmarked_percent);
            events.deadline[item.axis] = sid_time_t'(item.deadline);
            tb_tag_next[item.axis] = tb_tag_next[item.axis] + 1'b1;
          end
          STIM_SAMPLE: begin
            sample.valid[item.axis] = 1'b1;
            for (int c = 0; c < CH_PER_AXIS; c++) begin
              sample.data[item.axis][c] = item.data[c*SAMPLE_W+:SAMPLE_W];
            end
            sample.settled[item.axis] = item.settled;
            sample.fault[item.axis]   = item.fault;
          end
          STIM_PAIR: begin
            angle.res_valid = 1'b1;
            angle.res_axis = AXIS_W'(item.axis);
            angle.res_pair = item.pair;
            angle.res_tag = item.stale ? tag_latest[item.axis] - 1'b1 : tag_latest[item.axis];
            angle.res_sin = item.sin_value;
            angle.res_cos = item.cos_value;
            pair_sent = 1'b1;
          end
          STIM_READY: events.compares_ready[item.axis] = 1'b1;
          STIM_VREF: vref.valid[item.axis] = 1'b1;
          STIM_RELEASE: trip.released[item.axis] = 1'b1;
          STIM_SAMPLE_EVENT: events.sample_event[item.axis] = 1'b1;
          default: ;
        endcase
        stim_q.delete(i);
      end else begin
        i++;
      end
    end

    cfg.axis_enable = tb_axis_enable;
    cfg.sensorless  = tb_sensorless;
    for (int n = 0; n < NUM_AXES; n++) begin
      // the modulator shows new on-times in the cycle after each sample event
      if (sample_event_prev[n]) begin
        for (int k = 0; k < NUM_LEGS; k++) sw.ontime_obs[n][k] = sid_period_t'($urandom);
      end
      sample_event_prev[n] = events.sample_event[n];
      cfg.cfg[n][EVENT_WORD] = sid_word_t'(tb_event_delay[n]);
      angle.omega_obs[n] = tb_omega_obs[n];
      cfg.cfg[n][CTRL_WORD] = tb_ctrl[n];
      cfg.ch_enable[n] = 4'hF;
      cfg.ref_dq[n] = tb_ref[n];
      angle.omega[n] = tb_omega[n];
      angle.valid[n] = tb_angle_valid[n] && !((cycle >= invalid_from[n]) && (cycle <= invalid_to[n]));
    end
    // axis 2 loses its angle for a stretch of every 12000 cycles
    if (invalid_cycling && ((cycle / 3000) % 4 == 3)) angle.valid[2] = 1'b0;
    trip.override = tb_override;
    trip.tripped = tb_tripped;
    pm.park_stop = tb_park_stop;
    pm.parked = tb_parked;
    apply_prev = events.apply_next;
  end

  // host model: copies the shadow mode word in the cycle after apply
  logic [NUM_AXES-1:0] apply_seen;

  // the host reset case is run at the top level
  assign cfg.host_reset = 1'b0;

  always @(posedge clk) begin
    apply_seen <= cfg.apply;
    for (int n = 0; n < NUM_AXES; n++) begin
      if (load_request[n]) begin
        cfg.prm[n][PRM_MODE] <= shadow_mode[n];
      end else if (apply_seen[n]) begin
        cfg.prm[n][PRM_MODE] <= shadow_mode[n];
      end
      if (commit_request[n]) begin
        cfg.commit_pending[n] <= 1'b1;
      end else if (apply_seen[n] || !rst_n) begin
        cfg.commit_pending[n] <= 1'b0;
      end
    end
  end

  // datapath model: busy for the job length, done in its last cycle
  int dp_left;
  logic dp_control;
  logic dp_hold;
  logic [AXIS_W-1:0] dp_axis;
  sid_law_e dp_law;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_left  <= 0;
      job.busy <= 1'b0;
      job.done <= 1'b0;
    end else if (job.issue) begin
      int length;
      length = (job.kind == JOB_CONTROL) ? dp_len_control : dp_len_prep;
      job.busy <= 1'b1;
      job.done <= (length == 1);
      dp_left <= length - 1;
      dp_control <= job.kind == JOB_CONTROL;
      dp_hold <= job.hold;
      dp_axis <= job.axis;
      dp_law <= job.law;
      if (job.busy) begin
        fail("issue while the datapath model is busy");
      end
    end else if (dp_left != 0) begin
      dp_left  <= dp_left - 1;
      job.done <= (dp_left == 1);
    end else begin
      // hysteresis laws end at the reference write, the others at the compare write
      if (job.done && dp_control && !dp_hold) begin
        if (dp_law == LAW_HYST_VAR || dp_law == LAW_HYST_LIM) begin
          schedule_pulse(STIM_VREF, int'(dp_axis), cycle);
        end else begin
          schedule_pulse(STIM_READY, int'(dp_axis), cycle + longint'(dp_write_delay));
        end
      end
      job.done <= 1'b0;
      job.busy <= 1'b0;
    end
  end

  // power manager model: registered datapath enable
  always @(posedge clk) begin
    if (!rst_n) begin
      pm.en_dp <= 1'b1;
    end else begin
      pm.en_dp <= !tb_dp_block && (pm.dp_request || job.busy);
    end
  end

  // reference model of the scheduling rules
  typedef struct {
    logic   trig;
    logic   samples;
    logic   park;
    logic   out;
    logic   late;
    longint deadline;
  } model_slot_t;

  model_slot_t slot[NUM_AXES];
  model_slot_t prev_slot[NUM_AXES];
  logic [CH_PER_AXIS*SAMPLE_W-1:0] m_data[NUM_AXES];
  logic [CH_PER_AXIS*SAMPLE_W-1:0] prev_data[NUM_AXES];
  logic m_bad[NUM_AXES];
  logic prev_bad[NUM_AXES];
  sid_trig_t m_pair[NUM_AXES][4];
  sid_trig_t prev_pair[NUM_AXES][4];
  logic prev_ready[NUM_AXES];
  logic prev_late_final[NUM_AXES];
  logic prev_retrigger[NUM_AXES];
  logic prev_override[NUM_AXES];
  sid_law_e prev_law[NUM_AXES];
  sid_word_t prev_ref[NUM_AXES];
  sid_omega_t prev_omega[NUM_AXES];
  logic prev_init_request[NUM_AXES];
  logic prev_law_to_pi[NUM_AXES];
  logic prev_commit_pending[NUM_AXES];
  logic prev_free[NUM_AXES];
  logic prev_armed[NUM_AXES];
  logic m_armed[NUM_AXES];
  logic armed_ready_prev[NUM_AXES];
  logic armed_trigger_prev[NUM_AXES];
  logic armed_flag_prev[NUM_AXES];
  logic prev_clear[NUM_AXES];
  logic prev_valid[NUM_AXES];
  logic prev_bank[NUM_AXES];
  logic prev_restart_request[NUM_AXES];
  logic prev_outage[NUM_AXES];
  logic m_restart_request[NUM_AXES];
  logic m_valid[NUM_AXES];
  logic m_bank[NUM_AXES];
  logic [EVENT_TAG_W-1:0] m_event_tag[NUM_AXES];
  logic [EVENT_TAG_W-1:0] m_tag_next[NUM_AXES];
  logic m_hyst[NUM_AXES];
  int e_reprep[NUM_AXES];
  int e_stale[NUM_AXES];

  // observer fields: the window centre of the latest sample event and of the samples, the
  // on-times taken with the samples, and the reseed flag
  logic m_angle_prev[NUM_AXES];
  logic m_reseed[NUM_AXES];
  logic prev_reseed[NUM_AXES];
  longint m_centre[NUM_AXES];
  longint m_sample_centre[NUM_AXES];
  longint prev_sample_centre[NUM_AXES];
  sid_period_t m_ontime[NUM_AXES][NUM_LEGS];
  sid_period_t prev_ontime[NUM_AXES][NUM_LEGS];
  logic m_ontime_known[NUM_AXES];
  logic prev_ontime_known[NUM_AXES];
  logic prev_sensorless[NUM_AXES];
  sid_omega_t prev_omega_obs[NUM_AXES];

  // deliveries since the last observing job, saturating at two, and whether the slot took the
  // latest samples at its trigger
  int m_deliveries[NUM_AXES];
  int prev_deliveries[NUM_AXES];
  logic m_valid_prev[NUM_AXES];
  logic m_slot_async[NUM_AXES];
  logic prev_slot_async[NUM_AXES];
  int e_gate_skip[NUM_AXES];
  int cov_reseed;
  int cov_observe;
  int cov_age_saturated;

  // jobs of each axis waiting for their write points, oldest first
  typedef enum int {
    POINT_COMPARES,
    POINT_VREF,
    POINT_DONE
  } point_e;

  typedef struct {
    longint deadline;
    logic   late;
    point_e point;
  } track_t;

  track_t track_q[NUM_AXES][$];
  int track_second;
  int track_dropped;
  int prev_prep_count[NUM_AXES];
  logic late_prev_cycle[NUM_AXES];
  logic provisional_refill[NUM_AXES];
  logic m_init_request[NUM_AXES];
  sid_law_e m_law_prev[NUM_AXES];
  logic m_enable_prev[NUM_AXES];
  logic m_parked_prev;
  logic m_complete_prev[NUM_AXES];
  logic m_dp_request_prev;
  logic m_park_stop_prev;
  int m_prep_count[NUM_AXES];
  int m_miss_run[NUM_AXES];
  logic m_run_valid;
  int m_run_axis;
  logic expect_pick;
  logic expect_apply[NUM_AXES];
  logic [NUM_AXES-1:0] apply_history[3];
  logic reserve_active;
  int reserve_axis;
  longint reserve_issue_cycle;
  longint latency_start[NUM_AXES];
  logic latency_running[NUM_AXES];

  // expected and observed counts
  int e_jobs[NUM_AXES];
  int e_refill[NUM_AXES];
  int e_late[NUM_AXES];
  int e_skip[NUM_AXES];
  int e_overrun_pulses[NUM_AXES];
  int e_missed_pulses[NUM_AXES];
  int e_apply_job[NUM_AXES];
  int e_apply_free[NUM_AXES];
  int e_preps[NUM_AXES];
  int e_latency_last[NUM_AXES];
  int e_latency_max[NUM_AXES];
  int o_overrun_pulses[NUM_AXES];
  int o_overrun_events[NUM_AXES];
  int o_skip_pulses[NUM_AXES];
  int o_missed_pulses[NUM_AXES];

  // issued jobs, for the directed checks
  typedef struct {
    longint at;
    int axis;
    sid_job_kind_e kind;
    logic init;
    logic hold;
    logic restart;
    logic bank;
    int chunk;
    logic prep_active;
    sid_law_e law;
    logic observe;
    logic reseed;
    int age;
    sid_period_t ontime[NUM_LEGS];
  } issued_t;

  issued_t issued_q[$];
  longint apply_cycle[NUM_AXES];

  function automatic logic earlier(input longint deadline_a, input int axis_a,
                                   input longint deadline_b, input int axis_b);
    if (deadline_a != deadline_b) begin
      return deadline_a < deadline_b;
    end
    return axis_a < axis_b;
  endfunction

  function automatic int missed_limit(input int axis);
    return int'(tb_ctrl[axis][7:0]);
  endfunction

  function automatic logic law_is_hyst(input sid_law_e law);
    return (law == LAW_HYST_VAR) || (law == LAW_HYST_LIM);
  endfunction

  function automatic logic [3:0] ch_ignore(input int axis);
    return tb_ctrl[axis][15:12];
  endfunction

  task automatic count_miss(input int axis, input logic clear_run);
    int next;
    next = m_miss_run[axis] + 1;
    if ((missed_limit(axis) != 0) && (next == missed_limit(axis))) begin
      e_missed_pulses[axis]++;
    end
    m_miss_run[axis] = clear_run ? 0 : next;
  endtask

  task automatic model_reset();
    for (int n = 0; n < NUM_AXES; n++) begin
      slot[n] = '{default: '0};
      prev_slot[n] = '{default: '0};
      m_bad[n] = 1'b1;
      prev_ready[n] = 1'b0;
      prev_armed[n] = 1'b0;
      m_armed[n] = 1'b0;
      armed_ready_prev[n] = 1'b0;
      armed_trigger_prev[n] = 1'b0;
      armed_flag_prev[n] = 1'b0;
      provisional_refill[n] = 1'b0;
      late_prev_cycle[n] = 1'b0;
      m_init_request[n] = 1'b1;
      m_restart_request[n] = 1'b1;
      m_valid[n] = 1'b0;
      m_bank[n] = 1'b0;
      m_event_tag[n] = '0;
      m_tag_next[n] = '0;
      m_hyst[n] = 1'b0;
      m_angle_prev[n] = 1'b0;
      m_reseed[n] = 1'b0;
      prev_reseed[n] = 1'b0;
      m_deliveries[n] = 0;
      prev_deliveries[n] = 0;
      m_valid_prev[n] = 1'b0;
      m_slot_async[n] = 1'b0;
      prev_slot_async[n] = 1'b0;
      m_centre[n] = -1_000_000_000;
      m_sample_centre[n] = -1_000_000_000;
      prev_sample_centre[n] = -1_000_000_000;
      e_gate_skip[n] = 0;
      track_q[n].delete();
      e_reprep[n] = 0;
      e_stale[n] = 0;
      m_law_prev[n] = LAW_PI;
      m_enable_prev[n] = 1'b0;
      m_prep_count[n] = 0;
      m_miss_run[n] = 0;
      expect_apply[n] = 1'b0;
      latency_running[n] = 1'b0;
      e_jobs[n] = 0;
      e_refill[n] = 0;
      e_late[n] = 0;
      e_skip[n] = 0;
      e_overrun_pulses[n] = 0;
      e_missed_pulses[n] = 0;
      e_apply_job[n] = 0;
      e_apply_free[n] = 0;
      e_preps[n] = 0;
      e_latency_last[n] = 0;
      e_latency_max[n] = 0;
      o_overrun_pulses[n] = 0;
      o_overrun_events[n] = 0;
      o_skip_pulses[n] = 0;
      o_missed_pulses[n] = 0;
    end
    m_parked_prev = 1'b0;
    m_dp_request_prev = 1'b0;
    m_park_stop_prev = 1'b0;
    for (int n = 0; n < NUM_AXES; n++) begin
      m_complete_prev[n] = 1'b0;
      prev_outage[n] = 1'b0;
    end
    m_run_valid = 1'b0;
    track_second = 0;
    track_dropped = 0;
    expect_pick = 1'b0;
    reserve_active = 1'b0;
    for (int h = 0; h < 3; h++) begin
      apply_history[h] = '0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_step();
    end
    cycle++;
  end

  task automatic check_issue();
    int a;
    a = int'(job.axis);
    if (job.kind == JOB_CONTROL) begin
      issued_t record;
      logic expected_init;
      if (!prev_ready[a]) begin
        fail($sformatf("control job of axis %0d issued from a slot that was not ready", a));
      end
      if (reserve_active) begin
        if (a != reserve_axis) begin
          fail($sformatf(
               "axis %0d issued while axis %0d held the apply reservation", a, reserve_axis));
        end
      end else begin
        for (int b = 0; b < NUM_AXES; b++) begin
          if ((b != a) && prev_ready[b] && earlier(
                  prev_slot[b].deadline, b, prev_slot[a].deadline, a
              )) begin
            fail($sformatf("axis %0d issued ahead of axis %0d with an earlier deadline", a, b));
          end
        end
      end
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        if (job.sample[c] !== prev_data[a][c*SAMPLE_W+:SAMPLE_W]) begin
          fail($sformatf("axis %0d sample %0d differs", a, c));
        end
      end
      if (job.sin_park !== prev_pair[a][0] || job.cos_park !== prev_pair[a][1] ||
          job.sin_out !== prev_pair[a][2] || job.cos_out !== prev_pair[a][3]) begin
        fail($sformatf("axis %0d sine or cosine differs", a));
      end
      if (job.law !== prev_law[a]) begin
        fail($sformatf("axis %0d law %0d, expected %0d", a, job.law, prev_law[a]));
      end
      if (job.hold !== prev_override[a]) begin
        fail($sformatf("axis %0d hold %0b, expected %0b", a, job.hold, prev_override[a]));
      end
      // requests raised in the pick cycle go with the job
      expected_init = !prev_override[a] &&
          (prev_init_request[a] || prev_law_to_pi[a] || prev_outage[a]);
      if (job.init !== expected_init) begin
        fail($sformatf("axis %0d init %0b, expected %0b", a, job.init, expected_init));
      end
      if (job.restart !== (expected_init && (prev_restart_request[a] || prev_outage[a]))) begin
        fail($sformatf(
             "axis %0d restart %0b, expected %0b",
             a,
             job.restart,
             expected_init && (prev_restart_request[a] || prev_outage[a])
             ));
      end
      if (!prev_valid[a]) begin
        fail($sformatf("axis %0d issued without valid coefficients", a));
      end
      if (job.coef_bank !== prev_bank[a] || job.prep_active !== 1'b0) begin
        fail($sformatf(
             "axis %0d control job reads bank %0b, active bank %0b", a, job.coef_bank, prev_bank[a]
             ));
      end
      if (job.id_ref !== prev_ref[a][15:0] || job.iq_ref !== prev_ref[a][31:16]) begin
        fail($sformatf("axis %0d references differ", a));
      end
      if (job.omega !== prev_omega[a]) begin
        fail($sformatf("axis %0d speed differs", a));
      end
      begin
        longint age;
        logic   expected_observe;
        logic   expected_reseed;
        expected_observe = prev_sensorless[a] && (prev_deliveries[a] != 0);
        expected_reseed = prev_reseed[a] ||
            (expected_observe && prev_slot_async[a] && (prev_deliveries[a] >= 2));
        age = cycle - prev_sample_centre[a];
        if (age > AGE_MAX) age = AGE_MAX;
        if (age == AGE_MAX) cov_age_saturated++;
        if (job.observe !== expected_observe || job.reseed !== expected_reseed) begin
          fail($sformatf(
               "axis %0d observe %0b reseed %0b, expected %0b and %0b",
               a,
               job.observe,
               job.reseed,
               expected_observe,
               expected_reseed
               ));
        end
        // a restart job without the observer leaves the next observing job to re-seed
        if (expected_observe) begin
          m_deliveries[a] = int'(m_valid_prev[a]);
        end else if (prev_sensorless[a] && job.restart) begin
          m_deliveries[a] = 2;
        end
        if (job.omega_obs !== prev_omega_obs[a]) fail($sformatf("axis %0d omega_obs differs", a));
        if (int'(job.age) != int'(age)) begin
          fail($sformatf("axis %0d age %0d, expected %0d", a, job.age, age));
        end
        if (prev_ontime_known[a]) begin
          for (int k = 0; k < NUM_LEGS; k++) begin
            if (job.ontime_obs[k] !== prev_ontime[a][k]) begin
              fail($sformatf(
                   "axis %0d ontime_obs[%0d] %0d, expected %0d",
                   a,
                   k,
                   job.ontime_obs[k],
                   prev_ontime[a][k]
                   ));
            end
          end
        end
        if (job.observe) cov_observe++;
        if (job.reseed) cov_reseed++;
        m_reseed[a] = 1'b0;
      end

      if (prev_retrigger[a]) begin
        provisional_refill[a] = 1'b0;
      end else begin
        slot[a] = '{default: '0};
      end
      m_run_valid = 1'b1;
      m_run_axis  = a;
      if (!prev_clear[a]) begin
        track_t entry;
        entry.deadline = prev_slot[a].deadline;
        entry.late = prev_late_final[a];
        if (prev_override[a]) entry.point = POINT_DONE;
        else if (law_is_hyst(prev_law[a])) entry.point = POINT_VREF;
        else entry.point = POINT_COMPARES;
        if (track_q[a].size() == 1) track_second++;
        if (track_q[a].size() == 2) begin
          void'(track_q[a].pop_front());
          track_dropped++;
        end
        track_q[a].push_back(entry);
      end
      if (!prev_override[a]) begin
        m_hyst[a] = law_is_hyst(prev_law[a]);
      end
      e_jobs[a]++;
      m_miss_run[a] = 0;
      if (!prev_override[a]) begin
        m_init_request[a] = 1'b0;
        m_restart_request[a] = 1'b0;
      end
      reserve_active = 1'b0;
      record.at = cycle;
      record.axis = a;
      record.kind = job.kind;
      record.init = job.init;
      record.hold = job.hold;
      record.restart = job.restart;
      record.bank = job.coef_bank;
      record.chunk = 0;
      record.prep_active = 1'b0;
      record.law = job.law;
      record.observe = job.observe;
      record.reseed = job.reseed;
      record.age = int'(job.age);
      record.ontime = job.ontime_obs;
      issued_q.push_back(record);
    end else begin
      issued_t record;
      for (int b = 0; b < NUM_AXES; b++) begin
        if (prev_ready[b]) begin
          fail($sformatf("preparation issued while axis %0d was ready", b));
        end
      end
      if (!(prev_commit_pending[a] || !prev_valid[a]) || (prev_prep_count[a] >= PREP_CHUNKS)) begin
        fail($sformatf("preparation of axis %0d without a commit that needs it", a));
      end
      begin
        int expected_axis;
        expected_axis = -1;
        for (int b = NUM_AXES - 1; b >= 0; b--) begin
          if ((prev_commit_pending[b] || !prev_valid[b]) && (prev_prep_count[b] < PREP_CHUNKS))
            expected_axis = b;
        end
        for (int b = NUM_AXES - 1; b >= 0; b--) begin
          if (!prev_valid[b] && (prev_prep_count[b] < PREP_CHUNKS)) expected_axis = b;
        end
        for (int b = NUM_AXES - 1; b >= 0; b--) begin
          if ((prev_commit_pending[b] || !prev_valid[b]) && (prev_prep_count[b] < PREP_CHUNKS) &&
              (prev_prep_count[b] != 0))
            expected_axis = b;
        end
        if (a != expected_axis) begin
          fail($sformatf("preparation of axis %0d, expected axis %0d", a, expected_axis));
        end
      end
      if (int'(job.chunk) != prev_prep_count[a]) begin
        fail($sformatf("axis %0d chunk %0d, expected %0d", a, job.chunk, prev_prep_count[a]));
      end
      if (job.prep_active !== !prev_valid[a]) begin
        fail($sformatf("axis %0d chunk with prep_active %0b", a, job.prep_active));
      end
      if (job.coef_bank !== !prev_bank[a]) begin
        fail($sformatf("axis %0d chunk writes the active bank", a));
      end
      if (job.init || job.hold || job.restart || job.observe || job.reseed) begin
        fail($sformatf("axis %0d chunk carries init, hold, restart, observe or reseed", a));
      end
      m_prep_count[a]++;
      e_preps[a]++;
      record.at = cycle;
      record.axis = a;
      record.kind = job.kind;
      record.init = job.init;
      record.hold = job.hold;
      record.restart = job.restart;
      record.bank = job.coef_bank;
      record.chunk = int'(job.chunk);
      record.prep_active = job.prep_active;
      record.law = job.law;
      record.observe = job.observe;
      record.reseed = job.reseed;
      record.age = int'(job.age);
      record.ontime = job.ontime_obs;
      issued_q.push_back(record);
    end
  endtask

  task automatic model_step();
    logic any_ready;
    logic track_late_now[NUM_AXES];
    sid_prm_mode_t mode[NUM_AXES];

    for (int n = 0; n < NUM_AXES; n++) begin
      mode[n] = sid_prm_mode_t'(cfg.prm[n][PRM_MODE]);
    end

    // an axis is armed by a marked event while its set is ready, until the apply
    for (int n = 0; n < NUM_AXES; n++) begin
      if (cfg.apply[n] || !armed_ready_prev[n]) m_armed[n] = 1'b0;
      else if (armed_trigger_prev[n]) m_armed[n] = armed_flag_prev[n];
    end

    // issue of the previous cycle's pick
    if (reserve_active && (cycle > reserve_issue_cycle)) begin
      reserve_active = 1'b0;
    end
    if (job.issue) begin
      check_issue();
    end

    // state bits of the status word
    for (int n = 0; n < NUM_AXES; n++) begin
      sid_word_t state;
      sid_word_t expected;
      state = cfg.sched_status[n][ST_STATE-ST_SCHED_FIRST];
      expected = '0;
      expected[4] = m_run_valid && (m_run_axis == n);
      expected[5] = m_init_request[n];
      expected[6] = m_restart_request[n];
      expected[7] = m_bank[n];
      expected[12:8] = 5'(m_prep_count[n]);
      expected[13] = m_valid[n];
      if (state[13:4] !== expected[13:4]) begin
        fail($sformatf("axis %0d state bits 0x%03h, expected 0x%03h", n, state[13:4], expected[13:4]
             ));
      end
    end
    if (expect_pick && !job.issue && (cfg.apply == '0)) begin
      fail("a ready slot was not picked while the datapath was free");
    end

    // apply
    for (int n = 0; n < NUM_AXES; n++) begin
      if (cfg.apply[n]) begin
        if (!prev_commit_pending[n] || !prev_valid[n] || (prev_prep_count[n] < PREP_CHUNKS)) begin
          fail($sformatf("apply of axis %0d without a prepared commit", n));
        end
        if (prev_free[n]) begin
          e_apply_free[n]++;
        end else if (prev_ready[n] && prev_armed[n]) begin
          e_apply_job[n]++;
          reserve_active = 1'b1;
          reserve_axis = n;
          reserve_issue_cycle = cycle + 3;
        end else begin
          fail($sformatf("apply of axis %0d with neither a job nor a reason to apply alone", n));
        end
        m_prep_count[n] = 0;
        apply_cycle[n]  = cycle;
      end else if (expect_apply[n]) begin
        fail($sformatf("apply of axis %0d expected", n));
      end
    end

    // refills of the previous cycle that were not issued
    for (int n = 0; n < NUM_AXES; n++) begin
      if (provisional_refill[n]) begin
        e_refill[n]++;
        if (!late_prev_cycle[n]) begin
          e_overrun_pulses[n]++;
        end
        count_miss(n, 1'b0);
        m_reseed[n] = 1'b1;
        provisional_refill[n] = 1'b0;
      end
    end

    // observed pulses
    for (int n = 0; n < NUM_AXES; n++) begin
      o_overrun_pulses[n] += int'(fault.overrun[n]);
      o_overrun_events[n] += int'(cfg.evt_overrun[n]);
      o_skip_pulses[n] += int'(cfg.evt_skipped[n]);
      o_missed_pulses[n] += int'(fault.missed[n]);
      if (fault.overrun[n] !== cfg.evt_overrun[n]) begin
        fail("overrun fault and event differ");
      end
    end

    // snapshot of this cycle's state for the next cycle's issue check
    any_ready = 1'b0;
    for (int n = 0; n < NUM_AXES; n++) begin
      prev_slot[n] = slot[n];
      prev_data[n] = m_data[n];
      prev_bad[n]  = m_bad[n];
      for (int p = 0; p < 4; p++) begin
        prev_pair[n][p] = m_pair[n][p];
      end
      prev_ready[n] = slot[n].trig && slot[n].samples && slot[n].park && slot[n].out && !m_bad[n] &&
          m_valid[n] && angle.valid[n];
      any_ready |= prev_ready[n];
      prev_override[n] = trip.override[n];
      prev_law[n] = mode[n].law;
      prev_ref[n] = cfg.ref_dq[n];
      prev_omega[n] = angle.omega[n];
      prev_law_to_pi[n] = (mode[n].law == LAW_PI) && (m_law_prev[n] != LAW_PI);
      prev_init_request[n] = m_init_request[n];
      prev_commit_pending[n] = cfg.commit_pending[n] && !cfg.apply[n] && !apply_history[0][n];
      prev_free[n] = !cfg.axis_enable[n] || trip.tripped[n] || pm.parked ||
          (m_armed[n] && (m_miss_run[n] != 0));
      prev_armed[n] = m_armed[n];
      armed_ready_prev[n] = prev_commit_pending[n] && m_valid[n] &&
          (m_prep_count[n] >= PREP_CHUNKS);
      armed_trigger_prev[n] = events.job_event[n] && cfg.axis_enable[n] && !pm.parked;
      armed_flag_prev[n] = events.job_apply[n];
      prev_prep_count[n] = m_prep_count[n];
      prev_retrigger[n] = 1'b0;
      prev_clear[n] = !cfg.axis_enable[n] || pm.parked;
      prev_valid[n] = m_valid[n];
      prev_bank[n] = m_bank[n];
      prev_restart_request[n] = m_restart_request[n];
      prev_reseed[n] = m_reseed[n];
      prev_sample_centre[n] = m_sample_centre[n];
      prev_ontime[n] = m_ontime[n];
      prev_ontime_known[n] = m_ontime_known[n];
      prev_sensorless[n] = cfg.sensorless[n];
      prev_deliveries[n] = m_deliveries[n];
      prev_slot_async[n] = m_slot_async[n];
      prev_omega_obs[n] = angle.omega_obs[n];
      if (cfg.coef_valid[n] !== m_valid[n] || cfg.coef_active[n] !== m_bank[n]) begin
        fail($sformatf(
             "axis %0d coefficients valid %0b bank %0b, expected %0b and %0b",
             n,
             cfg.coef_valid[n],
             cfg.coef_active[n],
             m_valid[n],
             m_bank[n]
             ));
      end
    end

    // issued jobs up to their write points
    for (int n = 0; n < NUM_AXES; n++) begin
      logic hit;
      track_late_now[n] = 1'b0;
      for (int e = 0; e < track_q[n].size(); e++) begin
        if (!track_q[n][e].late && (cycle >= track_q[n][e].deadline)) begin
          track_q[n][e].late = 1'b1;
          track_late_now[n]  = 1'b1;
        end
      end
      if (track_late_now[n]) e_late[n]++;
      if (track_q[n].size() != 0) begin
        case (track_q[n][0].point)
          POINT_COMPARES: hit = events.compares_ready[n];
          POINT_VREF: hit = vref.valid[n];
          default: hit = job.done && m_run_valid && (m_run_axis == n);
        endcase
        if (hit) void'(track_q[n].pop_front());
      end
      if (!cfg.axis_enable[n] || pm.parked) track_q[n].delete();
    end
    if (m_run_valid && job.done) begin
      m_run_valid = 1'b0;
    end

    // slots
    for (int n = 0; n < NUM_AXES; n++) begin
      logic trigger;
      logic clear;
      logic complete;
      logic skip;
      logic late_now;
      trigger = events.job_event[n] && cfg.axis_enable[n] && !pm.parked;
      clear = !cfg.axis_enable[n] || pm.parked;
      complete = slot[n].trig && slot[n].samples && slot[n].park && slot[n].out;
      skip = complete && (m_bad[n] || !m_valid[n] || !angle.valid[n]);

      // early wake: the datapath request comes with the slot's last input
      if (complete && !m_complete_prev[n] && !m_park_stop_prev && !m_dp_request_prev) begin
        fail($sformatf("axis %0d: slot complete without dp_request in the cycle of its last input",
                       n));
      end
      m_complete_prev[n] = complete;
      late_now = slot[n].trig && !slot[n].late && (cycle >= slot[n].deadline) && !clear;
      late_prev_cycle[n] = late_now || track_late_now[n];
      if (late_now) begin
        e_late[n]++;
        slot[n].late = 1'b1;
      end
      if (late_prev_cycle[n]) begin
        e_overrun_pulses[n]++;
      end
      prev_late_final[n] = slot[n].late;
      // a skip while the angle is not valid is a gate skip, apart from the run
      if (skip) begin
        m_reseed[n] = 1'b1;
        if (!angle.valid[n]) begin
          if (e_gate_skip[n] < AGE_MAX) e_gate_skip[n]++;
        end else begin
          e_skip[n]++;
          count_miss(n, clear);
        end
      end

      if (clear) begin
        slot[n] = '{default: '0};
        m_miss_run[n] = 0;
      end else if (trigger) begin
        if (slot[n].trig && !skip) begin
          provisional_refill[n] = 1'b1;
          prev_retrigger[n] = 1'b1;
        end
        slot[n] = '{default: '0};
        slot[n].trig = 1'b1;
        slot[n].samples = mode[n].async_enable;
        slot[n].deadline = cycle + longint'(events.deadline[n]);
        m_slot_async[n] = mode[n].async_enable;
      end else if (skip) begin
        slot[n] = '{default: '0};
      end else if (slot[n].trig) begin
        if (sample.valid[n]) slot[n].samples = 1'b1;
        if (angle.res_valid && (int'(angle.res_axis) == n) && (angle.res_tag == m_event_tag[n])) begin
          if (angle.res_pair == PAIR_PARK) slot[n].park = 1'b1;
          else slot[n].out = 1'b1;
        end
      end

      if (sample.valid[n] && (m_deliveries[n] < 2)) m_deliveries[n]++;
      m_valid_prev[n] = sample.valid[n];

      // samples in the cycle of a sample event belong to the event before
      if (sample.valid[n]) begin
        m_sample_centre[n] = m_centre[n];
        m_ontime[n] = sw.ontime_obs[n];
        m_ontime_known[n] = 1'b1;
      end
      if (events.sample_event[n]) begin
        m_centre[n] = cycle - longint'(cfg.cfg[n][EVENT_WORD][15:0]);
      end
      if (sample.valid[n]) begin
        for (int c = 0; c < CH_PER_AXIS; c++) begin
          m_data[n][c*SAMPLE_W+:SAMPLE_W] = sample.data[n][c];
        end
        m_bad[n] = |((~sample.settled[n] | sample.fault[n]) & ~ch_ignore(n));
      end
      if (angle.res_valid && (int'(angle.res_axis) == n) && (angle.res_tag != m_event_tag[n])) begin
        e_stale[n]++;
      end
      if (angle.res_valid && (int'(angle.res_axis) == n) && (angle.res_tag == m_event_tag[n])) begin
        if (angle.res_pair == PAIR_PARK) begin
          m_pair[n][0] = angle.res_sin;
          m_pair[n][1] = angle.res_cos;
        end else begin
          m_pair[n][2] = angle.res_sin;
          m_pair[n][3] = angle.res_cos;
        end
      end

      if (events.job_event[n]) begin
        m_event_tag[n] = m_tag_next[n];
        m_tag_next[n]  = m_tag_next[n] + 1'b1;
      end

      // latency
      if ((m_hyst[n] ? vref.valid[n] : events.compares_ready[n]) && latency_running[n]) begin
        int value;
        value = int'(cycle - latency_start[n]);
        e_latency_last[n] = value;
        if (value > e_latency_max[n]) e_latency_max[n] = value;
      end
      if (sample.valid[n]) begin
        latency_running[n] = 1'b1;
        latency_start[n]   = cycle;
      end else if (m_hyst[n] ? vref.valid[n] : events.compares_ready[n]) begin
        latency_running[n] = 1'b0;
      end
    end

    // init and restart requests, banks and preparation counts
    for (int n = 0; n < NUM_AXES; n++) begin
      logic outage;
      outage = trip.released[n] || trip.override[n] || (cfg.axis_enable[n] && !m_enable_prev[n]) ||
          (m_parked_prev && !pm.parked) || (angle.valid[n] && !m_angle_prev[n]);
      m_angle_prev[n] = angle.valid[n];
      prev_outage[n] = outage;
      if (outage || prev_law_to_pi[n]) begin
        m_init_request[n] = 1'b1;
      end
      if (outage) begin
        m_restart_request[n] = 1'b1;
      end
      m_law_prev[n] = mode[n].law;
      m_enable_prev[n] = cfg.axis_enable[n];
      if (apply_history[0][n]) begin
        m_bank[n] = !m_bank[n];
      end
      if (!m_valid[n] && (m_prep_count[n] >= PREP_CHUNKS) && !job.busy && !job.issue) begin
        m_valid[n] = 1'b1;
        m_bank[n] = !m_bank[n];
        m_prep_count[n] = 0;
        e_reprep[n]++;
      end else if (m_valid[n] && !cfg.commit_pending[n]) begin
        m_prep_count[n] = 0;
      end
    end
    m_parked_prev = pm.parked;
    m_dp_request_prev = pm.dp_request;
    m_park_stop_prev = pm.park_stop;

    // what must happen next
    expect_pick = any_ready && pm.en_dp && !job.busy && !pm.park_stop && !job.issue &&
        (cfg.apply == '0) && (apply_history[0] == '0) && (apply_history[1] == '0);
    for (int n = 0; n < NUM_AXES; n++) begin
      expect_apply[n] = prev_commit_pending[n] && prev_valid[n] && (prev_prep_count[n] >= PREP_CHUNKS) &&
          prev_free[n] && (apply_history[0] == '0) && !job.busy && !job.issue;
    end
    apply_history[1] = apply_history[0];
    apply_history[0] = cfg.apply;
  endtask

  // checks of the status words against the model
  task automatic check_status(input string name);
    for (int n = 0; n < NUM_AXES; n++) begin
      sid_word_t jobs;
      sid_word_t overrun;
      sid_word_t skipped;
      sid_word_t latency;
      sid_word_t applied;
      jobs = cfg.sched_status[n][ST_JOBS-ST_SCHED_FIRST];
      overrun = cfg.sched_status[n][ST_OVERRUN-ST_SCHED_FIRST];
      skipped = cfg.sched_status[n][ST_SKIPPED-ST_SCHED_FIRST];
      latency = cfg.sched_status[n][ST_LATENCY-ST_SCHED_FIRST];
      applied = cfg.sched_status[n][ST_APPLY-ST_SCHED_FIRST];
      if (int'(jobs) != e_jobs[n]) begin
        fail($sformatf("%s axis %0d: %0d jobs, expected %0d", name, n, jobs, e_jobs[n]));
      end
      if (int'(overrun[15:0]) != e_refill[n] || int'(overrun[31:16]) != e_late[n]) begin
        fail($sformatf(
             "%s axis %0d: overruns %0d/%0d, expected %0d/%0d",
             name,
             n,
             overrun[15:0],
             overrun[31:16],
             e_refill[n],
             e_late[n]
             ));
      end
      if (int'(skipped[15:0]) != e_skip[n] || int'(skipped[31:16]) != m_miss_run[n]) begin
        fail($sformatf(
             "%s axis %0d: skipped %0d run %0d, expected %0d run %0d",
             name,
             n,
             skipped[15:0],
             skipped[31:16],
             e_skip[n],
             m_miss_run[n]
             ));
      end
      if (int'(latency[15:0]) != e_latency_last[n] || int'(latency[31:16]) != e_latency_max[n]) begin
        fail($sformatf(
             "%s axis %0d: latency %0d/%0d, expected %0d/%0d",
             name,
             n,
             latency[15:0],
             latency[31:16],
             e_latency_last[n],
             e_latency_max[n]
             ));
      end
      if (int'(applied[15:0]) != e_apply_job[n] || int'(applied[31:16]) != e_apply_free[n]) begin
        fail($sformatf(
             "%s axis %0d: applies %0d/%0d, expected %0d/%0d",
             name,
             n,
             applied[15:0],
             applied[31:16],
             e_apply_job[n],
             e_apply_free[n]
             ));
      end
      if (o_overrun_pulses[n] != e_overrun_pulses[n] || o_overrun_events[n] != e_overrun_pulses[n]) begin
        fail($sformatf(
             "%s axis %0d: %0d overrun pulses, expected %0d",
             name,
             n,
             o_overrun_pulses[n],
             e_overrun_pulses[n]
             ));
      end
      if (int'(cfg.sched_status[n][ST_GATE_SKIPS-ST_SCHED_FIRST]) != e_gate_skip[n]) begin
        fail($sformatf(
             "%s axis %0d: SCHED_GATE_SKIPS 0x%08h, expected %0d",
             name,
             n,
             cfg.sched_status[n][ST_GATE_SKIPS-ST_SCHED_FIRST],
             e_gate_skip[n]
             ));
      end
      if (cfg.sched_status[n][ST_SCHED_WORDS-1] != '0) begin
        fail($sformatf("%s axis %0d: the last SCHED word does not read zero", name, n));
      end
      if (o_skip_pulses[n] != e_skip[n]) begin
        fail($sformatf(
             "%s axis %0d: %0d skipped pulses, expected %0d", name, n, o_skip_pulses[n], e_skip[n]
             ));
      end
      if (o_missed_pulses[n] != e_missed_pulses[n]) begin
        fail($sformatf(
             "%s axis %0d: %0d missed pulses, expected %0d",
             name,
             n,
             o_missed_pulses[n],
             e_missed_pulses[n]
             ));
      end
    end
  endtask

  // sequencing helpers
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_quiet();
    int quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(negedge clk);
      if ((stim_q.size() == 0) && !job.busy && !job.issue && !pm.dp_request) quiet++;
      else quiet = 0;
    end
  endtask

  task automatic set_mode(input int axis, input sid_law_e law, input logic async_enable);
    shadow_mode[axis] = '0;
    shadow_mode[axis].law = law;
    shadow_mode[axis].async_enable = async_enable;
    load_request[axis] = 1'b1;
    @(negedge clk);
    load_request[axis] = 1'b0;
  endtask

  task automatic commit(input int axis, input sid_law_e law);
    shadow_mode[axis].law = law;
    commit_request[axis]  = 1'b1;
    @(negedge clk);
    commit_request[axis] = 1'b0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    stim_q.delete();
    tb_axis_enable = '0;
    tb_override = '0;
    tb_tripped = '0;
    tb_park_stop = 1'b0;
    tb_parked = 1'b0;
    tb_dp_block = 1'b0;
    tb_angle_valid = '1;
    tb_sensorless = '0;
    invalid_cycling = 1'b0;
    dp_len_control = 100;
    dp_len_prep = 16;
    dp_write_delay = 6;
    commit_request = '0;
    load_request = '0;
    for (int n = 0; n < NUM_AXES; n++) begin
      tb_tag_next[n] = '0;
      tb_ctrl[n] = '0;
      tb_ref[n] = $urandom;
      tb_omega[n] = $urandom;
      tb_omega_obs[n] = $urandom;
      tb_event_delay[n] = 0;
      invalid_from[n] = -1;
      invalid_to[n] = -1;
      shadow_mode[n] = '0;
      shadow_mode[n].law = LAW_DEADBEAT;
    end
    load_request = '1;
    wait_cycles(4);
    load_request = '0;
    rst_n = 1'b1;
    release_cycle = cycle;
    wait_reprep();
    issued_q.delete();
  endtask

  // the active sets are prepared again after every core reset
  task automatic wait_reprep();
    int waited;
    waited = 0;
    while ((cfg.coef_valid !== '1) || job.busy || job.issue) begin
      @(negedge clk);
      waited++;
      if (waited > NUM_AXES * PREP_CHUNKS * (dp_len_prep + 4) + 20) begin
        fail("coefficients not valid after the re-preparation");
        break;
      end
    end
  endtask

  task automatic enable_axes(input logic [NUM_AXES-1:0] axes);
    tb_axis_enable = axes;
    wait_cycles(2);
  endtask

  function automatic int count_issued(input int axis, input sid_job_kind_e kind);
    int total;
    total = 0;
    foreach (issued_q[i]) begin
      if (issued_q[i].axis == axis && issued_q[i].kind == kind) total++;
    end
    return total;
  endfunction

  // tests
  task automatic test_single();
    longint last;
    longint at;
    do_reset();
    enable_axes(4'b0001);
    at = cycle + 5;
    full_event(0, at, 1500, 20, 60, 4'hF, 4'h0, last);
    wait_quiet();
    if (issued_q.size() != 1) begin
      fail($sformatf("single: %0d jobs issued", issued_q.size()));
    end else if (issued_q[0].at != last + 2) begin
      fail($sformatf("single: issued in cycle %0d, expected %0d", issued_q[0].at, last + 2));
    end
    check_status("single");
  endtask

  task automatic test_coincident();
    longint last;
    longint at;
    int deadlines[NUM_AXES];
    int order[NUM_AXES];
    deadlines = '{1300, 800, 1000, 800};
    order = '{1, 3, 2, 0};
    do_reset();
    dp_len_control = 60;
    enable_axes(4'b1111);
    at = cycle + 5;
    for (int n = 0; n < NUM_AXES; n++) begin
      schedule_event(n, at, deadlines[n]);
      schedule_samples(n, at + 40, 4'hF, 4'h0);
    end
    for (int n = 0; n < NUM_AXES; n++) begin
      schedule_pair(n, at + 10, PAIR_PARK);
      schedule_pair(n, at + 10, PAIR_OUT);
    end
    wait_quiet();
    if (issued_q.size() != NUM_AXES) begin
      fail($sformatf("coincident: %0d jobs issued", issued_q.size()));
    end else begin
      for (int i = 0; i < NUM_AXES; i++) begin
        if (issued_q[i].axis != order[i]) begin
          fail($sformatf(
               "coincident: job %0d went to axis %0d, expected %0d", i, issued_q[i].axis, order[i]
               ));
        end
      end
    end
    check_status("coincident");
  endtask

  task automatic test_wrap();
    longint last;
    longint at;
    do_reset();
    dp_len_control = 30;
    enable_axes(4'b0011);

    // the time counter is 0 in the first cycle after reset; run up to just before its wrap
    wait_cycles(int'(release_cycle + TIME_WRAP - 120 - cycle));
    at = cycle;
    // axis 1 is triggered first but its deadline lies past the wrap
    full_event(1, at, 250, 10, 32, 4'hF, 4'h0, last);
    full_event(0, at + 2, 100, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (issued_q.size() != 2 || issued_q[0].axis != 0 || issued_q[1].axis != 1) begin
      fail("wrap: jobs not issued in deadline order across the wrap");
    end
    check_status("wrap");
  endtask

  task automatic test_overrun_refill();
    longint last;
    longint at;
    do_reset();
    enable_axes(4'b0001);
    tb_dp_block = 1'b1;
    at = cycle + 5;
    full_event(0, at, 2000, 10, 30, 4'hF, 4'h0, last);
    wait_cycles(60);
    full_event(0, cycle + 2, 2000, 10, 30, 4'hF, 4'h0, last);
    wait_cycles(60);
    if (issued_q.size() != 0) fail("refill: job issued while the datapath was held off");
    tb_dp_block = 1'b0;
    wait_quiet();
    if (issued_q.size() != 1) fail($sformatf("refill: %0d jobs issued", issued_q.size()));
    if (e_refill[0] != 1) fail("refill: model saw no refill");
    check_status("refill");
  endtask

  task automatic test_overrun_late();
    longint last;
    longint at;
    do_reset();
    dp_len_control = 300;
    enable_axes(4'b0011);
    at = cycle + 5;
    // axis 0 runs past its deadline; axis 1 waits past its own
    full_event(0, at, 200, 10, 30, 4'hF, 4'h0, last);
    full_event(1, at + 1, 250, 10, 40, 4'hF, 4'h0, last);
    wait_quiet();
    if (issued_q.size() != 2) fail($sformatf("late: %0d jobs issued", issued_q.size()));
    if (e_late[0] != 1 || e_late[1] != 1) begin
      fail($sformatf("late: model counts %0d and %0d", e_late[0], e_late[1]));
    end
    check_status("late");
  endtask

  // Every event replaces a slot in the cycle its deadline is reached, so each replaced slot is both
  // refilled and late, with one pulse for the two.
  task automatic test_overrun_coincident();
    localparam int PERIOD = 16;
    localparam int EVENTS = 4;
    longint at;
    sid_word_t overrun;
    do_reset();
    enable_axes(4'b0001);
    at = cycle + 5;
    for (int i = 0; i < EVENTS; i++) begin
      schedule_event(0, at + longint'(i * PERIOD), PERIOD);
    end
    wait_cycles(EVENTS * PERIOD + 20);
    overrun = cfg.sched_status[0][ST_OVERRUN-ST_SCHED_FIRST];
    if (int'(overrun[15:0]) != EVENTS - 1 || int'(overrun[31:16]) != EVENTS) begin
      fail($sformatf(
           "coincident overrun: %0d refills and %0d late, expected %0d and %0d",
           overrun[15:0],
           overrun[31:16],
           EVENTS - 1,
           EVENTS
           ));
    end
    if (o_overrun_pulses[0] != EVENTS) begin
      fail($sformatf("coincident overrun: %0d pulses, expected %0d", o_overrun_pulses[0], EVENTS));
    end
    if (issued_q.size() != 0) fail("coincident overrun: job issued without inputs");
    check_status("coincident overrun");
  endtask

  task automatic test_skip_missed();
    longint last;
    longint at;
    do_reset();
    tb_ctrl[0] = 32'h0000_0003;
    enable_axes(4'b0001);
    for (int i = 0; i < 4; i++) begin
      full_event(0, cycle + 5, 400, 10, 30, 4'b0111, 4'h0, last);
      wait_cycles(200);
    end
    if (issued_q.size() != 0) fail("skip: job issued on unsettled samples");
    if (e_skip[0] != 4 || e_missed_pulses[0] != 1) fail("skip: model counts differ from the test");
    check_status("skip");

    // faulted channel that is ignored, then one that is not
    tb_ctrl[0] = 32'h0000_8003;
    full_event(0, cycle + 5, 400, 10, 30, 4'b0111, 4'b1000, last);
    wait_quiet();
    if (issued_q.size() != 1) fail("skip: ignored channel stopped the job");
    full_event(0, cycle + 5, 400, 10, 30, 4'b1111, 4'b0010, last);
    wait_quiet();
    if (issued_q.size() != 1) fail("skip: faulted channel did not stop the job");
    check_status("skip ignore");
  endtask

  // A slot of an axis without a valid angle is a gate skip: counted in SCHED_GATE_SKIPS, outside
  // the run of missed events and without evt_skipped, so an axis waiting for its angle with
  // MISSED_LIMIT set raises no missed cause.
  task automatic test_angle_invalid();
    longint last;
    longint at;
    sid_word_t skipped;
    int pulses;
    do_reset();
    tb_ctrl[1] = 32'h0000_0003;
    enable_axes(4'b0010);
    tb_angle_valid[1] = 1'b0;
    pulses = o_skip_pulses[1];
    for (int i = 0; i < 4; i++) begin
      full_event(1, cycle + 5, 400, 10, 30, (i == 2) ? 4'b0111 : 4'hF, 4'h0, last);
      wait_cycles(200);
    end
    skipped = cfg.sched_status[1][ST_SKIPPED-ST_SCHED_FIRST];
    if (issued_q.size() != 0) fail("angle: job issued without a valid angle");
    if (o_skip_pulses[1] != pulses) fail("angle: evt_skipped pulsed for a gate skip");
    if (o_missed_pulses[1] != 0) fail("angle: missed cause raised while waiting for the angle");
    if (skipped != 32'h0000_0000) fail($sformatf("angle: SCHED_SKIPPED 0x%08h", skipped));
    if (cfg.sched_status[1][ST_GATE_SKIPS-ST_SCHED_FIRST] != 32'd4) begin
      fail($sformatf(
           "angle: SCHED_GATE_SKIPS 0x%08h", cfg.sched_status[1][ST_GATE_SKIPS-ST_SCHED_FIRST]));
    end
    check_status("angle invalid");

    // valid again: the next event is issued as the first job after an outage
    tb_angle_valid[1] = 1'b1;
    wait_cycles(3);
    if (cfg.sched_status[1][ST_STATE-ST_SCHED_FIRST][6] !== 1'b1) begin
      fail("angle: no restart request after the angle became valid");
    end
    full_event(1, cycle + 5, 400, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (issued_q.size() != 1) begin
      fail("angle: no job once the angle is valid");
    end else if (!issued_q[0].init || !issued_q[0].restart || !issued_q[0].reseed) begin
      fail("angle: first job after the angle became valid lacks init, restart or reseed");
    end
    full_event(1, cycle + 5, 400, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (issued_q.size() != 2 || issued_q[1].init || issued_q[1].restart || issued_q[1].reseed) begin
      fail("angle: second job after the angle became valid");
    end

    // low only while the slot collects its inputs: not checked, the job runs after an outage
    at = cycle + 5;
    full_event(1, at, 400, 10, 30, 4'hF, 4'h0, last);
    invalid_from[1] = at;
    invalid_to[1]   = last;
    wait_quiet();
    if (issued_q.size() != 3) begin
      fail("angle: a low angle valid before the check stopped the job");
    end else if (!issued_q[2].restart) begin
      fail("angle: job after a short loss of the angle lacks restart");
    end

    // low in the one cycle of the check: a gate skip
    at = cycle + 5;
    full_event(1, at, 400, 10, 30, 4'hF, 4'h0, last);
    invalid_from[1] = last + 1;
    invalid_to[1]   = last + 1;
    wait_quiet();
    skipped = cfg.sched_status[1][ST_SKIPPED-ST_SCHED_FIRST];
    if (issued_q.size() != 3) fail("angle: job issued with the angle invalid at the check");
    if (skipped != 32'h0000_0000) fail($sformatf("angle: SCHED_SKIPPED 0x%08h", skipped));
    if (cfg.sched_status[1][ST_GATE_SKIPS-ST_SCHED_FIRST] != 32'd5) fail("angle: fifth gate skip");
    invalid_from[1] = -1;
    invalid_to[1] = -1;

    // other axes keep running beside the invalid one
    tb_angle_valid[1] = 1'b0;
    enable_axes(4'b0011);
    full_event(0, cycle + 5, 600, 10, 30, 4'hF, 4'h0, last);
    full_event(1, cycle + 5, 500, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (count_issued(0, JOB_CONTROL) != 1 || count_issued(1, JOB_CONTROL) != 3)
      fail("angle: the valid axis did not run beside the invalid one");
    check_status("angle mixed");
    tb_angle_valid = '1;

    // STATS_CLEAR holds the gate skips at zero too
    tb_ctrl[1] = 32'h0001_0003;
    wait_cycles(3);
    if (cfg.sched_status[1][ST_GATE_SKIPS-ST_SCHED_FIRST] != '0) fail("angle: STATS_CLEAR");
  endtask

  // Gate skips neither add to nor clear the run of missed events; other skips go on counting it.
  task automatic test_gate_run();
    longint last;
    sid_word_t skipped;
    do_reset();
    tb_ctrl[0] = 32'h0000_0003;
    enable_axes(4'b0001);
    for (int i = 0; i < 2; i++) begin
      full_event(0, cycle + 5, 400, 10, 30, 4'b0111, 4'h0, last);
      wait_cycles(200);
    end
    tb_angle_valid[0] = 1'b0;
    for (int i = 0; i < 3; i++) begin
      full_event(0, cycle + 5, 400, 10, 30, (i == 1) ? 4'b0111 : 4'hF, 4'h0, last);
      wait_cycles(200);
    end
    skipped = cfg.sched_status[0][ST_SKIPPED-ST_SCHED_FIRST];
    if (skipped != 32'h0002_0002 || o_missed_pulses[0] != 0) begin
      fail($sformatf("gate run: SCHED_SKIPPED 0x%08h after gate skips", skipped));
    end
    tb_angle_valid[0] = 1'b1;
    wait_cycles(2);
    full_event(0, cycle + 5, 400, 10, 30, 4'b0111, 4'h0, last);
    wait_cycles(200);
    skipped = cfg.sched_status[0][ST_SKIPPED-ST_SCHED_FIRST];
    if (skipped != 32'h0003_0003 || o_missed_pulses[0] != 1) begin
      fail($sformatf(
           "gate run: SCHED_SKIPPED 0x%08h, %0d missed pulses at the limit",
           skipped,
           o_missed_pulses[0]
           ));
    end
    if (cfg.sched_status[0][ST_GATE_SKIPS-ST_SCHED_FIRST] != 32'd3) fail("gate run: gate skips");
    full_event(0, cycle + 5, 400, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (issued_q.size() != 1 || cfg.sched_status[0][ST_SKIPPED-ST_SCHED_FIRST][31:16] != 0) begin
      fail("gate run: the job did not end the run");
    end
    check_status("gate run");
  endtask

  // Observer fields of a sensorless axis: observe, omega_obs, the age from the window centre, the
  // on-times taken with the samples, and reseed after skipped and refilled events.
  task automatic test_observer();
    longint last;
    longint at;
    longint centre;
    sid_period_t ontime[NUM_LEGS];
    do_reset();
    tb_sensorless = 4'b0001;
    tb_event_delay[0] = 37;
    tb_event_delay[1] = 5;
    tb_omega_obs[0] = 32'sh0123_4567;
    set_mode(0, LAW_PI, 1'b0);
    enable_axes(4'b0011);

    // on-times change in the cycle after the sample event and are taken with the samples
    at = cycle + 5;
    full_event(0, at, 1500, 10, 30, 4'hF, 4'h0, last);
    full_event(1, at + 2, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_cycles(20);
    ontime = sw.ontime_obs[0];
    wait_quiet();
    if (issued_q.size() != 2 || issued_q[0].axis != 0 || issued_q[1].axis != 1) begin
      fail("observer: jobs of the first events");
    end else begin
      centre = at - 37;
      if (!issued_q[0].observe || issued_q[1].observe) fail("observer: observe follows sensorless");
      if (issued_q[0].age != int'(issued_q[0].at - centre)) begin
        fail($sformatf("observer: age %0d, expected %0d", issued_q[0].age, issued_q[0].at - centre
             ));
      end
      if (issued_q[1].age != int'(issued_q[1].at - (at + 2 - 5))) fail("observer: age of axis 1");
      if (issued_q[0].ontime != ontime) fail("observer: on-times not those of the samples");
      if (issued_q[0].reseed || !issued_q[0].restart) fail("observer: first job after enable");
    end

    // a skipped event, then a refilled one, each mark the next job for a reseed
    full_event(0, cycle + 5, 1500, 10, 30, 4'b0111, 4'h0, last);
    wait_cycles(100);
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    tb_dp_block = 1'b1;
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_cycles(60);
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_cycles(60);
    tb_dp_block = 1'b0;
    wait_quiet();
    if (issued_q.size() != 5) begin
      fail($sformatf("observer: %0d jobs", issued_q.size()));
    end else begin
      if (!issued_q[2].reseed || issued_q[3].reseed || !issued_q[4].reseed) begin
        fail("observer: reseed after a skipped and a refilled event");
      end
      if (issued_q[2].restart || issued_q[4].restart) fail("observer: reseed jobs carry restart");
    end

    // the longest event delay saturates the age
    tb_event_delay[0] = 65535;
    at = cycle + 5;
    full_event(0, at, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (issued_q[$].age != AGE_MAX) fail("observer: age not saturated");
    tb_event_delay[0] = 65510;
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (issued_q[$].age != AGE_MAX) fail("observer: age past 65535 not saturated");
    tb_event_delay[0] = 0;
    at = cycle + 5;
    full_event(0, at, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (issued_q[$].age != int'(issued_q[$].at - at)) fail("observer: age with no delay");

    // the speed is taken in the pick cycle, and a disabled sensorless bit stops observing
    tb_omega_obs[0] = -32'sd99;
    tb_sensorless   = 4'b0000;
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (issued_q[$].observe) fail("observer: observe without the sensorless bit");
    check_status("observer");
  endtask

  // In asynchronous mode the samples carry the centre of their own sample event, and a valid in
  // the cycle of a sample event belongs to the event before.
  task automatic test_observer_async();
    longint at;
    longint centre;
    do_reset();
    tb_sensorless = 4'b1000;
    tb_event_delay[3] = 12;
    set_mode(3, LAW_DEADBEAT, 1'b1);
    enable_axes(4'b1000);
    at = cycle + 5;
    schedule_pulse(STIM_SAMPLE_EVENT, 3, at);
    schedule_samples(3, at + 20, 4'hF, 4'h0);
    schedule_pulse(STIM_SAMPLE_EVENT, 3, at + 20);
    centre = at - 12;
    wait_cycles(40);
    schedule_event(3, cycle + 2, 900);
    schedule_pair(3, cycle + 20, PAIR_PARK);
    schedule_pair(3, cycle + 21, PAIR_OUT);
    wait_quiet();
    if (issued_q.size() != 1) begin
      fail($sformatf("observer async: %0d jobs", issued_q.size()));
    end else if (issued_q[0].age != int'(issued_q[0].at - centre)) begin
      fail($sformatf(
           "observer async: age %0d, expected %0d", issued_q[0].age, issued_q[0].at - centre));
    end
    check_status("observer async");
  endtask

  // Asynchronous sampling on a sensorless axis: a sample every N cycles and a timer job every T
  // cycles. Sample events start at start, each delivered DELIVERY cycles later, and timer events
  // at start + phase.
  localparam int OBS_AXIS = 2;
  localparam int OBS_N = 2000;
  localparam int DELIVERY = 40;

  task automatic async_stretch(input longint start, input int timer, input int phase,
                               input int samples, input int jobs);
    for (int i = 0; i < samples; i++) begin
      schedule_pulse(STIM_SAMPLE_EVENT, OBS_AXIS, start + longint'(i * OBS_N));
      schedule_samples(OBS_AXIS, start + longint'(i * OBS_N + DELIVERY), 4'hF, 4'h0);
    end
    for (int j = 0; j < jobs; j++) begin
      longint at;
      at = start + longint'(phase + j * timer);
      schedule_event(OBS_AXIS, at, timer);
      schedule_pair(OBS_AXIS, at + 10, PAIR_PARK);
      schedule_pair(OBS_AXIS, at + 11, PAIR_OUT);
    end
    wait_quiet();
  endtask

  function automatic int count_observing(input int first);
    int total;
    total = 0;
    for (int j = first; j < issued_q.size(); j++) begin
      if (issued_q[j].kind == JOB_CONTROL && issued_q[j].observe) total++;
    end
    return total;
  endfunction

  task automatic async_start();
    do_reset();
    tb_sensorless[OBS_AXIS]  = 1'b1;
    tb_event_delay[OBS_AXIS] = 25;
    set_mode(OBS_AXIS, LAW_PI, 1'b1);
    enable_axes(4'b0100);
  endtask

  task automatic test_obs_async();
    int samples;
    int first;
    int observing;

    // timer at N/2: two jobs per sample, every second one observing
    samples = 8;
    async_start();
    async_stretch(cycle + 5, OBS_N / 2, 500, samples, 2 * samples);
    if (issued_q.size() != 2 * samples) begin
      fail($sformatf("obs async N/2: %0d jobs, expected %0d", issued_q.size(), 2 * samples));
    end else begin
      for (int j = 0; j < issued_q.size(); j++) begin
        if (issued_q[j].observe != (j % 2 == 0)) begin
          fail($sformatf("obs async N/2: job %0d observe %0b", j, issued_q[j].observe));
        end
        if (issued_q[j].reseed) fail($sformatf("obs async N/2: job %0d re-seeds", j));
      end
      if (!issued_q[0].restart) fail("obs async N/2: the first job lacks restart");
    end
    observing = count_observing(0);
    if (observing != samples) begin
      fail($sformatf("obs async N/2: %0d entries for %0d samples", observing, samples));
    end
    check_status("obs async N/2");

    // Restart before the first delivery: the restart job finds only observed samples and runs
    // without the observer, and the next observing job re-seeds.
    tb_axis_enable = '0;
    wait_cycles(50);
    enable_axes(4'b0100);
    first = issued_q.size();
    async_stretch(cycle + 5, OBS_N, 0, 1, 2);
    if (issued_q.size() != first + 2) begin
      fail($sformatf("obs async restart: %0d jobs", issued_q.size() - first));
    end else begin
      if (!issued_q[first].restart || issued_q[first].observe) begin
        fail("obs async restart: the restart job observes without fresh samples");
      end
      if (!issued_q[first+1].observe || !issued_q[first+1].reseed || issued_q[first+1].restart)
      begin
        fail("obs async restart: the job after it does not re-seed");
      end
    end

    // restart after a delivery: the restart job observes
    tb_axis_enable = '0;
    wait_cycles(50);
    enable_axes(4'b0100);
    first = issued_q.size();
    async_stretch(cycle + 5, OBS_N, 500, 1, 1);
    if (issued_q.size() != first + 1) begin
      fail("obs async restart after a delivery: no job");
    end else if (!issued_q[first].restart || !issued_q[first].observe || issued_q[first].reseed)
    begin
      fail("obs async restart after a delivery: the job does not restart the observer");
    end
    check_status("obs async restart");

    // Timer equal to N, each job event five cycles before its delivery: every job takes the
    // samples delivered while it waits for its pairs.
    async_start();
    async_stretch(cycle + 5, OBS_N, DELIVERY - 5, samples, samples);
    if (issued_q.size() != samples) begin
      fail($sformatf("obs async N: %0d jobs", issued_q.size()));
    end
    foreach (issued_q[j]) begin
      if (!issued_q[j].observe || issued_q[j].reseed) begin
        fail($sformatf(
             "obs async N: job %0d observe %0b reseed %0b",
             j,
             issued_q[j].observe,
             issued_q[j].reseed
             ));
      end
    end
    check_status("obs async N");

    // Timer at 1.5 N: every job observes, and those after two deliveries re-seed. Jobs at
    // 500 + 3000 j see one delivery for odd j and two for even j.
    async_start();
    async_stretch(cycle + 5, 3 * OBS_N / 2, 500, 12, 8);
    if (issued_q.size() != 8) begin
      fail($sformatf("obs async 1.5 N: %0d jobs", issued_q.size()));
    end
    foreach (issued_q[j]) begin
      logic expected;
      expected = (j != 0) && (j % 2 == 0);
      if (!issued_q[j].observe || (issued_q[j].reseed != expected)) begin
        fail($sformatf(
             "obs async 1.5 N: job %0d observe %0b reseed %0b",
             j,
             issued_q[j].observe,
             issued_q[j].reseed
             ));
      end
    end
    if (e_skip[OBS_AXIS] != 0 || e_refill[OBS_AXIS] != 0 || e_gate_skip[OBS_AXIS] != 0) begin
      fail("obs async 1.5 N: a skip or refill hides the lost samples");
    end
    check_status("obs async 1.5 N");

    // Synchronous mode: every job observes, and a delivery outside any slot does not re-seed.
    async_start();
    set_mode(OBS_AXIS, LAW_PI, 1'b0);
    for (int i = 0; i < 6; i++) begin
      longint last;
      if (i == 3) begin
        schedule_samples(OBS_AXIS, cycle + 3, 4'hF, 4'h0);
        wait_cycles(10);
      end
      full_event(OBS_AXIS, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
      wait_quiet();
    end
    if (issued_q.size() != 6) fail($sformatf("obs sync: %0d jobs", issued_q.size()));
    foreach (issued_q[j]) begin
      if (!issued_q[j].observe || issued_q[j].reseed) begin
        fail($sformatf(
             "obs sync: job %0d observe %0b reseed %0b", j, issued_q[j].observe, issued_q[j].reseed
             ));
      end
    end
    check_status("obs sync");
  endtask

  task automatic test_apply_job();
    longint last;
    int preps;
    logic bank;
    do_reset();
    tb_ctrl[0] = 32'h0000_0F00;
    enable_axes(4'b0001);
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    bank = cfg.coef_active[0];
    commit(0, LAW_PI);
    wait_quiet();
    preps = count_issued(0, JOB_PREPARE);
    if (preps != PREP_CHUNKS) begin
      fail($sformatf("apply: %0d preparation chunks, expected %0d", preps, PREP_CHUNKS));
    end
    for (int i = 0; i < PREP_CHUNKS && i + 1 < issued_q.size(); i++) begin
      if (issued_q[i+1].kind != JOB_PREPARE || issued_q[i+1].chunk != i ||
          issued_q[i+1].prep_active || issued_q[i+1].bank == bank) begin
        fail($sformatf("apply: chunk %0d out of order or on the active bank", i));
      end
    end
    if (cfg.commit_pending[0] !== 1'b1) fail("apply: commit applied before the job");
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (cfg.commit_pending[0] !== 1'b0) fail("apply: commit still pending");
    if (cfg.coef_active[0] === bank) fail("apply: bank did not flip");
    if (issued_q.size() != PREP_CHUNKS + 2) begin
      fail($sformatf("apply: %0d jobs issued", issued_q.size()));
    end else begin
      issued_t first;
      first = issued_q[PREP_CHUNKS+1];
      if (first.at != apply_cycle[0] + 3) begin
        fail($sformatf("apply: job in cycle %0d, apply in %0d", first.at, apply_cycle[0]));
      end
      if (first.law != LAW_PI || !first.init || first.restart) begin
        fail("apply: first job under the new set lacks PI law or init, or has restart");
      end
      if (first.bank == bank) fail("apply: first job under the new set reads the old bank");
      if (!issued_q[0].init || !issued_q[0].restart) fail("apply: first job after enable");
    end
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (issued_q.size() != PREP_CHUNKS + 3 || issued_q[PREP_CHUNKS+2].init) begin
      fail("apply: second PI job carries init");
    end
    check_status("apply");
  endtask

  task automatic test_apply_free();
    longint start;
    do_reset();
    enable_axes(4'b0010);
    start = cycle;
    commit(0, LAW_PI);
    wait_quiet();
    if (cfg.commit_pending[0] !== 1'b0 || e_apply_free[0] != 1) fail("apply free: disabled axis");
    tb_tripped[1] = 1'b1;
    commit(1, LAW_PI);
    wait_quiet();
    if (cfg.commit_pending[1] !== 1'b0 || e_apply_free[1] != 1) fail("apply free: tripped axis");
    tb_tripped[1] = 1'b0;
    check_status("apply free");
  endtask

  task automatic test_init_hold();
    longint last;
    do_reset();
    set_mode(2, LAW_PI, 1'b0);
    enable_axes(4'b0100);
    tb_override[2] = 1'b1;
    for (int i = 0; i < 2; i++) begin
      full_event(2, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
      wait_quiet();
    end
    tb_override[2] = 1'b0;
    schedule_pulse(STIM_RELEASE, 2, cycle + 1);
    wait_cycles(3);
    for (int i = 0; i < 2; i++) begin
      full_event(2, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
      wait_quiet();
    end
    if (issued_q.size() != 4) begin
      fail($sformatf("init: %0d jobs", issued_q.size()));
    end else begin
      if (!issued_q[0].hold || issued_q[0].init || !issued_q[1].hold || issued_q[0].restart) begin
        fail("init: hold jobs");
      end
      if (issued_q[2].hold || !issued_q[2].init || !issued_q[2].restart) begin
        fail("init: first job after release");
      end
      if (issued_q[3].init || issued_q[3].restart) fail("init: second job after release");
    end
    check_status("init");
  endtask

  task automatic test_reset_mid_job();
    longint last;
    do_reset();
    enable_axes(4'b0001);
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_cycles(60);
    if (!job.busy) fail("reset: job not running");
    rst_n = 1'b0;
    stim_q.delete();
    wait_cycles(3);
    rst_n = 1'b1;
    issued_q.delete();
    for (int n = 0; n < NUM_AXES; n++) tb_tag_next[n] = '0;
    if (job.issue || (cfg.apply != '0)) fail("reset: outputs not idle");
    wait_cycles(1);
    if (cfg.coef_valid != '0) fail("reset: coefficients valid after reset");
    if (cfg.sched_status[0][ST_JOBS-ST_SCHED_FIRST] != 0) fail("reset: counters kept");

    // an event while the coefficients are prepared again is skipped
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_cycles(60);
    if (e_skip[0] != 1 || issued_q.size() == 0 || issued_q[0].kind != JOB_PREPARE) begin
      fail("reset: event during the re-preparation not skipped");
    end
    commit(2, LAW_PI);
    wait_quiet();
    if (cfg.coef_valid !== '1) fail("reset: coefficients not valid after the re-preparation");

    // every active set once with prep_active, lowest axis first, then the commit of axis 2
    if (issued_q.size() != (NUM_AXES + 1) * PREP_CHUNKS) begin
      fail($sformatf("reset: %0d chunks", issued_q.size()));
    end else begin
      for (int i = 0; i < (NUM_AXES + 1) * PREP_CHUNKS; i++) begin
        int   axis;
        logic active;
        axis   = (i < NUM_AXES * PREP_CHUNKS) ? i / PREP_CHUNKS : 2;
        active = i < NUM_AXES * PREP_CHUNKS;
        if (issued_q[i].kind != JOB_PREPARE || issued_q[i].axis != axis ||
            issued_q[i].chunk != i % PREP_CHUNKS || issued_q[i].prep_active != active ||
            issued_q[i].bank != active) begin
          fail($sformatf(
               "reset: chunk %0d is axis %0d chunk %0d active %0b bank %0b",
               i,
               issued_q[i].axis,
               issued_q[i].chunk,
               issued_q[i].prep_active,
               issued_q[i].bank
               ));
        end
      end
    end
    if (e_reprep[0] != 1 || e_apply_free[2] != 1) fail("reset: re-preparation or apply missing");
    if (cfg.coef_active !== 4'b1011) fail("reset: banks after re-preparation and apply");
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (issued_q.size() != (NUM_AXES + 1) * PREP_CHUNKS + 1 ||
        issued_q[$].kind != JOB_CONTROL || issued_q[$].bank != 1'b1) begin
      fail("reset: job after reset");
    end
    check_status("reset");
  endtask

  task automatic test_park();
    longint last;
    do_reset();
    enable_axes(4'b0001);
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    tb_park_stop = 1'b1;
    full_event(0, cycle + 5, 3000, 10, 30, 4'hF, 4'h0, last);
    wait_cycles(80);
    if (issued_q.size() != 1 || pm.dp_request) fail("park: job or request during park stop");
    tb_parked = 1'b1;
    wait_cycles(5);
    tb_parked = 1'b0;
    tb_park_stop = 1'b0;
    wait_cycles(5);
    full_event(0, cycle + 5, 1500, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (issued_q.size() != 2 || !issued_q[1].init || !issued_q[1].restart) begin
      fail("park: first job after park");
    end
    check_status("park");
  endtask

  task automatic test_async();
    longint last;
    do_reset();
    set_mode(3, LAW_DEADBEAT, 1'b1);
    enable_axes(4'b1000);
    schedule_samples(3, cycle + 3, 4'hF, 4'h0);
    wait_cycles(10);
    for (int i = 0; i < 3; i++) begin
      schedule_event(3, cycle + 2, 900);
      schedule_pair(3, cycle + 20, PAIR_PARK);
      schedule_pair(3, cycle + 21, PAIR_OUT);
      schedule_samples(3, cycle + 15, 4'hF, 4'h0);
      wait_quiet();
    end
    if (issued_q.size() != 3) fail($sformatf("async: %0d jobs", issued_q.size()));
    check_status("async");
  endtask

  // A pair of a replaced event that arrives after the refill must not complete the new slot.
  task automatic test_stale_pair();
    longint at;
    do_reset();
    enable_axes(4'b0100);
    at = cycle + 5;
    schedule_event(2, at, 1500);
    schedule_samples(2, at + 8, 4'hF, 4'h0);
    schedule_pair_value(2, at + 10, PAIR_PARK, 1'b0, 32'sh1111_0000, 32'sh2222_0000);
    schedule_event(2, at + 20, 1500);
    schedule_samples(2, at + 24, 4'hF, 4'h0);
    // the output pair of the first event, then both pairs of the second
    schedule_pair_value(2, at + 26, PAIR_OUT, 1'b1, 32'sh3333_0000, 32'sh4444_0000);
    schedule_pair_value(2, at + 27, PAIR_PARK, 1'b1, 32'sh5555_0000, 32'sh6666_0000);
    wait_cycles(40);
    if (issued_q.size() != 0) fail("stale: slot completed by pairs of the replaced event");
    if (cfg.sched_status[2][ST_STATE-ST_SCHED_FIRST][3:2] != 2'b00) begin
      fail("stale: pair of the replaced event counted");
    end
    schedule_pair_value(2, cycle + 2, PAIR_PARK, 1'b0, 32'sh0777_0000, 32'sh0888_0000);
    schedule_pair_value(2, cycle + 3, PAIR_OUT, 1'b0, 32'sh0999_0000, 32'sh0AAA_0000);
    wait_cycles(8);
    if (issued_q.size() != 1) begin
      fail($sformatf("stale: %0d jobs", issued_q.size()));
    end
    if (job.sin_park !== 32'sh0777_0000 || job.cos_park !== 32'sh0888_0000 ||
        job.sin_out !== 32'sh0999_0000 || job.cos_out !== 32'sh0AAA_0000) begin
      fail("stale: job angles are not those of its event");
    end
    wait_quiet();
    if (e_refill[2] != 1 || e_stale[2] != 2) fail("stale: refill or stale pairs not seen");
    check_status("stale");
  endtask

  // The deadline is judged at the compare write, not at done.
  task automatic test_deadline_write();
    longint last;
    longint at;
    longint done_at;
    do_reset();
    set_mode(1, LAW_PI, 1'b0);
    enable_axes(4'b0010);
    dp_len_control = 100;

    // done before the deadline, compares after it
    dp_write_delay = 40;
    at = cycle + 5;
    full_event(1, at, 170, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    done_at = issued_q[0].at + longint'(dp_len_control);
    if (done_at >= at + 170) fail("deadline: the test's job does not finish before its deadline");
    if (e_late[1] != 1) fail("deadline: late compare write not flagged by the model");
    if (int'(cfg.sched_status[1][ST_OVERRUN-ST_SCHED_FIRST][31:16]) != 1) begin
      fail("deadline: late compare write not counted");
    end

    // the same job with its compares written in time
    dp_write_delay = 6;
    at = cycle + 5;
    full_event(1, at, 170, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (e_late[1] != 1) fail("deadline: a job in time was flagged");

    // hysteresis: the reference write is the point
    set_mode(1, LAW_HYST_VAR, 1'b0);
    dp_write_delay = 40;
    at = cycle + 5;
    full_event(1, at, 170, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (e_late[1] != 1) fail("deadline: hysteresis job judged at the compare write");
    at = cycle + 5;
    full_event(1, at, 120, 10, 30, 4'hF, 4'h0, last);
    wait_quiet();
    if (e_late[1] != 2) fail("deadline: late hysteresis reference not flagged");
    check_status("deadline");
  endtask

  task automatic test_random(input int events_per_axis);
    do_reset();
    tb_ctrl[0] = 32'h0000_0005;
    tb_ctrl[1] = 32'h0000_0104;
    tb_ctrl[2] = 32'h0000_0008;
    tb_ctrl[3] = 32'h0000_0006;
    set_mode(1, LAW_PI, 1'b1);
    tb_sensorless = 4'b0110;
    for (int n = 0; n < NUM_AXES; n++) tb_event_delay[n] = $urandom_range(300);
    enable_axes(4'b1111);
    invalid_cycling = 1'b1;
    for (int step = 0; step < events_per_axis * NUM_AXES; step++) begin
      int axis;
      longint at;
      longint last;
      int gap;
      logic [3:0] settled;
      axis = $urandom_range(NUM_AXES - 1);
      at = cycle + longint'($urandom_range(6, 1));
      settled = ($urandom_range(9) == 0) ? 4'b1011 : 4'b1111;
      dp_len_control = $urandom_range(140, 20);
      dp_write_delay = $urandom_range(40, 2);
      if ($urandom_range(30) == 0) commit(axis, sid_law_e'($urandom_range(3)));
      if ($urandom_range(50) == 0) tb_sensorless[axis] = !tb_sensorless[axis];
      tb_omega_obs[axis] = $urandom;
      // the asynchronous axis has its own sample events
      if (axis == 1) schedule_pulse(STIM_SAMPLE_EVENT, axis, at + longint'($urandom_range(20)));
      unmarked_percent = (step % 200 < 100) ? 0 : 30;
      full_event(axis, at, $urandom_range(600, 100), $urandom_range(25, 3), $urandom_range(60, 2),
                 settled, 4'h0, last);
      if ($urandom_range(8) == 0) begin
        schedule_pair(axis, at + longint'($urandom_range(30, 1)), sid_pair_e'($urandom_range(1)),
                      1'b1);
      end
      gap = $urandom_range(160, 1);
      wait_cycles(gap);
    end
    wait_quiet();
    invalid_cycling = 1'b0;
    check_status("random");
    begin
      int jobs;
      int refills;
      int lates;
      int skips;
      int missed;
      int applies;
      int preps;
      jobs = 0;
      refills = 0;
      lates = 0;
      skips = 0;
      missed = 0;
      applies = 0;
      preps = 0;
      for (int n = 0; n < NUM_AXES; n++) begin
        jobs += e_jobs[n];
        refills += e_refill[n];
        lates += e_late[n];
        skips += e_skip[n];
        missed += e_missed_pulses[n];
        applies += e_apply_job[n] + e_apply_free[n];
        preps += e_preps[n];
      end
      $display(
          "random: %0d jobs, %0d refills, %0d late, %0d skipped, %0d missed, %0d applies, %0d preparations",
          jobs, refills, lates, skips, missed, applies, preps);
      $display("random: %0d jobs issued before the previous write, %0d followings ended by a third",
               track_second, track_dropped);
      $display("random: %0d jobs observed, %0d reseeded, %0d gate skips of axis 2", cov_observe,
               cov_reseed, e_gate_skip[2]);
      if (refills == 0 || lates == 0 || skips == 0 || missed == 0 || applies == 0 || preps == 0 ||
          track_second == 0 || cov_observe == 0 || cov_reseed == 0 || e_gate_skip[2] == 0) begin
        fail("random: a case was not reached");
      end
    end
  endtask

  task automatic run_default();
    test_single();
    test_coincident();
    test_overrun_refill();
    test_overrun_late();
    test_overrun_coincident();
    test_skip_missed();
    test_angle_invalid();
    test_gate_run();
    test_observer();
    test_observer_async();
    test_apply_job();
    test_apply_free();
    test_init_hold();
    test_reset_mid_job();
    test_park();
    test_async();
    test_stale_pair();
    test_deadline_write();
    test_random(400);
    test_wrap();
  endtask

  initial begin
    int seed;
    string name;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    cov_reseed = 0;
    cov_observe = 0;
    cov_age_saturated = 0;
    sample_event_prev = '0;
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.cfg[n] = '0;
      m_ontime_known[n] = 1'b0;
      for (int k = 0; k < NUM_LEGS; k++) sw.ontime_obs[n][k] = '0;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    if (!$value$plusargs("test=%s", name)) name = "";
    if (name == "obs_async") begin
      test_obs_async();
    end else if (name == "") begin
      run_default();
    end else begin
      fail($sformatf("unknown test %s", name));
    end

    if (errors == 0) begin
      $display("TEST PASSED tb_sched");
    end else begin
      $display("TEST FAILED tb_sched (%0d errors)", errors);
      $error("tb_sched failed");
    end
    $finish;
  end

  initial begin
    wait (cycle >= WATCHDOG_CYCLES);
    $display("TEST FAILED tb_sched (watchdog at cycle %0d)", cycle);
    $error("watchdog");
    $finish;
  end

endmodule
