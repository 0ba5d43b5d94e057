module tb_rdc;
  timeunit 1ns; timeprecision 1ps;
  import sid_pkg::*;
  import sid_res_model_pkg::*;

  localparam int VALID_DELAY = 7;
  localparam int LONE_LIMIT = 44;
  localparam int FOUR_LIMIT = 196;
  localparam int JOB_CYCLES = 31;
  localparam int SERVE_DELAY = JOB_CYCLES + 1;
  localparam int SKIP_DELAY = 2;
  localparam int QUEUE_LIMIT = RDC_QUEUE_DEPTH * JOB_CYCLES + JOB_CYCLES + 1;
  localparam int STATUS_DELAY = 1;
  localparam int IDLE_CYCLES = 60;
  localparam int MAX_ERRORS = 60;
  localparam int MARK_SLACK = 4;
  localparam longint DATA_LIMIT = (longint'(1) << 24) - 2;
  localparam longint WATCHDOG_DEFAULT = 4_000_000;

  typedef struct {
    int r;
    longint peak;
    longint stamp;
    longint mark;
    bit negative;
    int osr;
    bit resolved;
    bit optional;
  } mark_entry_t;

  typedef struct {
    int r;
    longint cycle;
    res_sample_t sample;
  } bank_entry_t;

  // r is the source: resolvers 0 to 7, observer slot s at NUM_RES + s
  typedef struct {
    int r;
    longint arrival;
    res_sample_t sample;
    bit optional;
    bit lone;
    int burst;
    int rank;
    int res_burst;
    bit started;
    longint start;
    longint drop;
    bit replaced;
    bit obs_ahead;
    bit quiet;
    res_cfg_t words;
  } queue_entry_t;

  typedef struct {
    longint cycle;
    int slot;
    sid_wide_t e_alpha;
    sid_wide_t e_beta;
    int age;
  } obs_entry_t;

  typedef struct {
    int r;
    longint from;
    longint to;
    bit [RES_FAULT_W-1:0] bits;
    bit seen;
    bit required;
  } evt_entry_t;

  typedef struct {
    bit pending;
    longint due;
    sid_angle_t angle;
    sid_omega_t speed;
    res_result_t result;
    res_cfg_t cfg;
  } status_entry_t;

  logic clk;
  logic clk_res;
  logic rst_n;
  logic exc;
  logic exc_en;

  sid_cfg_if cfg ();
  sid_pm_if pm ();
  sid_res_if res ();
  sid_obs_if obs ();

  // the resolver domain clock, gated by en_res as in the block
  sid_clock_gate u_gate_res (
      .clk_i(clk),
      .en_i(pm.en_res),
      .test_en_i(1'b0),
      .clk_o(clk_res)
  );

  sid_rdc u_dut (
      .clk_i(clk_res),
      .rst_ni(rst_n),
      .res_exc_o(exc),
      .res_exc_en_o(exc_en),
      .cfg(cfg.rdc),
      .pm(pm.rdc),
      .res(res.rdc),
      .obs(obs.rdc)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = !clk;
  end

  // resolver cover points of the test plan; the unit bench has no protection
  sid_word_t prot_status_none[NUM_AXES][ST_PROT_WORDS];

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      for (int w = 0; w < ST_PROT_WORDS; w++) prot_status_none[n][w] = '0;
    end
  end

  sid_cover_resolver u_cover_resolver (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axis_enable_i(cfg.axis_enable),
      .lend_i(cfg.lend),
      .res_source_i(cfg.res_source),
      .res_select_i(cfg.res_select),
      .res_on_i(cfg.res_on),
      .res_apply_i(cfg.res_apply),
      .res_state_i(cfg.res_state),
      .evt_res_fault_i(cfg.evt_res_fault),
      .valid_i(res.valid),
      .settled_i(res.settled),
      .update_valid_i(res.update_valid && !res.update_obs),
      .update_res_i(res.update_res),
      .update_angle_i(res.update_angle),
      .update_speed_i(res.update_speed),
      .angle_valid_i(res.angle_valid),
      .fault_i(res.fault),
      .res_exc_en_i(exc_en),
      .prot_status_i(prot_status_none),
      .parked_i(pm.parked),
      .en_filter_i(pm.en_filter)
  );

  longint cycle;
  int errors;
  string test_name;
  longint watchdog_limit;
  int max_errors;
  event monitor_done;

  function automatic void fail(input string text);
    errors++;
    if (errors <= max_errors) $error("cycle %0d: %s", cycle, text);
  endfunction

  // host and bank controls, applied on the falling edge
  logic tb_rst_n;
  logic [NUM_RES-1:0] tb_on;
  int tb_div;
  logic [RES_PERIOD_W-1:0] tb_period;
  logic [RES_PERIOD_W-1:0] tb_period_shadow;
  sid_word_t tb_set[NUM_RES];
  sid_word_t tb_set_shadow[NUM_RES];
  logic [RES_AMPL_W-1:0] tb_ampl;
  logic tb_pending;
  sid_word_t tb_cfg[NUM_RES][RES_CFG_WORDS];
  logic [NUM_RES-1:0] tb_channel_fault;
  logic [NUM_OBS-1:0] tb_run;
  sid_word_t tb_obs_cfg[NUM_OBS][RES_CFG_WORDS];

  // Power manager stand-in: en_res is high unless gated, then it follows the block's enable
  // register. The park states follow GLB_CTRL.PARK as in the block, the entry waiting for res_work.
  typedef enum {
    PARK_RUN,
    PARK_STOP,
    PARK_PARKED,
    PARK_WAKE
  } park_state_e;

  logic tb_gated;
  logic tb_park_request;
  logic [NUM_OBS-1:0] tb_sensorless;
  logic [NUM_AXES-1:0] tb_axis_enable;
  logic en_res_q;
  park_state_e park_state;
  int park_guard;
  longint parked_from;
  logic [3:0] res_on_history;

  // observer entries waiting for their cycle
  obs_entry_t obs_plan[$];

  // bank divider
  int bank_k;
  int bank_d;
  logic drive_rst_prev;

  // bank decimations waiting for their valid cycle
  bank_entry_t bank_queue[$];

  function automatic int clamp_div(input int value);
    if (value < DIV_MIN) return DIV_MIN;
    if (value > DIV_MAX) return DIV_MAX;
    return value;
  endfunction

  task automatic drive();
    drive_rst_prev = rst_n;
    rst_n = tb_rst_n;
    cfg.res_on = tb_on;
    cfg.res_period = tb_period;
    cfg.res_period_shadow = tb_period_shadow;
    cfg.res_ampl = tb_ampl;
    cfg.res_commit_pending = tb_pending;
    for (int r = 0; r < NUM_RES; r++) begin
      cfg.res_set[r] = tb_set[r];
      cfg.res_set_shadow[r] = tb_set_shadow[r];
      for (int w = 0; w < RES_CFG_WORDS; w++) cfg.res_cfg[r][w] = tb_cfg[r][w];
    end
    for (int s = 0; s < NUM_OBS; s++) begin
      for (int w = 0; w < RES_CFG_WORDS; w++) cfg.obs_cfg[s][w] = tb_obs_cfg[s][w];
    end
    res.obs_run = tb_run;
    pm.en_res = (tb_gated !== 1'b1) || en_res_q || (tb_rst_n !== 1'b1);
    pm.park_stop = park_state != PARK_RUN;
    pm.parked = (park_state == PARK_PARKED) || (park_state == PARK_WAKE);
    cfg.sensorless = tb_sensorless;
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.lend[n] = (tb_on[PAIRS_PER_AXIS*n+:PAIRS_PER_AXIS] != '0);
      cfg.res_source[n] = 1'b0;
      cfg.res_select[n] = '0;
      cfg.axis_enable[n] = tb_axis_enable[n];
      pm.en_filter[n] = cfg.lend[n];
    end

    if (drive_rst_prev !== 1'b1 || bank_k == bank_d - 1) begin
      bank_k = 0;
      bank_d = clamp_div(tb_div);
    end else begin
      bank_k++;
    end
    res.tick = (bank_k == 0);
    res.div = DIV_W'(bank_d);

    obs.valid = 1'b0;
    obs.axis = '0;
    obs.e_alpha = '0;
    obs.e_beta = '0;
    obs.age = '0;
    for (int i = obs_plan.size() - 1; i >= 0; i--) begin
      if (obs_plan[i].cycle < cycle) begin
        obs_plan.delete(i);
      end else if (obs_plan[i].cycle == cycle) begin
        obs.valid = 1'b1;
        obs.axis = AXIS_W'(obs_plan[i].slot);
        obs.e_alpha = obs_plan[i].e_alpha;
        obs.e_beta = obs_plan[i].e_beta;
        obs.age = OBS_AGE_W'(obs_plan[i].age);
      end
    end

    res.valid = '0;
    res.channel_fault = tb_channel_fault;
    foreach (bank_queue[i]) begin
      if (bank_queue[i].cycle == cycle) begin
        automatic int r = bank_queue[i].r;
        res.valid[r] = 1'b1;
        res.data_sin[r] = SAMPLE_W'(bank_queue[i].sample.data_sin);
        res.data_cos[r] = SAMPLE_W'(bank_queue[i].sample.data_cos);
        res.settled[r] = bank_queue[i].sample.settled;
        res.rail[r] = bank_queue[i].sample.rail;
      end
    end
  endtask

  always @(negedge clk) drive();

  // sample sources of the resolvers
  real src_angle[NUM_RES];
  real src_speed[NUM_RES];
  real src_ampl[NUM_RES];
  longint src_dc_sin[NUM_RES];
  longint src_dc_cos[NUM_RES];
  bit src_settled[NUM_RES];
  bit [1:0] src_rail[NUM_RES];
  bit src_random[NUM_RES];

  function automatic real urand();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic longint clamp_data(input longint value);
    if (value > DATA_LIMIT) return DATA_LIMIT;
    if (value < -DATA_LIMIT) return -DATA_LIMIT;
    return value;
  endfunction

  // random walk of angle, speed, amplitude and gains for the random test
  function automatic void random_source(input int r, input longint stamp);
    int pick;
    pick = $urandom_range(99);
    if (pick < 8) begin
      src_angle[r] = urand() - src_speed[r] * real'(stamp);
    end else if (pick < 20) begin
      src_angle[r] += (urand() - 0.5) * 0.02;
    end else if (pick < 30) begin
      src_speed[r] = (urand() - 0.5) * 2.0 ** (-real'($urandom_range(24, 9)));
      src_angle[r] = urand() - src_speed[r] * real'(stamp);
    end
    if ($urandom_range(9) == 0) src_ampl[r] = 5000.0 + urand() * 8.0e6;
    src_settled[r] = ($urandom_range(9) != 0);
    if ($urandom_range(7) == 0) begin
      tb_cfg[r][RES_CFG_KP] = {11'd0, 5'($urandom_range(8)), 16'($urandom)};
      tb_cfg[r][RES_CFG_KI] = {11'd0, 5'($urandom_range(16, 4)), 16'($urandom)};
    end
  endfunction

  function automatic res_sample_t make_sample(input int r, input longint stamp, input bit negative);
    res_sample_t sample;
    real angle;
    real sign;
    if (src_random[r]) random_source(r, stamp);
    angle = src_angle[r] + src_speed[r] * real'(stamp);
    angle = angle - $floor(angle);
    sign = negative ? -1.0 : 1.0;
    sample.data_sin =
        clamp_data(longint'(sign * src_ampl[r] * $sin(2.0 * RES_PI * angle)) + src_dc_sin[r]);
    sample.data_cos =
        clamp_data(longint'(sign * src_ampl[r] * $cos(2.0 * RES_PI * angle)) + src_dc_cos[r]);
    sample.negative = negative;
    sample.settled = src_settled[r];
    sample.rail = src_rail[r];
    sample.stamp = stamp;
    return sample;
  endfunction

  // observer sources: e = M (cos, sin) of the slot's angle, M in units of 2^-19 per unit
  real obs_angle[NUM_OBS];
  real obs_speed[NUM_OBS];
  real obs_mag  [NUM_OBS];

  function automatic sid_wide_t wide_of(input real value);
    if (value >= 2147483647.0) return 32'sh7FFF_FFFF;
    if (value <= -2147483648.0) return 32'sh8000_0000;
    return sid_wide_t'(longint'(value));
  endfunction

  // an entry of slot s in cycle at, made for its stamp at - age
  function automatic void plan_obs(input int s, input longint at, input int age);
    obs_entry_t entry;
    real angle;
    angle = obs_angle[s] + obs_speed[s] * real'(at - longint'(age));
    angle = angle - $floor(angle);
    entry.cycle = at;
    entry.slot = s;
    entry.age = age;
    entry.e_alpha = wide_of(obs_mag[s] * 128.0 * $cos(2.0 * RES_PI * angle));
    entry.e_beta = wide_of(obs_mag[s] * 128.0 * $sin(2.0 * RES_PI * angle));
    obs_plan.push_back(entry);
  endfunction

  function automatic void plan_obs_raw(input int s, input longint at, input sid_wide_t e_alpha,
                                       input sid_wide_t e_beta, input int age);
    obs_entry_t entry;
    entry.cycle = at;
    entry.slot = s;
    entry.age = age;
    entry.e_alpha = e_alpha;
    entry.e_beta = e_beta;
    obs_plan.push_back(entry);
  endfunction

  // monitor state
  logic prev_rst_n;
  logic prev2_rst_n;
  logic prev3_rst_n;
  logic [NUM_RES-1:0] prev_on;
  logic [NUM_RES-1:0] prev_chan;
  logic [NUM_RES-1:0] prev_av;
  logic [NUM_RES-1:0] prev_fault;
  bit prev_running;
  bit prev2_running;
  bit prev_phase_running;
  bit verbose;
  longint trace_from;
  longint trace_to;
  bit started;
  bit prev_apply;
  logic prev_exc;
  logic prev_tick;
  longint exc_x;

  mark_entry_t marks[$];
  queue_entry_t queue[$];
  evt_entry_t evts[$];

  res_state_t st[NUM_SRC];
  status_entry_t status_due[NUM_SRC];
  bit status_zero[NUM_SRC];
  bit latch_before[NUM_SRC];
  bit latch_after[NUM_SRC];
  longint latch_from[NUM_SRC];
  bit valid_expected[NUM_SRC];
  bit valid_event_expected[NUM_SRC];
  sid_word_t dc_word[NUM_SRC];
  longint chan_change[NUM_SRC];
  longint skip_due[NUM_SRC];
  longint on_change[NUM_SRC];
  longint loose_until[NUM_SRC];
  longint resync_at[NUM_SRC];
  bit [RES_FAULT_W-1:0] loose_seen[NUM_SRC];
  longint last_activity;
  bit dc_hold[NUM_RES];
  bit loose_dc_checked[NUM_RES];

  // service model: the cycle from which the engine can start a job
  longint engine_free;
  longint last_peak;
  logic [NUM_OBS-1:0] prev_run;
  logic [NUM_OBS-1:0] prev_obs_valid;
  logic prev_res_work;
  logic prev_res_busy;
  logic prev_en_res;
  bit work_expected;
  bit [RES_FAULT_W-1:0] obs_bits_seen[NUM_OBS];
  longint obs_replaced;
  longint obs_dropped;
  longint obs_updates;
  longint obs_entries;
  int obs_lone_max;
  int obs_lone_count;
  int obs_five_max;
  int obs_five_count;
  int full_queue_count;
  sid_word_t emf_word[NUM_OBS];

  // figures and counters
  longint upd_count[NUM_SRC];
  longint total_updates;
  longint last_update_cycle[NUM_SRC];
  longint last_age[NUM_SRC];
  bit last_init[NUM_SRC];
  longint last_dt[NUM_SRC];
  bit last_negative[NUM_SRC];
  int last_latency[NUM_SRC];
  longint chan_meets;
  bit [RES_FAULT_W-1:0] model_bits_seen[NUM_SRC];
  longint fault_events[NUM_SRC];
  longint valid_events[NUM_SRC];
  longint valid_at_update[NUM_SRC];
  longint mark_count[NUM_RES];
  longint apply_count;
  longint stamp_skips;
  longint dc_saturated;
  longint busy_until;
  longint uncertain_count;
  longint compared;
  real psi_err_max;
  real theta_err_max;
  real omega_err_max;
  real mag_err_max;
  int lone_latency_max;
  int lone_count;
  int four_latency_max;
  int four_count;
  int latency_max;
  longint level_cycles[NUM_SRC];
  bit exc_check;
  longint exc_periods;
  real exc_ampl_err_max;
  real exc_delay_min;
  real exc_delay_max;
  real corr_sin;
  real corr_cos;
  longint corr_count;
  longint corr_start;
  logic [RES_AMPL_W-1:0] corr_ampl;

  function automatic longint floor_div2(input longint value);
    return value >>> 1;
  endfunction

  function automatic void model_reset_resolver(input int r);
    res_turn_on(st[r]);
    latch_before[r] = 1'b0;
    latch_after[r] = 1'b0;
    latch_from[r] = 0;
    status_due[r].pending = 1'b0;
    if (r < NUM_RES) dc_hold[r] = 1'b0;
  endfunction

  // expected marks of a peak, one per resolver that is on in the peak's cycle
  function automatic void add_peak(input bit negative);
    mark_entry_t entry;
    last_peak = cycle;
    for (int r = 0; r < NUM_RES; r++) begin
      if (!cfg.res_on[r]) continue;
      entry.r = r;
      entry.peak = cycle;
      entry.stamp = cycle + longint'(cfg.res_set[r][RES_SET_DELAY_LSB+:RES_DELAY_W]);
      entry.mark = 0;
      entry.negative = negative;
      entry.osr = int'(cfg.res_set[r][RES_SET_OSR_LSB+:OSR_W]);
      entry.resolved = 1'b0;
      entry.optional = 1'b0;
      marks.push_back(entry);
    end
  endfunction

  // bank: decimation at the first tick at or after the mark, valid seven cycles later
  function automatic void bank_answer(input mark_entry_t entry);
    bank_entry_t decimation;
    longint tick_cycle;
    tick_cycle = (bank_k == 0) ? cycle : cycle + longint'(bank_d - bank_k);
    decimation.r = entry.r;
    decimation.cycle = tick_cycle + VALID_DELAY;
    foreach (bank_queue[i]) begin
      if (bank_queue[i].r == entry.r && bank_queue[i].cycle == decimation.cycle) begin
        $display("cycle %0d: note: resolver %0d has two marks before one tick", cycle, entry.r);
        return;
      end
    end
    decimation.sample = make_sample(entry.r, entry.stamp, entry.negative);
    bank_queue.push_back(decimation);
  endfunction

  task automatic check_marks();
    longint div_now;
    div_now = longint'(res.div);
    for (int i = marks.size() - 1; i >= 0; i--) begin
      if (!marks[i].resolved && marks[i].stamp == cycle) begin
        automatic int due = -1;
        foreach (marks[j]) begin
          if (j != i && marks[j].r == marks[i].r && marks[j].resolved && marks[j].mark > cycle)
            due = j;
        end

        // a stamp before a due mark of its resolver takes no mark of its own; a mark in the
        // stamp's own cycle is no longer due, as in the steady state with 3 x OSR x DIV = PERIOD
        if (due >= 0 && !marks[due].optional) begin
          if (verbose) begin
            $display("cycle %0d: stamp of resolver %0d skipped, mark of cycle %0d still due",
                     cycle, marks[i].r, marks[due].mark);
          end
          if (!marks[i].optional) stamp_skips++;
          marks.delete(i);
          continue;
        end
        if (due >= 0) marks[i].optional = 1'b1;
        marks[i].mark = cycle + (3 * longint'(marks[i].osr) * div_now) / 2;
        marks[i].resolved = 1'b1;
      end
    end

    for (int r = 0; r < NUM_RES; r++) begin
      if (res.mark[r] === 1'b1) begin
        automatic int found = -1;
        mark_count[r]++;
        foreach (marks[i]) begin
          if (found < 0 && marks[i].r == r && marks[i].resolved && marks[i].mark == cycle)
            found = i;
        end
        if (!cfg.res_on[r]) begin
          fail($sformatf("mark of resolver %0d, which is off", r));
        end
        if (found < 0) begin
          automatic longint nearest = -1;
          foreach (marks[i]) begin
            if (marks[i].r == r && marks[i].resolved) begin
              if (nearest < 0 || (marks[i].mark - cycle) * (marks[i].mark - cycle) <
                  (marks[nearest].mark - cycle) * (marks[nearest].mark - cycle))
                nearest = i;
            end
          end
          if (nearest >= 0) begin
            fail($sformatf(
                 "mark of resolver %0d %0d cycles after the expected cycle %0d (peak %0d, stamp %0d)",
                 r,
                 cycle - marks[nearest].mark,
                 marks[nearest].mark,
                 marks[nearest].peak,
                 marks[nearest].stamp
                 ));
            found = nearest;
          end else begin
            fail($sformatf("unexpected mark of resolver %0d", r));
          end
        end
        if (found >= 0) begin
          automatic mark_entry_t entry = marks[found];
          marks.delete(found);
          if (cfg.res_on[r]) bank_answer(entry);
        end
      end
    end

    for (int i = marks.size() - 1; i >= 0; i--) begin
      if (marks[i].resolved && marks[i].mark + MARK_SLACK <= cycle) begin
        automatic mark_entry_t entry = marks[i];
        marks.delete(i);
        if (!entry.optional) begin
          fail($sformatf(
               "missing mark of resolver %0d for the %s peak at %0d (stamp %0d, due %0d)",
               entry.r,
               entry.negative ? "negative" : "positive",
               entry.peak,
               entry.stamp,
               entry.mark
               ));
        end
      end
    end
  endtask

  // excitation phase, peaks, apply and pins
  task automatic check_excitation(input bit running);
    longint period;
    bit pos_peak;
    bit neg_peak;
    bit apply_expected;
    period = longint'(cfg.res_period);

    if (exc_en !== logic'(prev_running)) begin
      fail($sformatf("res_exc_en_o %b, expected %b", exc_en, prev_running));
    end
    if (!prev_running && exc !== 1'b0) fail("res_exc_o not 0 while the excitation is stopped");
    if (prev_running && prev2_running && exc !== prev_exc && !prev_tick) begin
      fail("res_exc_o changed outside the cycle after a tick");
    end

    if (!running) begin
      exc_x = 0;
    end else if (!prev_phase_running) begin
      exc_x = 0;
    end else if (prev_apply) begin
      exc_x = period / 4;
    end else begin
      exc_x = (exc_x + 1 >= period) ? 0 : exc_x + 1;
    end

    pos_peak = running && exc_x == period / 4;
    neg_peak = running && exc_x == period / 4 + period / 2;
    apply_expected = pos_peak && cfg.res_commit_pending && !prev_apply;
    if (rst_n === 1'b1 && cfg.res_apply !== apply_expected) begin
      fail($sformatf(
           "res_apply %b, expected %b (X %0d of %0d, pending %b)",
           cfg.res_apply,
           apply_expected,
           exc_x,
           period,
           cfg.res_commit_pending
           ));
    end

    // the apply cycle takes no stamp, the next cycle is the positive peak of the new set
    if (cfg.res_apply === 1'b1) apply_count++;
    if ((pos_peak && !apply_expected) || neg_peak) add_peak(neg_peak);

    // host side of the apply: active words take the shadow values at the end of the cycle
    if (verbose && cfg.res_apply === 1'b1) begin
      $display("cycle %0d: apply, period %0d -> %0d, div %0d", cycle, tb_period, tb_period_shadow,
               res.div);
      for (int r = 0; r < 4; r++) begin
        $display("cycle %0d:   resolver %0d OSR %0d D %0d -> OSR %0d D %0d", cycle, r,
                 tb_set[r][RES_SET_OSR_LSB+:OSR_W], tb_set[r][RES_SET_DELAY_LSB+:RES_DELAY_W],
                 tb_set_shadow[r][RES_SET_OSR_LSB+:OSR_W],
                 tb_set_shadow[r][RES_SET_DELAY_LSB+:RES_DELAY_W]);
      end
    end
    if (cfg.res_apply === 1'b1 || (tb_pending && cfg.res_on == '0 && prev_on == '0)) begin
      tb_period = tb_period_shadow;
      for (int r = 0; r < NUM_RES; r++) tb_set[r] = tb_set_shadow[r];
      tb_pending = 1'b0;
    end
    prev_apply = (cfg.res_apply === 1'b1);

    // mean of the bit stream against the sine, one excitation period at a time
    if (running && exc_check) begin
      if (exc_x == 0) begin
        if (corr_count == period && cycle - corr_start == period && corr_ampl == cfg.res_ampl)
          judge_excitation(period);
        corr_sin   = 0.0;
        corr_cos   = 0.0;
        corr_count = 0;
        corr_start = cycle;
        corr_ampl  = cfg.res_ampl;
      end
      corr_sin += (exc === 1'b1 ? 1.0 : -1.0) * $sin(2.0 * RES_PI * real'(exc_x) / real'(period));
      corr_cos += (exc === 1'b1 ? 1.0 : -1.0) * $cos(2.0 * RES_PI * real'(exc_x) / real'(period));
      corr_count++;
    end else begin
      corr_count = 0;
    end
  endtask

  task automatic judge_excitation(input longint period);
    real a_sin;
    real a_cos;
    real ampl;
    real expected;
    real delay;
    a_sin = 2.0 * corr_sin / real'(period);
    a_cos = 2.0 * corr_cos / real'(period);
    ampl = $sqrt(a_sin * a_sin + a_cos * a_cos);
    expected = real'((corr_ampl > 16'h6666) ? 16'h6666 : corr_ampl) / 32768.0;
    delay = $atan2(-a_cos, a_sin) / (2.0 * RES_PI) * real'(period);
    exc_periods++;
    if (res_abs(ampl - expected) > exc_ampl_err_max) exc_ampl_err_max = res_abs(ampl - expected);
    if (exc_periods == 1 || delay < exc_delay_min) exc_delay_min = delay;
    if (exc_periods == 1 || delay > exc_delay_max) exc_delay_max = delay;
    if (res_abs(ampl - expected) > 0.02) begin
      fail($sformatf(
           "excitation amplitude %0.4f, expected %0.4f (AMPL 0x%04h)", ampl, expected, corr_ampl));
    end
    if (delay < -real'(bank_d) || delay > 4.0 * real'(bank_d) + 4.0) begin
      fail($sformatf("excitation fundamental %0.1f cycles late", delay));
    end
  endtask

  // an observer slot runs while its run is high and its axis is sensorless, enabled and not parked
  function automatic bit obs_on_of(input int s);
    return (res.obs_run[s] === 1'b1) && (cfg.sensorless[s] === 1'b1) &&
        (cfg.axis_enable[s] === 1'b1) && (pm.parked !== 1'b1);
  endfunction

  function automatic bit source_on(input int r);
    if (r < NUM_RES) return cfg.res_on[r] === 1'b1;
    return obs_on_of(r - NUM_RES);
  endfunction

  // Work in hand from the service model as it stands at the start of the cycle: an entry on obs,
  // an observer entry waiting, in a job even if dropped or in its update cycle, and with no
  // resolver on the same for resolver samples.
  function automatic bit res_work_now();
    bit resolvers_off;
    resolvers_off = (cfg.res_on == '0);
    if (obs.valid === 1'b1) return 1'b1;
    foreach (queue[i]) begin
      automatic longint length = queue[i].sample.settled ? JOB_CYCLES : 1;
      automatic bit kept = (queue[i].drop < 0) || (queue[i].drop >= cycle);
      if (queue[i].r >= NUM_RES || resolvers_off) begin
        if (!queue[i].started && queue[i].arrival < cycle && kept) return 1'b1;
        if (queue[i].started && cycle > queue[i].start && cycle <= queue[i].start + length)
          return 1'b1;
        if (queue[i].started && cycle == queue[i].start + length + 1 && kept) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // settled entries ahead of queue position idx, the one in service included
  function automatic bit settled_ahead_of(input int idx, output bit obs_ahead);
    bit ahead;
    ahead = 1'b0;
    obs_ahead = 1'b0;
    for (int i = 0; i < idx; i++) begin
      if (queue[i].sample.settled && !queue[i].optional) begin
        ahead = 1'b1;
        if (queue[i].r >= NUM_RES) obs_ahead = 1'b1;
      end
    end
    return ahead;
  endfunction

  // Service model: the head starts in the first cycle after its arrival in which the engine is
  // free, unless its source is off in that cycle, which drops it. An update job takes JOB_CYCLES,
  // a skip one cycle, and the next job can start in the last cycle of the one before.
  task automatic engine_step();
    int head;
    head = -1;
    foreach (queue[i]) begin
      if (head < 0 && !queue[i].started && queue[i].arrival < cycle &&
          (queue[i].drop < 0 || queue[i].drop >= cycle))
        head = i;
    end
    // the engine takes the source's words in the first cycle of the job
    foreach (queue[i]) begin
      if (queue[i].started && queue[i].start + 1 == cycle) queue[i].words = cfg_of(queue[i].r);
    end
    if (head < 0 || cycle < engine_free || queue[head].drop == cycle) return;
    queue[head].started = 1'b1;
    queue[head].start = cycle;
    engine_free = cycle + (queue[head].sample.settled ? JOB_CYCLES : 1);
    if (verbose) $display("cycle %0d: start of source %0d", cycle, queue[head].r);
  endtask

  // observer entry as the unit scales it: 2^-19 per unit, stamp from the age
  function automatic res_sample_t obs_sample(input sid_wide_t e_alpha, input sid_wide_t e_beta,
                                             input int age);
    res_sample_t sample;
    sample.data_cos = longint'(e_alpha) >>> 7;
    sample.data_sin = longint'(e_beta) >>> 7;
    sample.negative = 1'b0;
    sample.settled = 1'b1;
    sample.rail = 2'b00;
    sample.stamp = cycle - longint'(age);
    return sample;
  endfunction

  function automatic logic [15:0] q15(input sid_wide_t value);
    longint scaled;
    scaled = longint'(value) >>> 11;
    if (scaled > 32767) scaled = 32767;
    if (scaled < -32768) scaled = -32768;
    return 16'(scaled);
  endfunction

  // bank decimations reaching their valid cycle and observer entries enter the service model
  task automatic check_arrivals();
    int burst;
    int res_burst;
    int rank;
    bit settled_ahead;
    bit obs_ahead;
    bit quiet;
    burst = 0;
    foreach (bank_queue[i]) begin
      if (bank_queue[i].cycle == cycle && cfg.res_on[bank_queue[i].r]) burst++;
    end
    res_burst = burst;
    if (obs.valid === 1'b1 && obs_on_of(int'(obs.axis))) burst++;
    settled_ahead = settled_ahead_of(queue.size(), obs_ahead);
    quiet = !settled_ahead;
    rank = 0;
    for (int r = 0; r < NUM_RES; r++) begin
      for (int i = 0; i < bank_queue.size(); i++) begin
        if (bank_queue[i].r == r && bank_queue[i].cycle == cycle) begin
          automatic queue_entry_t entry;
          if (res.valid[r] !== 1'b1) fail($sformatf("bench: valid of resolver %0d not driven", r));
          if (cfg.res_on[r]) begin
            entry.r = r;
            entry.arrival = cycle;
            entry.sample = bank_queue[i].sample;
            entry.optional = 1'b0;
            entry.lone = !settled_ahead;
            entry.burst = burst;
            entry.rank = rank;
            entry.res_burst = res_burst;
            entry.started = 1'b0;
            entry.start = -1;
            entry.drop = -1;
            entry.replaced = 1'b0;
            entry.obs_ahead = obs_ahead;
            entry.quiet = quiet;
            queue.push_back(entry);
            if (entry.sample.settled) settled_ahead = 1'b1;
            last_activity = cycle;
            rank++;
          end
          bank_queue.delete(i);
          break;
        end
      end
    end

    // an observer entry takes the place of a waiting entry of its slot
    if (obs.valid === 1'b1) begin
      automatic int slot = int'(obs.axis);
      automatic int src = NUM_RES + slot;
      automatic res_sample_t sample = obs_sample(obs.e_alpha, obs.e_beta, int'(obs.age));
      automatic int waiting = -1;
      obs_entries++;
      last_activity = cycle;
      if (!obs_on_of(slot)) begin
        obs_dropped++;
      end else begin
        foreach (queue[i]) begin
          if (queue[i].r == src && !queue[i].started && queue[i].drop < 0) waiting = i;
        end
        if (waiting >= 0) begin
          queue[waiting].sample = sample;
          queue[waiting].arrival = cycle;
          queue[waiting].lone = !settled_ahead_of(waiting, obs_ahead);
          queue[waiting].burst = 1;
          queue[waiting].res_burst = 0;
          queue[waiting].replaced = 1'b1;
          queue[waiting].quiet = 1'b0;
          obs_replaced++;
          if (verbose) $display("cycle %0d: slot %0d entry replaced", cycle, slot);
        end else begin
          automatic queue_entry_t entry;
          entry.r = src;
          entry.arrival = cycle;
          entry.sample = sample;
          entry.optional = 1'b0;
          entry.lone = !settled_ahead;
          entry.burst = burst;
          entry.rank = rank;
          entry.res_burst = res_burst;
          entry.started = 1'b0;
          entry.start = -1;
          entry.drop = -1;
          entry.replaced = 1'b0;
          entry.obs_ahead = obs_ahead;
          entry.quiet = quiet;
          queue.push_back(entry);
        end
      end
    end
  endtask

  function automatic res_cfg_t cfg_of(input int r);
    res_cfg_t words;
    if (r < NUM_RES) begin
      return res_cfg_unpack(
          cfg.res_cfg[r][RES_CFG_KP],
          cfg.res_cfg[r][RES_CFG_KI],
          cfg.res_cfg[r][RES_CFG_MAG],
          cfg.res_cfg[r][RES_CFG_DC],
          cfg.res_cfg[r][RES_CFG_TRACK],
          cfg.res_cfg[r][RES_CFG_ACQ],
          cfg.res_cfg[r][RES_CFG_SPEED]
      );
    end

    // an observer slot has no DC or rail check, whatever its word 3 holds
    words = res_cfg_unpack(
        cfg.obs_cfg[r-NUM_RES][RES_CFG_KP],
        cfg.obs_cfg[r-NUM_RES][RES_CFG_KI],
        cfg.obs_cfg[r-NUM_RES][RES_CFG_MAG],
        '0,
        cfg.obs_cfg[r-NUM_RES][RES_CFG_TRACK],
        cfg.obs_cfg[r-NUM_RES][RES_CFG_ACQ],
        cfg.obs_cfg[r-NUM_RES][RES_CFG_SPEED]
    );
    return words;
  endfunction

  // served entries: a skip SKIP_DELAY cycles and an update SERVE_DELAY cycles after the start, none
  // for an entry whose source turned off in between
  task automatic check_update();
    int r;
    int found;
    int latency;
    bit update_seen;
    int update_src;
    queue_entry_t entry;
    res_result_t result;
    res_cfg_t words;
    longint age;
    real diff;

    for (int i = queue.size() - 1; i >= 0; i--) begin
      if (queue[i].started && !queue[i].sample.settled && queue[i].start + SKIP_DELAY == cycle) begin
        if (queue[i].drop < 0) serve_skip(queue[i]);
        queue.delete(i);
      end else if (queue[i].started && queue[i].drop >= 0 &&
                   queue[i].start + SERVE_DELAY <= cycle) begin
        queue.delete(i);
      end else if (!queue[i].started && queue[i].drop >= 0 && queue[i].drop < cycle) begin
        queue.delete(i);
      end
    end

    found = -1;
    foreach (queue[i]) begin
      if (found < 0 && queue[i].started && queue[i].sample.settled &&
          queue[i].start + SERVE_DELAY == cycle)
        found = i;
    end
    update_seen = (res.update_valid === 1'b1);
    update_src = (res.update_obs === 1'b1) ? NUM_RES + int'(res.update_res[AXIS_W-1:0]) :
        int'(res.update_res);
    if (!update_seen && found >= 0) begin
      fail($sformatf(
           "no update of source %0d for its entry of cycle %0d, started in cycle %0d",
           queue[found].r,
           queue[found].arrival,
           queue[found].start
           ));
      queue.delete(found);
      return;
    end
    if (!update_seen) return;
    if (found < 0) begin
      fail($sformatf("update of source %0d with no entry due", update_src));
      return;
    end
    entry = queue[found];
    queue.delete(found);
    r = entry.r;
    if (update_src != r) begin
      fail($sformatf(
           "update of source %0d, expected source %0d (entry of cycle %0d)",
           update_src,
           r,
           entry.arrival
           ));
      return;
    end
    last_activity = cycle;

    // latency from res.valid or the observer entry
    latency = int'(cycle - entry.arrival);
    if (latency > latency_max) latency_max = latency;
    if (entry.lone) begin
      if (r < NUM_RES) begin
        lone_count++;
        if (latency > lone_latency_max) lone_latency_max = latency;
      end else begin
        obs_lone_count++;
        if (latency > obs_lone_max) obs_lone_max = latency;
      end
      if (latency > LONE_LIMIT) begin
        fail($sformatf(
             "lone update of source %0d took %0d cycles (limit %0d)", r, latency, LONE_LIMIT));
      end
    end
    if (r < NUM_RES && entry.burst == 4 && entry.rank == 3) begin
      four_count++;
      if (latency > four_latency_max) four_latency_max = latency;
    end
    if (r >= NUM_RES && entry.res_burst == 4 && entry.rank == 4 && entry.quiet) begin
      obs_five_count++;
      if (latency > obs_five_max) obs_five_max = latency;
      if (latency > FOUR_LIMIT) begin
        fail($sformatf(
             "update of slot %0d behind four resolver samples took %0d cycles (limit %0d)",
             r - NUM_RES,
             latency,
             FOUR_LIMIT
             ));
      end
    end
    if (r < NUM_RES && !entry.obs_ahead && latency > FOUR_LIMIT) begin
      fail($sformatf("update of resolver %0d took %0d cycles (limit %0d)", r, latency, FOUR_LIMIT));
    end
    if (latency > QUEUE_LIMIT) begin
      fail($sformatf("update of source %0d took %0d cycles (limit %0d)", r, latency, QUEUE_LIMIT));
    end

    // model step from the unit's own state and the words of the job
    words  = entry.words;
    result = res_step(st[r], entry.sample, words);
    if (r < NUM_RES && chan_change[r] >= entry.arrival) begin
      result.uncertain = 1'b1;
      result.reason = "channel fault changed while the sample was served";
    end

    // an update made while the channel fault is present carries CHANNEL and restarts the loop
    if (r < NUM_RES && res.channel_fault[r] === 1'b1) begin
      result.bits[RES_FAULT_CHANNEL] = 1'b1;
      res_restart(st[r]);
      result.valid   = st[r].valid;
      result.updates = st[r].updates;
    end
    last_dt[r] = result.dt;

    age = cycle - entry.sample.stamp;
    if (age > RES_AGE_MAX) age = RES_AGE_MAX;
    if (longint'(res.update_age) != age) begin
      fail($sformatf("source %0d: update_age %0d, expected %0d", r, res.update_age, age));
    end

    if (!result.uncertain) begin
      compared++;
      diff = res_abs(res_signed(real'(res.update_angle) - result.theta));
      if (diff / 65536.0 > theta_err_max) theta_err_max = diff / 65536.0;
      if (diff > RES_ANGLE_TOL) begin
        fail($sformatf(
             "source %0d: theta' 0x%08h, model 0x%08h (%0.2f LSB of 2^-16 turn%s)",
             r,
             res.update_angle,
             longint'(result.theta) & 64'hFFFF_FFFF,
             diff / 65536.0,
             result.init ? ", initializing" : ""
             ));
      end
      diff = res_abs(real'(res.update_speed) - result.omega);
      if (diff / 256.0 > omega_err_max) omega_err_max = diff / 256.0;
      if (diff > RES_SPEED_TOL || (result.init && res.update_speed != 0)) begin
        fail($sformatf(
             "source %0d: omega' %0d, model %0.1f (%0.2f LSB of 2^-32 turn per cycle%s)",
             r,
             res.update_speed,
             result.omega,
             diff / 256.0,
             result.init ? ", initializing" : ""
             ));
      end
    end else begin
      uncertain_count++;
      $display("cycle %0d: source %0d: update not judged (%s)", cycle, r, result.reason);
    end
    if (verbose) begin
      $display(
          "cycle %0d: update r%0d %s psi %0.0f M %0.0f dt %0d e %0.0f theta' 0x%08h omega' %0d bits 0x%02h valid %b updates %0d%s",
          cycle, r, entry.sample.negative ? "neg" : "pos", result.psi, result.mag, result.dt,
          result.error, res.update_angle, res.update_speed, result.bits, result.valid,
          result.updates, result.init ? " init" : "");
      $display("cycle %0d:   data sin %0d cos %0d, dc %0d %0d (%b)", cycle, entry.sample.data_sin,
               entry.sample.data_cos, result.dc_sin, result.dc_cos, result.dc_checked);
    end
    res_take_state(st[r], res.update_angle, res.update_speed);

    // fault level: a DC fault holds it up to a passing DC check at which nothing fails
    if (r < NUM_RES) begin
      if (!result.uncertain) begin
        if (result.bits != '0) push_event(r, result.bits, 1'b1);
        dc_hold[r] = result.bits[RES_FAULT_DC] ||
            (dc_hold[r] && (result.bits != '0 || !result.dc_checked));
        latch_before[r] = (cycle >= latch_from[r]) ? latch_after[r] : latch_before[r];
        latch_after[r] = (result.bits != '0) || dc_hold[r];
        latch_from[r] = cycle + 1;
        if (result.valid != result.valid_before) valid_at_update[r] = result.updates;
      end else begin
        loose_until[r] = cycle + 1;
        resync_at[r] = cycle + 2;
        loose_seen[r] = '0;
        loose_dc_checked[r] = result.dc_checked;
      end
      if (result.dc_checked) begin
        dc_word[r] = {dc_half(result.dc_cos), dc_half(result.dc_sin)};
        if ((result.dc_sin >>> 8) > 32767 || (result.dc_sin >>> 8) < -32768) dc_saturated++;
        if ((result.dc_cos >>> 8) > 32767 || (result.dc_cos >>> 8) < -32768) dc_saturated++;
      end
      if (res.channel_fault[r] === 1'b1 && prev_chan[r] !== 1'b1) chan_meets++;
    end else begin
      obs_bits_seen[r-NUM_RES] |= result.bits;
      emf_word[r-NUM_RES] = {q15(entry.sample.data_sin <<< 7), q15(entry.sample.data_cos <<< 7)};
      obs_updates++;
      if (result.uncertain) begin
        loose_until[r] = cycle + 1;
        resync_at[r]   = cycle + 2;
      end
    end
    model_bits_seen[r] |= result.bits;

    status_zero[r] = 1'b0;
    status_due[r].pending = 1'b1;
    status_due[r].due = cycle + STATUS_DELAY;
    status_due[r].angle = res.update_angle;
    status_due[r].speed = res.update_speed;
    status_due[r].result = result;
    status_due[r].cfg = words;
    last_negative[r] = entry.sample.negative;
    last_latency[r] = latency;
    upd_count[r]++;
    total_updates++;
    last_update_cycle[r] = cycle;
    last_age[r] = longint'(res.update_age);
    last_init[r] = result.init;
  endtask

  function automatic logic [15:0] dc_half(input longint dc);
    longint value;
    value = dc >>> 8;
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;
    return 16'(value);
  endfunction

  // a skip leaves the loop alone but breaks a positive and negative pair
  function automatic void serve_skip(input queue_entry_t entry);
    res_result_t result;
    if (entry.optional || entry.sample.settled) return;
    result = res_step(st[entry.r], entry.sample, cfg_of(entry.r));
    skip_due[entry.r] = cycle + 1;
  endfunction

  // every entry leaves the model by its update, skip or drop
  task automatic check_queue_age();
    for (int i = queue.size() - 1; i >= 0; i--) begin
      if (cycle - queue[i].arrival > QUEUE_LIMIT) begin
        fail($sformatf("entry of source %0d from cycle %0d not served", queue[i].r, queue[i].arrival
             ));
        queue.delete(i);
      end
    end
  endtask

  task automatic check_busy();
    bit waiting;
    waiting = (cycle <= engine_free);
    foreach (queue[i]) begin
      if (queue[i].arrival < cycle && (queue[i].drop < 0 || queue[i].drop >= cycle)) waiting = 1'b1;
      if (queue[i].started && queue[i].start + SERVE_DELAY >= cycle) waiting = 1'b1;
    end
    if (waiting && pm.res_busy !== 1'b1) fail("res_busy low while an entry waits or is served");
    if (cycle <= busy_until && pm.res_busy !== 1'b1) begin
      fail("res_busy low before the VALID cleared by the last turn-off and its event were clocked");
    end
    for (int s = 0; s < NUM_OBS; s++) begin
      if (!obs_on_of(s) && res.obs_valid[s] === 1'b1 && pm.en_res !== 1'b1) begin
        fail($sformatf("observer slot %0d stopped and VALID in a cycle without en_res", s));
      end
    end
    if (pm.res_work !== work_expected) begin
      fail($sformatf("res_work %b, work in hand %b", pm.res_work, work_expected));
    end

    // with no resolver on in this cycle or the three before, the domain sleeps from the second
    // parked cycle
    if (tb_gated === 1'b1 && park_state == PARK_PARKED && cycle > parked_from &&
        cfg.res_on == '0 && res_on_history[2:0] == '0 && pm.en_res !== 1'b0) begin
      fail($sformatf("en_res high in PARKED cycle %0d with no resolver on",
                     cycle - parked_from + 1));
    end
    if (queue.size() == 0 && bank_queue.size() == 0 && obs_plan.size() == 0 &&
        cycle - last_activity > IDLE_CYCLES && pm.res_busy !== 1'b0) begin
      fail("res_busy high with no entry for 60 cycles");
    end
  endtask

  // VALID and evt_res_valid against the state the model reached by the cycle before
  task automatic check_valid(input int r);
    if (!started || cycle <= loose_until[r] + 1) return;
    if (r >= NUM_RES) begin
      if (res.obs_valid[r-NUM_RES] !== valid_expected[r]) begin
        fail($sformatf(
             "observer slot %0d: obs_valid %b, expected %b",
             r - NUM_RES,
             res.obs_valid[r-NUM_RES],
             valid_expected[r]
             ));
      end
      return;
    end
    if (res.angle_valid[r] !== valid_expected[r]) begin
      fail($sformatf(
           "resolver %0d: angle_valid %b, expected %b", r, res.angle_valid[r], valid_expected[r]));
    end
    if (cfg.evt_res_valid[r] !== valid_event_expected[r]) begin
      fail($sformatf(
           "resolver %0d: evt_res_valid %b, expected %b (angle_valid %b)",
           r,
           cfg.evt_res_valid[r],
           valid_event_expected[r],
           res.angle_valid[r]
           ));
    end
  endtask

  // model VALID after every event of this cycle, shown from the next one
  function automatic void take_valid(input int r);
    if (rst_n !== 1'b1) begin
      valid_event_expected[r] = 1'b0;
      valid_expected[r] = 1'b0;
    end else begin
      valid_event_expected[r] = (st[r].valid != valid_expected[r]);
      valid_expected[r] = st[r].valid;
    end
  endfunction

  function automatic void push_event(input int r, input bit [RES_FAULT_W-1:0] bits,
                                     input bit required);
    evt_entry_t event_entry;
    event_entry.r = r;
    event_entry.from = cycle + 1;
    event_entry.to = cycle + 1;
    event_entry.bits = bits;
    event_entry.seen = 1'b0;
    event_entry.required = required;
    evts.push_back(event_entry);
  endfunction

  // fault level, channel fault and evt_res_fault of one resolver
  task automatic check_resolver(input int r, input bit reset_near);
    bit on;
    bit chan;
    bit expected;
    bit [RES_FAULT_W-1:0] seen;
    bit [RES_FAULT_W-1:0] covered;
    on   = cfg.res_on[r];
    chan = res.channel_fault[r];
    if (chan !== prev_chan[r]) chan_change[r] = cycle;
    if (cfg.evt_res_valid[r] === 1'b1 && !reset_near) valid_events[r]++;

    // channel fault: a check in every cycle, restarting the acquisition
    if (rst_n === 1'b1 && on && chan) begin
      if (!prev_chan[r] || !prev_on[r]) push_event(r, 8'(1 << RES_FAULT_CHANNEL), 1'b1);
      res_restart(st[r]);
      level_cycles[r]++;
    end

    // fault level
    if (cycle > latch_from[r]) latch_before[r] = latch_after[r];
    expected = on && (((cycle >= latch_from[r]) ? latch_after[r] : latch_before[r]) || chan);
    if (rst_n === 1'b1 && started && cycle > loose_until[r]) begin
      if (res.fault[r] !== expected) begin
        fail($sformatf("resolver %0d: fault level %b, expected %b", r, res.fault[r], expected));
      end
    end
    if (res.fault[r] === 1'b1 && !reset_near) level_cycles[r]++;

    // evt_res_fault against the failing checks
    seen = cfg.evt_res_fault[r];
    if (seen != '0 && !reset_near) fault_events[r]++;
    if (cycle <= loose_until[r]) loose_seen[r] |= seen;
    covered = '0;
    for (int i = evts.size() - 1; i >= 0; i--) begin
      if (evts[i].r != r) continue;
      if (cycle >= evts[i].from && cycle <= evts[i].to) begin
        covered |= evts[i].bits;
        if ((seen & evts[i].bits) == evts[i].bits) evts[i].seen = 1'b1;
      end
      if (cycle >= evts[i].to) begin
        if (!evts[i].seen && evts[i].required) begin
          fail($sformatf(
               "resolver %0d: evt_res_fault 0x%02h missing (expected in cycle %0d, seen 0x%02h)",
               r,
               evts[i].bits,
               evts[i].from,
               seen
               ));
        end
        evts.delete(i);
      end
    end
    if (rst_n === 1'b1 && started && cycle > loose_until[r] && (seen & ~covered) != '0) begin
      fail($sformatf("resolver %0d: evt_res_fault 0x%02h, expected bits 0x%02h", r, seen, covered));
    end

    // state of an update the model could not decide, taken from the unit
    if (resync_at[r] == cycle) begin
      if (loose_seen[r][RES_FAULT_DC]) dc_hold[r] = 1'b1;
      else if (loose_seen[r] == '0 && loose_dc_checked[r]) dc_hold[r] = 1'b0;
      if (loose_seen[r] != '0) begin
        res_restart(st[r]);
        latch_after[r] = 1'b1;
      end else begin
        st[r].init = 1'b0;
        st[r].valid = res.angle_valid[r];
        latch_after[r] = dc_hold[r];
      end
      latch_before[r] = latch_after[r];
      latch_from[r] = cycle;
      valid_expected[r] = res.angle_valid[r];
    end
  endtask

  task automatic check_status(input int r, input bit reset_near);
    sid_word_t words[RES_STATUS_WORDS];
    sid_word_t flags_expected;
    sid_word_t flags_mask;
    res_result_t result;
    real diff;
    for (int w = 0; w < RES_STATUS_WORDS; w++) words[w] = cfg.res_status[r][w];

    // live bits of RES_FLAGS
    if (rst_n === 1'b1 && started && cycle > loose_until[r] + 1) begin
      flags_expected = '0;
      flags_expected[RES_FLAG_ON] = cfg.res_on[r];
      flags_expected[RES_FLAG_VALID] = res.angle_valid[r];
      flags_expected[RES_FLAG_ACQUIRING] = cfg.res_on[r] && !res.angle_valid[r];
      flags_expected[RES_FLAG_FAULT] = res.fault[r];
      flags_expected[RES_FLAG_NOW_LSB+RES_FAULT_CHANNEL] = cfg.res_on[r] && res.channel_fault[r];
      flags_mask = '0;
      flags_mask[RES_FLAG_ON] = 1'b1;
      flags_mask[RES_FLAG_VALID] = 1'b1;
      flags_mask[RES_FLAG_ACQUIRING] = 1'b1;
      flags_mask[RES_FLAG_FAULT] = 1'b1;
      if ((words[RES_ST_FLAGS] & flags_mask) !== (flags_expected & flags_mask) ||
          (flags_expected[RES_FLAG_NOW_LSB+RES_FAULT_CHANNEL] &&
           !words[RES_ST_FLAGS][RES_FLAG_NOW_LSB+RES_FAULT_CHANNEL])) begin
        fail($sformatf(
             "resolver %0d: RES_FLAGS 0x%08h, live bits expected 0x%08h",
             r,
             words[RES_ST_FLAGS],
             flags_expected
             ));
      end
    end

    // zero after a core reset until the first update
    if (status_zero[r] && started && !(rst_n !== 1'b1 && prev_rst_n === 1'b1) &&
        !(res.update_valid === 1'b1 && res.update_res == r)) begin
      flags_mask = ~(sid_word_t'(1) << RES_FLAG_ON | sid_word_t'(1) << RES_FLAG_VALID |
                     sid_word_t'(1) << RES_FLAG_ACQUIRING | sid_word_t'(1) << RES_FLAG_FAULT |
                     sid_word_t'(1) << (RES_FLAG_NOW_LSB + RES_FAULT_CHANNEL));
      if (words[RES_ST_ANGLE] != 0 || words[RES_ST_SPEED] != 0 || words[RES_ST_PSI] != 0 ||
          words[RES_ST_MAG] != 0 || words[RES_ST_ERROR] != 0 || words[RES_ST_DC] != 0 ||
          (words[RES_ST_FLAGS] & flags_mask) != 0) begin
        fail($sformatf("resolver %0d: status words not zero before the first update", r));
        status_zero[r] = 1'b0;
      end
    end

    // a served skip shows in SETTLED by the cycle after the next update or its time limit
    if (skip_due[r] == cycle && !reset_near && words[RES_ST_FLAGS][RES_FLAG_SETTLED] !== 1'b0) begin
      fail($sformatf("resolver %0d: RES_FLAGS.SETTLED not 0 after a skip", r));
    end

    if (!status_due[r].pending || status_due[r].due != cycle) return;
    status_due[r].pending = 1'b0;
    if (reset_near) return;
    result = status_due[r].result;
    if (words[RES_ST_ANGLE] !== sid_word_t'(status_due[r].angle)) begin
      fail($sformatf(
           "resolver %0d: RES_ANGLE 0x%08h, update_angle 0x%08h",
           r,
           words[RES_ST_ANGLE],
           status_due[r].angle
           ));
    end
    if (words[RES_ST_SPEED] !== sid_word_t'(status_due[r].speed)) begin
      fail($sformatf(
           "resolver %0d: RES_SPEED 0x%08h, update_speed 0x%08h",
           r,
           words[RES_ST_SPEED],
           status_due[r].speed
           ));
    end
    if (result.uncertain) return;

    diff = res_abs(res_signed(real'(words[RES_ST_PSI]) - result.psi));
    if (diff / 65536.0 > psi_err_max) psi_err_max = diff / 65536.0;
    if (diff > RES_ANGLE_TOL) begin
      fail($sformatf(
           "resolver %0d: psi 0x%08h, model 0x%08h (%0.2f LSB of 2^-16 turn)",
           r,
           words[RES_ST_PSI],
           longint'(result.psi) & 64'hFFFF_FFFF,
           diff / 65536.0
           ));
    end
    if (words[RES_ST_MAG][$bits(sid_word_t)-1:25] !== '0) begin
      fail($sformatf("resolver %0d: RES_MAG_ST 0x%08h above bit 24", r, words[RES_ST_MAG]));
    end
    diff = res_abs(real'(words[RES_ST_MAG][24:0]) - result.mag);
    if (diff / (result.mag / 4096.0 + 4.0) > mag_err_max)
      mag_err_max = diff / (result.mag / 4096.0 + 4.0);
    if (diff > result.mag / 4096.0 + 4.0) begin
      fail($sformatf("resolver %0d: M %0d, model %0.1f", r, words[RES_ST_MAG][24:0], result.mag));
    end
    diff = res_abs(real'($signed(words[RES_ST_ERROR])) - result.error);
    if (diff > RES_ANGLE_TOL || (result.init && words[RES_ST_ERROR] != 0)) begin
      fail($sformatf(
           "resolver %0d: e %0d, model %0.1f%s",
           r,
           $signed(
               words[RES_ST_ERROR]
           ),
           result.error,
           result.init ? " (initializing)" : ""
           ));
    end

    flags_expected = '0;
    flags_expected[RES_FLAG_ON] = cfg.res_on[r];
    flags_expected[RES_FLAG_VALID] = res.angle_valid[r];
    flags_expected[RES_FLAG_SETTLED] = 1'b1;
    flags_expected[RES_FLAG_ACQUIRING] = cfg.res_on[r] && !res.angle_valid[r];
    flags_expected[RES_FLAG_FAULT] = res.fault[r];
    flags_expected[RES_FLAG_NOW_LSB+:RES_FAULT_W] = result.bits;
    if (cfg.res_on[r] && res.channel_fault[r]) begin
      flags_expected[RES_FLAG_NOW_LSB+RES_FAULT_CHANNEL] = 1'b1;
    end
    flags_expected[RES_FLAG_UPDATES_LSB+:16] = 16'(result.updates);
    flags_mask = '1;
    if (!cfg.res_on[r]) flags_mask[RES_FLAG_NOW_LSB+RES_FAULT_CHANNEL] = 1'b0;
    if ((words[RES_ST_FLAGS] & flags_mask) !== (flags_expected & flags_mask)) begin
      fail($sformatf(
           "resolver %0d: RES_FLAGS 0x%08h, expected 0x%08h",
           r,
           words[RES_ST_FLAGS],
           flags_expected & flags_mask
           ));
    end
    if (verbose) $display("cycle %0d:   status r%0d dc 0x%08h", cycle, r, words[RES_ST_DC]);
    if (words[RES_ST_DC] !== dc_word[r]) begin
      fail($sformatf(
           "resolver %0d: RES_DC_ST 0x%08h, expected 0x%08h%s",
           r,
           words[RES_ST_DC],
           dc_word[r],
           result.dc_checked ? "" : " (held from the last DC check)"
           ));
    end
  endtask

  // observer slot: restart while stopped, status words, no fault level
  task automatic check_observer(input int s, input bit reset_near);
    int r;
    sid_word_t words[RES_STATUS_WORDS];
    sid_word_t flags_expected;
    sid_word_t flags_mask;
    res_result_t result;
    real diff;
    r = NUM_RES + s;
    for (int w = 0; w < RES_STATUS_WORDS; w++) words[w] = cfg.obs_status[s][w];

    // an update the model could not decide: the unit's bits of that update
    if (resync_at[r] == cycle) begin
      if (words[RES_ST_FLAGS][RES_FLAG_NOW_LSB+:RES_FAULT_W] != '0) begin
        res_restart(st[r]);
      end else begin
        st[r].init  = 1'b0;
        st[r].valid = res.obs_valid[s];
      end
      valid_expected[r] = res.obs_valid[s];
    end

    // live bits: ON is the run, FAULT and the channel bit stay 0
    if (rst_n === 1'b1 && started && cycle > loose_until[r] + 1) begin
      flags_expected = '0;
      flags_expected[RES_FLAG_ON] = obs_on_of(s);
      flags_expected[RES_FLAG_VALID] = res.obs_valid[s];
      flags_expected[RES_FLAG_ACQUIRING] = obs_on_of(s) && !res.obs_valid[s];
      flags_mask = '0;
      flags_mask[RES_FLAG_ON] = 1'b1;
      flags_mask[RES_FLAG_VALID] = 1'b1;
      flags_mask[RES_FLAG_ACQUIRING] = 1'b1;
      flags_mask[RES_FLAG_FAULT] = 1'b1;
      flags_mask[RES_FLAG_NOW_LSB+RES_FAULT_CHANNEL] = 1'b1;
      flags_mask[RES_FLAG_NOW_LSB+RES_FAULT_RAIL] = 1'b1;
      flags_mask[RES_FLAG_NOW_LSB+RES_FAULT_DC] = 1'b1;
      if ((words[RES_ST_FLAGS] & flags_mask) !== (flags_expected & flags_mask)) begin
        fail($sformatf(
             "observer slot %0d: flags 0x%08h, live bits expected 0x%08h",
             s,
             words[RES_ST_FLAGS],
             flags_expected
             ));
      end
    end

    if (status_zero[r] && started && !(rst_n !== 1'b1 && prev_rst_n === 1'b1) &&
        !(res.update_valid === 1'b1 && res.update_obs === 1'b1 && res.update_res == s)) begin
      flags_mask = ~(sid_word_t'(1) << RES_FLAG_ON | sid_word_t'(1) << RES_FLAG_VALID |
                     sid_word_t'(1) << RES_FLAG_ACQUIRING);
      if (words[RES_ST_ANGLE] != 0 || words[RES_ST_SPEED] != 0 || words[RES_ST_PSI] != 0 ||
          words[RES_ST_MAG] != 0 || words[RES_ST_ERROR] != 0 || words[RES_ST_DC] != 0 ||
          (words[RES_ST_FLAGS] & flags_mask) != 0) begin
        fail($sformatf("observer slot %0d: status words not zero before the first update", s));
        status_zero[r] = 1'b0;
      end
    end

    if (!status_due[r].pending || status_due[r].due != cycle) return;
    status_due[r].pending = 1'b0;
    if (reset_near) return;
    result = status_due[r].result;
    if (words[RES_ST_ANGLE] !== sid_word_t'(status_due[r].angle) ||
        words[RES_ST_SPEED] !== sid_word_t'(status_due[r].speed)) begin
      fail($sformatf(
           "observer slot %0d: angle 0x%08h speed 0x%08h, update 0x%08h 0x%08h",
           s,
           words[RES_ST_ANGLE],
           words[RES_ST_SPEED],
           status_due[r].angle,
           status_due[r].speed
           ));
    end
    if (words[RES_ST_DC] !== emf_word[s]) begin
      fail($sformatf(
           "observer slot %0d: OBS_EMF 0x%08h, expected 0x%08h", s, words[RES_ST_DC], emf_word[s]));
    end
    if (result.uncertain) return;
    diff = res_abs(res_signed(real'(words[RES_ST_PSI]) - result.psi));
    if (diff / 65536.0 > psi_err_max) psi_err_max = diff / 65536.0;
    if (diff > RES_ANGLE_TOL) begin
      fail($sformatf(
           "observer slot %0d: psi 0x%08h, model 0x%08h",
           s,
           words[RES_ST_PSI],
           longint'(result.psi) & 64'hFFFF_FFFF
           ));
    end
    diff = res_abs(real'(words[RES_ST_MAG][24:0]) - result.mag);
    if (diff > result.mag / 4096.0 + 4.0) begin
      fail($sformatf("observer slot %0d: M %0d, model %0.1f", s, words[RES_ST_MAG][24:0], result.mag
           ));
    end
    flags_expected = '0;
    flags_expected[RES_FLAG_ON] = obs_on_of(s);
    flags_expected[RES_FLAG_VALID] = res.obs_valid[s];
    flags_expected[RES_FLAG_SETTLED] = 1'b1;
    flags_expected[RES_FLAG_ACQUIRING] = obs_on_of(s) && !res.obs_valid[s];
    flags_expected[RES_FLAG_NOW_LSB+:RES_FAULT_W] = result.bits;
    flags_expected[RES_FLAG_UPDATES_LSB+:16] = 16'(result.updates);
    if (words[RES_ST_FLAGS] !== flags_expected) begin
      fail(
          $sformatf(
          "observer slot %0d: flags 0x%08h, expected 0x%08h", s, words[RES_ST_FLAGS], flags_expected
          ));
    end
  endtask

  task automatic monitor();
    bit running_on;
    bit running;
    bit reset_near;
    running_on = (rst_n === 1'b1) && (cfg.res_on != '0);
    running = prev_running && (rst_n === 1'b1);
    reset_near = (rst_n !== 1'b1) || (prev_rst_n !== 1'b1) || !started;
    work_expected = res_work_now();
    for (int r = 0; r < NUM_SRC; r++) check_valid(r);

    // a core reset empties the queue and restarts every resolver
    if (rst_n !== 1'b1) begin
      marks.delete();
      queue.delete();
      bank_queue.delete();
      evts.delete();
      tb_pending  = 1'b0;
      engine_free = 0;
      for (int r = 0; r < NUM_SRC; r++) begin
        model_reset_resolver(r);
        status_zero[r] = 1'b1;
        dc_word[r] = '0;
      end
      for (int s = 0; s < NUM_OBS; s++) emf_word[s] = '0;
    end

    // turn-on and turn-off
    if (rst_n === 1'b1 && cfg.res_on == '0 && prev_on != '0 && (prev_on & res.angle_valid) != '0)
      busy_until = cycle + 1;
    for (int r = 0; r < NUM_RES; r++) begin
      if (cfg.res_on[r] != prev_on[r]) on_change[r] = cycle;
      if (rst_n === 1'b1 && cfg.res_on[r] && !prev_on[r]) model_reset_resolver(r);
      if (rst_n === 1'b1 && !cfg.res_on[r] && prev_on[r]) begin
        model_reset_resolver(r);
        foreach (marks[i]) if (marks[i].r == r) marks[i].optional = 1'b1;
        foreach (queue[i]) begin
          if (queue[i].r == r) begin
            queue[i].optional = 1'b1;
            if (queue[i].drop < 0) queue[i].drop = cycle;
          end
        end
      end
    end

    // an observer slot is held restarted while its run is low or the block is parked
    for (int s = 0; s < NUM_OBS; s++) begin
      if (!obs_on_of(s) && prev_run[s] === 1'b1) last_activity = cycle;
      if (rst_n === 1'b1 && !obs_on_of(s)) begin
        model_reset_resolver(NUM_RES + s);
        foreach (queue[i]) begin
          if (queue[i].r == NUM_RES + s) begin
            queue[i].optional = 1'b1;
            if (queue[i].drop < 0) queue[i].drop = cycle;
          end
        end
      end
    end

    if (started) check_excitation(running);

    if (rst_n === 1'b1) begin
      check_marks();
      engine_step();
      check_arrivals();
      check_update();
      check_queue_age();
      if (!reset_near) check_busy();
    end else if (prev_rst_n !== 1'b1 && started) begin
      if (res.update_valid !== 1'b0 || res.mark !== '0) fail("update or mark after the reset edge");
      if (cfg.res_apply !== 1'b0) fail("res_apply after the reset edge");
    end

    for (int r = 0; r < NUM_RES; r++) begin
      check_resolver(r, reset_near);
      check_status(r, reset_near);
    end
    for (int s = 0; s < NUM_OBS; s++) check_observer(s, reset_near);

    for (int r = 0; r < NUM_SRC; r++) take_valid(r);

    // RES_STATE
    if (rst_n === 1'b1 && started) begin
      if (cfg.res_state[RES_STATE_ON_LSB+:NUM_RES] !== cfg.res_on ||
          cfg.res_state[RES_STATE_VALID_LSB+:NUM_RES] !== res.angle_valid ||
          cfg.res_state[$bits(
              sid_word_t
          )-1:RES_STATE_RUNNING+1] !== '0 || cfg.res_state[RES_STATE_RUNNING] !== running) begin
        fail($sformatf(
             "res_state 0x%05h, expected ON %02h VALID %02h RUNNING %b",
             cfg.res_state,
             cfg.res_on,
             res.angle_valid,
             running
             ));
      end
    end

    if (cycle >= trace_from && cycle <= trace_to) begin
      $display(
          "cycle %0d: on %02h av %02h evt_valid %02h fault %02h evt0 %02h upd %b/%0d busy %b mark %02h valid %02h apply %b exc %b/%b state %05h",
          cycle, cfg.res_on, res.angle_valid, cfg.evt_res_valid, res.fault, cfg.evt_res_fault[0],
          res.update_valid, res.update_res, pm.res_busy, res.mark, res.valid, cfg.res_apply,
          exc_en, exc, cfg.res_state);
    end
    prev3_rst_n = prev2_rst_n;
    prev2_rst_n = prev_rst_n;
    prev_rst_n = rst_n;
    prev_on = (rst_n === 1'b1) ? cfg.res_on : '0;
    prev_chan = res.channel_fault;
    prev_av = res.angle_valid;
    prev_fault = res.fault;
    for (int s = 0; s < NUM_OBS; s++) prev_run[s] = obs_on_of(s);
    prev_obs_valid = res.obs_valid;
    prev_res_work = pm.res_work;
    prev_res_busy = pm.res_busy;
    prev_en_res = pm.en_res;

    // the power manager's enable register and park states
    en_res_q = (rst_n !== 1'b1) || (cfg.res_on != '0) || (pm.res_busy === 1'b1) ||
        (((cfg.sensorless & cfg.axis_enable) != '0) && (pm.parked !== 1'b1));
    res_on_history = {res_on_history[2:0], (rst_n !== 1'b1) || (cfg.res_on != '0)};
    if (rst_n !== 1'b1) begin
      park_state = PARK_RUN;
      park_guard = 0;
    end else begin
      case (park_state)
        PARK_RUN: begin
          park_guard = 0;
          if (tb_park_request) park_state = PARK_STOP;
        end
        PARK_STOP: begin
          if (!tb_park_request) begin
            park_state = PARK_RUN;
          end else if (park_guard >= 1 && pm.res_work === 1'b0) begin
            park_state = PARK_PARKED;
            park_guard = 0;
            parked_from = cycle + 1;
          end else if (park_guard < 1) begin
            park_guard++;
          end
        end
        PARK_PARKED: if (!tb_park_request) park_state = PARK_WAKE;
        PARK_WAKE: begin
          if (park_guard >= 1) begin
            park_state = PARK_RUN;
            park_guard = 0;
          end else begin
            park_guard++;
          end
        end
      endcase
    end
    prev2_running = prev_running;
    prev_running = running_on;
    prev_phase_running = running;
    started = 1'b1;
    prev_exc = exc;
    prev_tick = res.tick;
  endtask

  always @(posedge clk) begin
    monitor();
    cycle++;
    if (cycle >= watchdog_limit) begin
      $display("TEST FAILED %s (watchdog at cycle %0d, %0d updates, %0d errors)", test_name, cycle,
               total_updates, errors);
      $error("watchdog");
      $finish;
    end
    ->monitor_done;
  end

  // test helpers; the tests read the unit only through the values the monitor sampled, because
  // they resume in the clock edge's time step, where a simulator may already show the new values
  task automatic wait_cycles(input longint count);
    repeat (count) @(monitor_done);
  endtask

  function automatic sid_word_t set_word(input int osr, input int delay);
    sid_word_t word;
    word = '0;
    word[RES_SET_OSR_LSB+:OSR_W] = OSR_W'(osr);
    word[RES_SET_DELAY_LSB+:RES_DELAY_W] = RES_DELAY_W'(delay);
    return word;
  endfunction

  function automatic sid_word_t track_word(input int err_limit, input int valid_count);
    return {8'd0, 8'(valid_count), 16'(err_limit)};
  endfunction

  task automatic core_reset(input int length);
    tb_rst_n = 1'b0;
    wait_cycles(length);
    tb_rst_n = 1'b1;
    wait_cycles(1);
  endtask

  // idle bench, every resolver off, steady sources
  task automatic setup(input int period, input int div);
    tb_on = '0;
    tb_div = div;
    tb_period = RES_PERIOD_W'(period);
    tb_period_shadow = RES_PERIOD_W'(period);
    tb_ampl = 16'h4000;
    tb_pending = 1'b0;
    tb_channel_fault = '0;
    tb_run = '0;
    tb_gated = 1'b0;
    tb_park_request = 1'b0;
    tb_sensorless = '1;
    tb_axis_enable = '1;
    en_res_q = 1'b1;
    park_state = PARK_RUN;
    park_guard = 0;
    parked_from = -1;
    res_on_history = '1;
    obs_plan.delete();
    for (int s = 0; s < NUM_OBS; s++) begin
      tb_obs_cfg[s][RES_CFG_KP] = {11'd0, 5'd0, 16'h8000};
      tb_obs_cfg[s][RES_CFG_KI] = {11'd0, 5'd6, 16'h8000};
      tb_obs_cfg[s][RES_CFG_MAG] = {16'h2000, 16'h0010};
      tb_obs_cfg[s][RES_CFG_DC] = '0;
      tb_obs_cfg[s][RES_CFG_TRACK] = track_word(16'h0800, 3);
      tb_obs_cfg[s][RES_CFG_ACQ] = '0;
      tb_obs_cfg[s][RES_CFG_SPEED] = 32'h7FFF_FFFF;
      tb_obs_cfg[s][RES_CFG_SPEED+1] = '0;
      obs_angle[s] = 0.3 + 0.2 * s;
      obs_speed[s] = (s % 2 == 0) ? 2.0e-7 : -1.5e-7;
      obs_mag[s] = 200000.0;
    end
    for (int r = 0; r < NUM_RES; r++) begin
      tb_set[r] = set_word(64, 500 + 300 * r);
      tb_set_shadow[r] = tb_set[r];
      tb_cfg[r][RES_CFG_KP] = {11'd0, 5'd0, 16'h8000};
      tb_cfg[r][RES_CFG_KI] = {11'd0, 5'd6, 16'h8000};
      tb_cfg[r][RES_CFG_MAG] = {16'h2000, 16'h0040};
      tb_cfg[r][RES_CFG_DC] = 32'(16'h0100) | (32'd1 << RES_DC_RAIL_CHECK);
      tb_cfg[r][RES_CFG_TRACK] = track_word(16'h0800, 3);
      tb_cfg[r][RES_CFG_ACQ] = '0;
      tb_cfg[r][RES_CFG_SPEED] = 32'h7FFF_FFFF;
      tb_cfg[r][RES_CFG_SPEED+1] = '0;
      src_angle[r] = 0.1 + 0.17 * r;
      src_speed[r] = (r % 2 == 0) ? 4.0e-7 : -3.0e-7;
      src_ampl[r] = 1048576.0;
      src_dc_sin[r] = 0;
      src_dc_cos[r] = 0;
      src_settled[r] = 1'b1;
      src_rail[r] = 2'b00;
      src_random[r] = 1'b0;
    end
    core_reset(4);
  endtask

  task automatic commit_set(input int period);
    tb_period_shadow = RES_PERIOD_W'(period);
    tb_pending = 1'b1;
    while (tb_pending) wait_cycles(1);
  endtask

  task automatic wait_updates(input int r, input longint count, input longint limit);
    longint target;
    longint start;
    target = upd_count[r] + count;
    start  = cycle;
    while (upd_count[r] < target && cycle - start < limit) wait_cycles(1);
    if (upd_count[r] < target) fail($sformatf("resolver %0d: no update for %0d cycles", r, limit));
  endtask

  // after the update of a negative peak, so that the next samples are made with the new source
  // and a change of the source does not fall between the two peaks of a DC check
  task automatic after_update(input int r);
    wait_updates(r, 1, 200_000);
    if (!last_negative[r]) wait_updates(r, 1, 200_000);
    wait_cycles(2);
  endtask

  task automatic wait_valid(input int r, input bit value, input longint limit);
    longint start;
    start = cycle;
    while (prev_av[r] !== value && cycle - start < limit) wait_cycles(1);
    if (prev_av[r] !== value) begin
      fail($sformatf("resolver %0d: VALID not %b after %0d cycles", r, value, limit));
    end
  endtask

  // a fault condition on a valid resolver: the bit comes at an update, the loop restarts and
  // reacquires once the condition is gone
  task automatic expect_fault(input int r, input int bit_index, input string name);
    longint events_before;
    events_before = fault_events[r];
    model_bits_seen[r] = '0;
    wait_updates(r, 3, 400_000);
    wait_cycles(3);
    if (!model_bits_seen[r][bit_index])
      fail($sformatf("%s: the injected condition raised no %s", name, name));
    if (fault_events[r] == events_before) fail($sformatf("%s: no evt_res_fault", name));
    $display("%s: fault bits 0x%02h raised on resolver %0d", name, model_bits_seen[r], r);
  endtask

  task automatic expect_no_fault(input int r, input int bit_index, input string name);
    longint events_before;
    events_before = fault_events[r];
    model_bits_seen[r] = '0;
    wait_updates(r, 4, 400_000);
    wait_cycles(3);
    if (model_bits_seen[r][bit_index] || fault_events[r] != events_before) begin
      fail($sformatf(
           "%s with its limit 0: fault raised (model bits 0x%02h, %0d events)",
           name,
           model_bits_seen[r],
           fault_events[r] - events_before
           ));
    end
  endtask

  task automatic reacquire(input int r);
    wait_valid(r, 1'b1, 400_000);
    wait_updates(r, 1, 200_000);
  endtask

  // tests
  task automatic test_track_random();
    longint target;
    int next_commit;
    target = 10000;
    void'($value$plusargs("updates=%d", target));
    setup(20000, 20);
    for (int r = 0; r < 4; r++) begin
      tb_cfg[r][RES_CFG_MAG] = '0;
      tb_cfg[r][RES_CFG_DC] = '0;
      tb_cfg[r][RES_CFG_TRACK] = track_word(16'hFFFF, $urandom_range(4, 1));
      tb_cfg[r][RES_CFG_SPEED] = '0;
      tb_set[r] = set_word($urandom_range(256, 16), $urandom_range(4999));
      tb_set_shadow[r] = tb_set[r];
      src_random[r] = 1'b1;
      src_angle[r] = urand();
      src_speed[r] = 0.0;
    end
    tb_on = 4'b1111;
    next_commit = 40;
    while (total_updates < target) begin
      wait_cycles(500);
      if (total_updates >= next_commit) begin
        automatic int period = 2 * $urandom_range(12000, 10000);
        next_commit += 40 + $urandom_range(40);
        tb_div = $urandom_range(26, 16);
        for (int r = 0; r < 4; r++) begin
          tb_set_shadow[r] = set_word($urandom_range(256, 16), $urandom_range(period / 4 - 1));
        end
        commit_set(period);
      end
    end
    $display("rdc_track_random: %0d updates, %0d judged, %0d not judged, %0d applies",
             total_updates, compared, uncertain_count, apply_count);
    $display("rdc_track_random: %0d stamps skipped because a mark of the old set was still due",
             stamp_skips);
    $display("rdc_track_random: largest psi error %0.3f LSB of 2^-16 turn (limit 2)", psi_err_max);
    $display("rdc_track_random: largest theta' error %0.3f LSB of 2^-16 turn (limit 2)",
             theta_err_max);
    $display("rdc_track_random: largest omega' error %0.3f LSB of 2^-32 turn per cycle (limit 2)",
             omega_err_max);
    $display("rdc_track_random: largest M error %0.3f of its tolerance M/4096 + 4", mag_err_max);
    if (compared < target * 8 / 10) fail("fewer than 80% of the updates judged");
  endtask

  task automatic test_acquire();
    longint valid_before;
    setup(20000, 20);
    tb_cfg[0][RES_CFG_TRACK] = track_word(16'h0400, 5);
    src_speed[0] = 2.0e-7;
    src_speed[1] = -2.0e-7;
    tb_on = 8'b0000_0001;

    // first update initializes, VALID at the fifth good update
    wait_valid(0, 1'b1, 200_000);
    wait_cycles(2);
    $display("rdc_acquire: VALID after %0d updates (VALID_COUNT 5)", upd_count[0]);
    if (upd_count[0] != 5) fail($sformatf("VALID after %0d updates, expected 5", upd_count[0]));
    if (valid_events[0] != 1)
      fail($sformatf("%0d evt_res_valid pulses, expected 1", valid_events[0]));

    // a bad update during acquisition breaks the run without a fault
    tb_on = '0;
    wait_cycles(3);
    if (prev_av[0] !== 1'b0) fail("VALID kept after turn-off");
    if (fault_events[0] != 0) fail("turn-off raised a fault");
    tb_cfg[0][RES_CFG_TRACK] = track_word(16'h0400, 6);
    valid_before = upd_count[0];
    tb_on = 8'b0000_0001;
    wait_updates(0, 2, 100_000);
    wait_cycles(2);
    model_bits_seen[0] = '0;
    src_angle[0] += 0.025;
    wait_valid(0, 1'b1, 400_000);
    $display("rdc_acquire: VALID at update %0d after a broken run (model %0d)",
             upd_count[0] - valid_before, valid_at_update[0]);
    if (fault_events[0] != 0) fail("a bad update during acquisition raised a fault");

    // acquisition time-out
    tb_on = '0;
    wait_cycles(3);
    tb_cfg[0][RES_CFG_TRACK] = track_word(16'h0400, 8);
    tb_cfg[0][RES_CFG_ACQ] = 32'd4;
    tb_on = 8'b0000_0001;
    model_bits_seen[0] = '0;
    wait_updates(0, 9, 400_000);
    if (!model_bits_seen[0][RES_FAULT_ACQ]) fail("no ACQ fault expected by the model");
    $display("rdc_acquire: %0d fault events with ACQ_LIMIT 4 and VALID_COUNT 8 in 9 updates",
             fault_events[0]);
    if (fault_events[0] != 2)
      fail($sformatf("%0d ACQ faults in 9 updates, expected 2", fault_events[0]));
    tb_cfg[0][RES_CFG_ACQ] = '0;
    wait_valid(0, 1'b1, 400_000);

    // apply keeps the state; the resolver turns, so a restart would show in theta'
    wait_cycles(3);
    valid_before = valid_events[0];
    if (verbose)
      $display(
          "cycle %0d: apply phase starts, %0d VALID events, av %b", cycle, valid_before, prev_av[0]
      );
    for (int r = 0; r < NUM_RES; r++) tb_set_shadow[r] = set_word(50, 1500);
    commit_set(24000);
    wait_updates(0, 6, 400_000);
    if (valid_events[0] != valid_before || prev_av[0] !== 1'b1) fail("apply changed VALID");
    for (int r = 0; r < NUM_RES; r++) tb_set_shadow[r] = set_word(100, 300);
    commit_set(20000);
    wait_updates(0, 4, 400_000);
    if (valid_events[0] != valid_before || prev_av[0] !== 1'b1) fail("apply changed VALID");
    $display("rdc_acquire: %0d applies, %0d stamps skipped", apply_count, stamp_skips);

    // turn-off clears VALID with no fault, the host applies while nothing is on
    valid_before = fault_events[0];
    tb_on = '0;
    wait_cycles(3);
    if (prev_av[0] !== 1'b0 || fault_events[0] != valid_before) fail("turn-off");
    for (int r = 0; r < NUM_RES; r++) tb_set_shadow[r] = set_word(64, 700);
    commit_set(30000);
    tb_on = 8'b0000_0010;
    wait_valid(1, 1'b1, 400_000);
    wait_updates(1, 3, 400_000);
    $display("rdc_acquire: evt_res_valid pulses %0d, fault events %0d",
             valid_events[0] + valid_events[1], fault_events[0] + fault_events[1]);
  endtask

  task automatic test_checks();
    longint events_before;
    setup(20000, 20);
    tb_cfg[0][RES_CFG_MAG] = {16'h2000, 16'h0040};
    tb_on = 8'b0000_0011;
    reacquire(0);

    // magnitude
    after_update(0);
    src_ampl[0] = 8192.0;
    expect_fault(0, RES_FAULT_MAG_LOW, "MAG_LOW");
    src_ampl[0] = 1048576.0;
    reacquire(0);
    after_update(0);
    src_ampl[0] = 4194304.0;
    expect_fault(0, RES_FAULT_MAG_HIGH, "MAG_HIGH");
    src_ampl[0] = 1048576.0;
    reacquire(0);

    // rail, either channel
    after_update(0);
    src_rail[0] = 2'b01;
    expect_fault(0, RES_FAULT_RAIL, "RAIL");
    src_rail[0] = 2'b00;
    reacquire(0);
    after_update(0);
    src_rail[0] = 2'b10;
    expect_fault(0, RES_FAULT_RAIL, "RAIL");
    src_rail[0] = 2'b00;
    reacquire(0);

    // DC level of a positive and negative pair, sine up and cosine down
    after_update(0);
    src_dc_sin[0] = 100000;
    expect_fault(0, RES_FAULT_DC, "DC");
    src_dc_sin[0] = 0;
    reacquire(0);
    after_update(0);
    src_dc_cos[0] = -110000;
    expect_fault(0, RES_FAULT_DC, "DC");
    src_dc_cos[0] = 0;
    reacquire(0);

    // a level past the range of RES_DC_ST, which saturates
    after_update(0);
    src_dc_sin[0] = 9_000_000;
    expect_fault(0, RES_FAULT_DC, "DC");
    src_dc_sin[0] = 0;
    reacquire(0);
    if (dc_saturated == 0) fail("DC: no saturated RES_DC_ST half");

    // tracking error once valid
    after_update(0);
    src_angle[0] += 0.25;
    expect_fault(0, RES_FAULT_TRACK, "TRACK");
    reacquire(0);

    // speed
    after_update(0);
    tb_cfg[0][RES_CFG_SPEED] = 32'd1000;
    expect_fault(0, RES_FAULT_SPEED, "SPEED");
    tb_cfg[0][RES_CFG_SPEED] = 32'h7FFF_FFFF;
    reacquire(0);

    // acquisition time-out
    tb_cfg[0][RES_CFG_TRACK] = track_word(16'h0800, 20);
    tb_cfg[0][RES_CFG_ACQ]   = 32'd2;
    after_update(0);
    src_angle[0] += 0.25;
    expect_fault(0, RES_FAULT_TRACK, "TRACK");
    expect_fault(0, RES_FAULT_ACQ, "ACQ");
    tb_cfg[0][RES_CFG_ACQ]   = '0;
    tb_cfg[0][RES_CFG_TRACK] = track_word(16'h0800, 3);
    reacquire(0);

    // channel fault as a level between two updates
    after_update(0);
    wait_cycles(100);
    tb_channel_fault[0] = 1'b1;
    wait_cycles(300);
    tb_channel_fault[0] = 1'b0;
    wait_cycles(10);
    if (prev_av[0] !== 1'b0) fail("CHANNEL: VALID kept");
    reacquire(0);
    if (prev_av[1] !== 1'b1) fail("resolver 1 lost VALID by the faults of resolver 0");

    // channel fault held over two updates, each of which carries CHANNEL and initializes the loop
    after_update(0);
    wait_cycles(100);
    tb_channel_fault[0] = 1'b1;
    model_bits_seen[0]  = '0;
    wait_updates(0, 2, 400_000);
    wait_cycles(3);
    tb_channel_fault[0] = 1'b0;
    if (!model_bits_seen[0][RES_FAULT_CHANNEL]) fail("CHANNEL: no update under the channel fault");
    reacquire(0);

    // channel fault rising in the cycle of an update, timed by the latency of the update before
    after_update(0);
    begin
      automatic longint arrival = -1;
      automatic longint meets_before = chan_meets;
      while (arrival < 0) begin
        foreach (bank_queue[i]) if (bank_queue[i].r == 0) arrival = bank_queue[i].cycle;
        if (arrival < 0) wait_cycles(1);
      end
      while (cycle < arrival + last_latency[0]) wait_cycles(1);
      tb_channel_fault[0] = 1'b1;
      wait_cycles(20);
      tb_channel_fault[0] = 1'b0;
      if (chan_meets == meets_before) fail("CHANNEL: the fault did not rise in the update cycle");
    end
    reacquire(0);

    // a limit of 0 disables its check
    tb_cfg[0][RES_CFG_MAG] = {16'h0000, 16'h0000};
    after_update(0);
    src_ampl[0] = 4194304.0;
    expect_no_fault(0, RES_FAULT_MAG_HIGH, "MAG_HIGH");
    src_ampl[0] = 5000.0;
    expect_no_fault(0, RES_FAULT_MAG_LOW, "MAG_LOW");
    src_ampl[0] = 1048576.0;
    tb_cfg[0][RES_CFG_DC] = 32'(16'h0000) | (32'd0 << RES_DC_RAIL_CHECK);
    tb_cfg[0][RES_CFG_TRACK] = track_word(16'h2000, 3);
    after_update(0);
    src_rail[0]   = 2'b11;
    src_dc_sin[0] = 200000;
    expect_no_fault(0, RES_FAULT_DC, "DC and RAIL_CHECK");
    src_rail[0] = 2'b00;
    src_dc_sin[0] = 0;
    tb_cfg[0][RES_CFG_TRACK] = track_word(16'h0800, 3);
    tb_cfg[0][RES_CFG_SPEED] = '0;
    after_update(0);
    expect_no_fault(0, RES_FAULT_SPEED, "SPEED");
    tb_cfg[0][RES_CFG_TRACK] = track_word(16'h0000, 3);
    after_update(0);
    src_angle[0] += 0.25;
    expect_no_fault(0, RES_FAULT_TRACK, "TRACK");
    if (prev_av[0] !== 1'b1) fail("TRACK with its limit 0: VALID lost");

    // a channel fault already present at the turn-on and after a core reset counts as rising
    tb_on = 8'b0000_0010;
    wait_cycles(5);
    tb_channel_fault[0] = 1'b1;
    wait_cycles(5);
    events_before = fault_events[0];
    tb_on = 8'b0000_0011;
    wait_cycles(5);
    if (fault_events[0] != events_before + 1) fail("CHANNEL: no event at the turn-on");
    core_reset(2);
    wait_cycles(5);
    if (fault_events[0] != events_before + 2) fail("CHANNEL: no event after the core reset");
    tb_channel_fault[0] = 1'b0;
    reacquire(0);

    // turn-off with the fault level latched: an off resolver has no fault level
    after_update(0);
    src_ampl[0] = 8192.0;
    tb_cfg[0][RES_CFG_MAG] = {16'h2000, 16'h0040};
    wait_updates(0, 1, 400_000);
    wait_cycles(5);
    if (prev_fault[0] !== 1'b1) fail("MAG_LOW: no fault level before the turn-off");
    tb_on = 8'b0000_0010;
    wait_cycles(5);
    src_ampl[0] = 1048576.0;
    tb_on = 8'b0000_0011;
    reacquire(0);

    $display(
        "rdc_checks: fault events %0d on resolver 0, %0d on resolver 1; fault level %0d cycles",
        fault_events[0], fault_events[1], level_cycles[0]);
    $display(
        "rdc_checks: %0d saturated halves of RES_DC_ST, %0d updates in the cycle a channel fault rose",
        dc_saturated, chan_meets);
    if (fault_events[1] != 0) fail("resolver 1 raised faults");
  endtask

  task automatic test_queue();
    longint count_before;
    setup(20000, 20);
    for (int r = 0; r < 4; r++) begin
      tb_set[r] = set_word(64, 100 + 1000 * r);
      tb_set_shadow[r] = tb_set[r];
    end
    tb_on = 8'b0000_1111;
    wait_updates(3, 8, 400_000);
    $display("rdc_queue: lone update latency max %0d cycles over %0d updates (limit %0d)",
             lone_latency_max, lone_count, LONE_LIMIT);
    if (lone_count < 20) fail("too few lone updates");

    // four coincident marks
    for (int r = 0; r < 4; r++) tb_set_shadow[r] = set_word(64, 1000);
    commit_set(20000);
    wait_updates(3, 8, 400_000);
    $display(
        "rdc_queue: last of four coincident updates max %0d cycles over %0d bursts (limit %0d)",
        four_latency_max, four_count, FOUR_LIMIT);
    if (four_count < 6) fail("too few bursts of four");

    // resolver 3 turns off while its sample waits behind three others
    while (queue.size() < 4) wait_cycles(1);
    tb_on = 8'b0000_0111;
    count_before = upd_count[3];
    wait_cycles(400);
    if (upd_count[3] != count_before) fail("resolver 3 updated after it turned off");
    if (queue.size() != 0) fail("samples left in the queue");
    tb_on = 8'b0000_1111;
    wait_updates(3, 6, 400_000);
    $display("rdc_queue: largest latency %0d cycles, %0d updates", latency_max, total_updates);
  endtask

  task automatic test_skip();
    longint skip_bursts;
    int lone_before;
    setup(20000, 20);
    for (int r = 0; r < 4; r++) begin
      tb_set[r] = set_word(64, 1000);
      tb_set_shadow[r] = tb_set[r];
    end
    tb_on = 8'b0000_1111;
    for (int r = 0; r < 4; r++) reacquire(r);

    // three skips ahead of resolver 3 cost no time
    after_update(3);
    lone_before = lone_count;
    for (int r = 0; r < 3; r++) src_settled[r] = 1'b0;
    wait_updates(3, 4, 400_000);
    $display(
        "rdc_skip: resolver 3 behind three skips: %0d lone updates, latency max %0d (limit %0d)",
        lone_count - lone_before, lone_latency_max, LONE_LIMIT);
    if (lone_count - lone_before < 3) fail("the updates behind skips waited for them");

    // a run of skips, dt spans them
    for (int r = 0; r < 3; r++) src_settled[r] = 1'b1;
    after_update(0);
    src_settled[0] = 1'b0;
    wait_updates(3, 4, 400_000);
    src_settled[0] = 1'b1;
    wait_updates(0, 1, 400_000);
    wait_cycles(1);
    $display("rdc_skip: dt of the update after the skips %0d cycles (period 20000)", last_dt[0]);
    if (last_dt[0] < 20000) fail("the update after the skips did not span them");
    if (prev_av !== 8'b0000_1111) fail("skips changed VALID");
    for (int r = 0; r < 4; r++) if (fault_events[r] != 0) fail("skips raised a fault");
  endtask

  // one apply that moves D from old_delay to new_delay, and the stamps it should cost
  task automatic shorten_delay(input int new_delay, input longint skips);
    longint skips_before;
    skips_before = stamp_skips;
    for (int r = 0; r < NUM_RES; r++) tb_set_shadow[r] = set_word(200, new_delay);
    commit_set(24000);
    wait_updates(0, 3, 200_000);
    $display("rdc_stamp_meet: D %0d, %0d stamps skipped (expected %0d)", new_delay,
             stamp_skips - skips_before, skips);
    if (stamp_skips - skips_before != skips) fail("stamp skips after the apply");
    if (prev_av[0] !== 1'b1) fail("the apply or the skipped stamp cleared VALID");
  endtask

  // 3 x OSR x DIV equals the period, so every mark comes in the cycle of the next stamp; after an
  // apply that shortens D by two the new stamp comes one cycle before the due mark, by one it
  // comes in the mark's own cycle
  task automatic test_stamp_meet();
    setup(24000, 40);
    for (int r = 0; r < NUM_RES; r++) begin
      tb_set[r] = set_word(200, 1000);
      tb_set_shadow[r] = tb_set[r];
    end
    tb_on = 8'b0000_0001;
    reacquire(0);
    shorten_delay(998, 1);
    shorten_delay(997, 0);
    shorten_delay(995, 1);
    shorten_delay(995, 0);
    shorten_delay(1000, 0);
    if (fault_events[0] != 0) fail("the skipped stamps raised a fault");
  endtask

  // A DC level holds the fault level up to a negative-peak update whose DC check passes. The level
  // is watched in every cycle: one open winding gives exactly one rising edge.
  int fault_rises;
  bit fault_watch;
  bit fault_watch_prev;

  always @(monitor_done) begin
    if (fault_watch && prev_fault[0] === 1'b1 && !fault_watch_prev) fault_rises++;
    fault_watch_prev = (prev_fault[0] === 1'b1);
  end

  task automatic wait_level(input bit value, input longint limit);
    longint start;
    start = cycle;
    while (prev_fault[0] !== value && cycle - start < limit) wait_cycles(1);
    if (prev_fault[0] !== value)
      fail($sformatf("fault level not %b after %0d cycles", value, limit));
  endtask

  task automatic test_dc_hold();
    longint updates_before;
    setup(20000, 20);
    tb_on = 8'b0000_0011;
    reacquire(0);

    // a lasting DC level: one trip, the level high over every positive-peak update
    after_update(0);
    fault_rises = 0;
    fault_watch_prev = 1'b0;
    fault_watch = 1'b1;
    src_dc_sin[0] = 100000;
    wait_level(1'b1, 50_000);
    updates_before = upd_count[0];
    while (upd_count[0] < updates_before + 8) begin
      wait_cycles(1);
      if (prev_fault[0] !== 1'b1) begin
        fail("DC: fault level fell while the DC level lasted");
        break;
      end
    end
    $display("rdc_dc_hold: %0d rising edges of the fault level over %0d updates with the DC level",
             fault_rises, upd_count[0] - updates_before + 1);
    if (fault_rises != 1) fail($sformatf("DC: %0d trips, expected 1", fault_rises));

    // the level falls only after a negative-peak update with a passing DC check
    after_update(0);
    src_dc_sin[0]  = 0;
    updates_before = upd_count[0];
    wait_level(1'b0, 50_000);
    $display("rdc_dc_hold: level fell %0d updates after the DC level went, at a %s peak",
             upd_count[0] - updates_before, last_negative[0] ? "negative" : "positive");
    if (!last_negative[0]) fail("DC: the level fell at a positive-peak update");
    if (upd_count[0] - updates_before != 2) fail("DC: the level did not fall at the first pair");
    if (fault_rises != 1) fail("DC: the level rose again");
    reacquire(0);

    // a skipped positive peak leaves the next negative update without a DC check
    after_update(0);
    src_dc_cos[0] = -100000;
    wait_level(1'b1, 50_000);
    after_update(0);
    src_dc_cos[0] = 0;
    begin
      automatic longint marks_before = mark_count[0];
      src_settled[0] = 1'b0;
      while (mark_count[0] == marks_before) wait_cycles(1);
      src_settled[0] = 1'b1;
    end
    updates_before = upd_count[0];
    wait_level(1'b0, 100_000);
    $display("rdc_dc_hold: after a skipped positive peak the level fell %0d updates later",
             upd_count[0] - updates_before);
    if (upd_count[0] - updates_before != 3) fail("DC: a negative update without a pair released");
    if (fault_rises != 2)
      fail($sformatf("DC: %0d trips after two faults, expected 2", fault_rises));
    reacquire(0);

    // a DC_LIMIT of 0 makes the next pair pass
    after_update(0);
    src_dc_sin[0] = 100000;
    wait_level(1'b1, 50_000);
    after_update(0);
    tb_cfg[0][RES_CFG_DC] = '0;
    updates_before = upd_count[0];
    wait_level(1'b0, 50_000);
    if (upd_count[0] - updates_before != 2) fail("DC: DC_LIMIT 0 did not release at the next pair");
    src_dc_sin[0] = 0;
    tb_cfg[0][RES_CFG_DC] = 32'(16'h0100) | (32'd1 << RES_DC_RAIL_CHECK);
    reacquire(0);

    // a turn-off clears the held level
    after_update(0);
    src_dc_sin[0] = 100000;
    wait_level(1'b1, 50_000);
    tb_on = 8'b0000_0010;
    wait_cycles(2);
    src_dc_sin[0] = 0;
    if (prev_fault[0] !== 1'b0) fail("DC: level kept by a resolver that is off");
    tb_on = 8'b0000_0011;
    reacquire(0);
    wait_updates(0, 2, 100_000);
    if (prev_fault[0] !== 1'b0) fail("DC: the held level came back after the turn-off");
    fault_watch = 1'b0;
    if (fault_events[1] != 0) fail("resolver 1 raised faults");
  endtask

  // A peak before the turn-on gives no stamp and no mark, even with its stamp after the turn-on.
  // The marks are checked strictly by the monitor; here the first stamp is checked as well.
  task automatic test_first_mark();
    int offsets[$];
    longint period;
    period = 20000;
    setup(20000, 20);
    for (int r = 0; r < NUM_RES; r++) begin
      tb_set[r] = set_word(64, 4000);
      tb_set_shadow[r] = tb_set[r];
    end
    tb_on = 8'b0000_0010;
    wait_updates(1, 2, 100_000);
    offsets = '{-1, 0, 1, 2, 1999, 3998, 3999, 4000, 4001, 9999, 10000, 10001};
    foreach (offsets[k]) begin
      automatic longint peak;
      automatic longint turn_on;
      automatic longint first_peak;
      automatic longint stamp;
      tb_on = 8'b0000_0010;
      wait_cycles(3);
      while (last_peak < 0 || exc_x != period / 4) wait_cycles(1);
      peak = cycle - 1 + period;
      turn_on = peak + offsets[k];
      while (cycle < turn_on) wait_cycles(1);
      tb_on = 8'b0000_0011;
      wait_updates(0, 1, 100_000);
      first_peak = peak;
      while (first_peak < turn_on) first_peak += period / 2;
      stamp = last_update_cycle[0] - longint'(last_age[0]);
      $display(
          "rdc_first_mark: turned on %0d cycles from the peak: first stamp %0d cycles after the peak",
          offsets[k], stamp - peak);
      if (stamp != first_peak + 4000) begin
        fail($sformatf(
             "turned on %0d cycles from the peak: first stamp of the peak %0d, expected %0d",
             offsets[k],
             stamp - 4000 - peak,
             first_peak - peak
             ));
      end
    end
  endtask

  // observer entries: one cycle of the interface can carry one entry
  bit obs_cycle_taken[longint];
  longint obs_last_stamp[NUM_OBS];
  longint obs_last_plan[NUM_OBS];

  function automatic longint free_obs_cycle(input longint at);
    longint slot_cycle;
    slot_cycle = at;
    while (obs_cycle_taken.exists(slot_cycle)) slot_cycle++;
    obs_cycle_taken[slot_cycle] = 1'b1;
    return slot_cycle;
  endfunction

  // An entry at or after cycle at, behind the entries planned for its slot, with an age that keeps
  // the slot's stamps rising as the datapath's do.
  function automatic longint plan_obs_after(input int s, input longint at, input int age_max);
    longint when;
    longint room;
    int age;
    when = free_obs_cycle((at > obs_last_plan[s]) ? at : obs_last_plan[s] + 1);
    obs_last_plan[s] = when;
    room = when - obs_last_stamp[s] - 1;
    age = (room < 0) ? 0 : $urandom_range((room < age_max) ? int'(room) : age_max);
    obs_last_stamp[s] = when - age;
    plan_obs(s, when, age);
    return when;
  endfunction

  // the cycle of the next valid of four coincident resolver samples
  task automatic wait_burst(output longint at);
    at = -1;
    while (at < 0) begin
      foreach (bank_queue[i]) begin
        automatic int same = 0;
        foreach (bank_queue[j]) if (bank_queue[j].cycle == bank_queue[i].cycle) same++;
        if (same == 4 && bank_queue[i].cycle > cycle + 1) at = bank_queue[i].cycle;
      end
      if (at < 0) wait_cycles(1);
    end
  endtask

  task automatic test_obs_alone();
    longint when;
    setup(20000, 20);
    tb_run = 4'b0001;

    // lone entries of slot 0 until VALID
    for (int k = 0; k < 12; k++) begin
      void'(plan_obs_after(0, cycle + 5, 200));
      wait_cycles(1000);
    end
    if (prev_obs_valid[0] !== 1'b1) fail("slot 0 not VALID after 12 updates");

    // a saturated age
    wait_cycles(70_000);
    when = free_obs_cycle(cycle + 5);
    obs_last_stamp[0] = when - 65535;
    plan_obs(0, when, 65535);
    wait_cycles(1000);
    if (last_age[NUM_RES] != 65535) fail("age of an entry with age 65535 not saturated");

    // every slot, one entry at a time
    tb_run = 4'b1111;
    for (int k = 0; k < 120; k++) begin
      void'(plan_obs_after(k % NUM_OBS, cycle + 5, 100));
      wait_cycles(250);
    end

    // four slots in four consecutive cycles, each waiting for the ones before
    for (int k = 0; k < 20; k++) begin
      for (int s = 0; s < NUM_OBS; s++) void'(plan_obs_after(s, cycle + 5 + s, 50));
      wait_cycles(1500);
    end

    // the corners of the sample range, with the magnitude window and the tracking check open
    tb_obs_cfg[1][RES_CFG_MAG]   = '0;
    tb_obs_cfg[1][RES_CFG_TRACK] = track_word(16'h0000, 3);
    plan_obs_raw(1, free_obs_cycle(cycle + 5), 32'sh8000_0000, 32'sh8000_0000, 0);
    wait_cycles(100);
    plan_obs_raw(1, free_obs_cycle(cycle + 5), 32'sh7FFF_FFFF, 32'sh8000_0000, 0);
    wait_cycles(100);
    plan_obs_raw(1, free_obs_cycle(cycle + 5), 32'sh0000_1000, 32'sh7FFF_FFFF, 0);
    wait_cycles(100);
    obs_last_stamp[1] = cycle;
    for (int s = 0; s < NUM_OBS; s++) begin
      if (prev_obs_valid[s] !== 1'b1) fail($sformatf("slot %0d not VALID", s));
    end
    $display(
        "rdc_obs_alone: %0d observer updates, lone update latency max %0d cycles over %0d (limit %0d)",
        obs_updates, obs_lone_max, obs_lone_count, LONE_LIMIT);
    if (obs_lone_count < 100) fail("too few lone observer updates");
  endtask

  task automatic test_obs_mixed();
    longint at;
    setup(20000, 20);
    for (int r = 0; r < 4; r++) begin
      tb_set[r] = set_word(64, 1000);
      tb_set_shadow[r] = tb_set[r];
    end
    tb_on  = 8'b0000_1111;
    tb_run = 4'b1111;

    // an observer entry in the cycle of four coincident resolver samples
    for (int k = 0; k < 12; k++) begin
      wait_burst(at);
      when_planned(k % NUM_OBS, at);
      wait_cycles(300);
    end
    $display(
        "rdc_obs_mixed: observer entry behind four resolver samples: max %0d cycles over %0d (limit %0d)",
        obs_five_max, obs_five_count, FOUR_LIMIT);
    if (obs_five_count < 10) fail("too few observer entries behind four resolver samples");

    // staggered resolvers and observer entries at random
    for (int r = 0; r < 4; r++) tb_set_shadow[r] = set_word(64, 100 + 1100 * r);
    commit_set(20000);
    for (int k = 0; k < 600; k++) begin
      void'(plan_obs_after($urandom_range(NUM_OBS - 1), cycle + 2 + $urandom_range(20), 200));
      wait_cycles($urandom_range(150, 10));
    end
    wait_cycles(500);
    $display("rdc_obs_mixed: %0d observer and %0d resolver updates, %0d entries replaced",
             obs_updates, total_updates - obs_updates, obs_replaced);
    $display(
        "rdc_obs_mixed: largest latency %0d cycles (limit %0d), lone observer %0d, last of four resolvers %0d",
        latency_max, QUEUE_LIMIT, obs_lone_max, four_latency_max);

    // Four observer entries within the first job of four coincident resolver samples leave seven
    // entries waiting, so the last one takes the seventh place of the queue.
    for (int r = 0; r < 4; r++) tb_set_shadow[r] = set_word(64, 1000);
    commit_set(20000);
    for (int k = 0; k < 8; k++) begin
      int waiting;
      wait_burst(at);
      for (int s = 0; s < NUM_OBS; s++) when_planned(s, at + 2 + 3 * s + k % 3);
      wait_cycles(at - cycle + 16);
      waiting = 0;
      foreach (queue[i]) if (!queue[i].started && queue[i].drop < 0) waiting++;
      if (waiting == 7) full_queue_count++;
      else fail($sformatf("bench: %0d entries waiting behind the first job, not 7", waiting));
      wait_cycles(400);
    end
    $display("rdc_obs_mixed: seven entries waiting in %0d bursts, largest latency %0d cycles",
             full_queue_count, latency_max);
  endtask

  // The scan checks source s in every cycle c after the reset with c mod NUM_SRC = s, and a job
  // loads the mark in its second cycle after the start. A job started in the cycle after the first
  // check that finds the last used stamp 2^24 cycles old takes the saturated dt, one started two
  // cycles before that check takes the stamp difference. Slots 0, 2 and 3 take the first case at
  // different phases of the scan, slot 1 the second.
  localparam longint STALE_AGE = longint'(1) << 24;
  localparam int STALE_ENTRY_AGE = 5000;

  task automatic test_stale_dt();
    longint reset_cycle;
    longint from;
    longint check_at[NUM_OBS];
    longint start_at[NUM_OBS];
    longint last[NUM_OBS];
    longint stamp[NUM_OBS];
    longint expect_dt[NUM_OBS];
    longint count_before[NUM_OBS];
    longint compared_before;
    bit saturated[NUM_OBS];
    int order[NUM_OBS];

    setup(20000, 20);
    reset_cycle = cycle - 1;
    tb_run = 4'b1111;
    for (int k = 0; k < 12 * NUM_OBS; k++) begin
      void'(plan_obs_after(k % NUM_OBS, cycle + 5, 200));
      wait_cycles(300);
    end
    for (int s = 0; s < NUM_OBS; s++) begin
      if (prev_obs_valid[s] !== 1'b1) fail($sformatf("slot %0d not VALID after 12 updates", s));
    end

    // check cycles, one job after the other
    order = '{0, 1, 2, 3};
    saturated = '{1'b1, 1'b0, 1'b1, 1'b1};
    from = cycle + 500 + STALE_AGE;
    foreach (order[i]) begin
      int s;
      int src;
      s = order[i];
      src = NUM_RES + s;
      check_at[s] = from + (src - (from - reset_cycle) % NUM_SRC + NUM_SRC) % NUM_SRC;
      start_at[s] = saturated[s] ? check_at[s] + 1 : check_at[s] - 2;
      from = start_at[s] + JOB_CYCLES + 4;
    end

    // last used stamps exactly 2^24 cycles before the checks
    foreach (order[i]) begin
      int s;
      s = order[i];
      last[s] = check_at[s] - STALE_AGE;
      wait_cycles(last[s] + 100 - cycle);
      if (free_obs_cycle(cycle + 1) != cycle + 1) fail("bench: entry cycle taken");
      obs_last_stamp[s] = last[s];
      obs_last_plan[s]  = cycle + 1;
      plan_obs(s, cycle + 1, int'(cycle + 1 - last[s]));
    end

    // entries of the boundary cases, a lone entry starts in the cycle after its arrival
    wait_cycles(start_at[order[0]] - 200 - cycle);
    compared_before = compared;
    foreach (order[i]) begin
      int s;
      int src;
      s = order[i];
      src = NUM_RES + s;
      if (last_update_cycle[src] < last[s] || st[src].last_stamp != last[s]) begin
        fail($sformatf("bench: slot %0d did not take the stamp of cycle %0d", s, last[s]));
      end
      stamp[s] = start_at[s] - 1 - STALE_ENTRY_AGE;
      expect_dt[s] = saturated[s] ? STALE_AGE - 1 : stamp[s] - last[s];
      if (stamp[s] - last[s] >= STALE_AGE - 1) fail("bench: stamp difference not below 2^24 - 1");
      if (res_abs(real'(st[src].omega)) * real'(STALE_ENTRY_AGE) / 256.0 < 4.0 * RES_ANGLE_TOL) begin
        fail($sformatf("bench: slot %0d too slow to tell the two dt apart", s));
      end
      if (free_obs_cycle(start_at[s] - 1) != start_at[s] - 1) fail("bench: entry cycle taken");
      obs_last_stamp[s] = stamp[s];
      obs_last_plan[s] = start_at[s] - 1;
      plan_obs(s, start_at[s] - 1, STALE_ENTRY_AGE);
      count_before[s] = upd_count[src];

      // the model takes dt from its own last stamp
      st[src].last_stamp = stamp[s] - expect_dt[s];
    end
    wait_cycles(from + 200 - cycle);

    foreach (order[i]) begin
      int s;
      int src;
      s = order[i];
      src = NUM_RES + s;
      $display(
          "rdc_stale_dt: slot %0d checked in cycle %0d (%0d after the reset), job start %0d, stamp difference %0d, expected dt %0d",
          s, check_at[s], check_at[s] - reset_cycle, start_at[s], stamp[s] - last[s],
          last_dt[src]);
      if (upd_count[src] != count_before[s] + 1) fail($sformatf("no update of slot %0d", s));
      if (last_dt[src] != expect_dt[s]) fail($sformatf("slot %0d: model dt not set", s));
    end
    if (compared != compared_before + NUM_OBS) fail("an update of the boundary cases not judged");
  endtask

  task automatic when_planned(input int s, input longint at);
    longint when;
    when = free_obs_cycle(at);
    if (when != at) fail("bench: the burst cycle already carries an observer entry");
    obs_last_stamp[s] = when - 20;
    obs_last_plan[s]  = when;
    plan_obs(s, when, 20);
  endtask

  // A second entry replaces the waiting one in its place, up to the cycle in which that one starts.
  task automatic test_obs_replace();
    longint at;
    longint start;
    longint replaced_before;
    longint updates_before;
    longint order_first;
    setup(20000, 20);
    for (int r = 0; r < 4; r++) begin
      tb_set[r] = set_word(64, 1000);
      tb_set_shadow[r] = tb_set[r];
    end
    tb_on  = 8'b0000_1111;
    tb_run = 4'b0011;

    // slot 0, slot 1, then slot 0 again: the new entry of slot 0 keeps the place ahead of slot 1
    wait_burst(at);
    replaced_before = obs_replaced;
    updates_before = upd_count[NUM_RES];
    obs_angle[0] = 0.1;
    plan_obs(0, free_obs_cycle(at + 1), 0);
    plan_obs(1, free_obs_cycle(at + 2), 0);
    obs_angle[0] = 0.6;
    plan_obs(0, free_obs_cycle(at + 3), 0);
    obs_last_stamp[0] = at + 3;
    obs_last_stamp[1] = at + 2;
    wait_cycles(400);
    order_first = last_update_cycle[NUM_RES];
    if (obs_replaced != replaced_before + 1) fail("the second entry of slot 0 replaced nothing");
    if (upd_count[NUM_RES] != updates_before + 1) fail("slot 0: the replaced entry was served");
    if (order_first >= last_update_cycle[NUM_RES+1]) fail("slot 0 lost its place to slot 1");

    // a second entry one cycle before, in and one cycle after the cycle in which the first starts
    for (int offset = -1; offset <= 1; offset++) begin
      wait_burst(at);
      replaced_before = obs_replaced;
      updates_before  = upd_count[NUM_RES];
      plan_obs(0, free_obs_cycle(at + 1), 0);
      start = at + 1 + 4 * JOB_CYCLES;
      plan_obs(0, free_obs_cycle(start + offset), 0);
      obs_last_stamp[0] = start + offset;
      wait_cycles(400);
      $display(
          "rdc_obs_replace: second entry %0d cycles from the start of the first: %0d replaced, %0d updates",
          offset, obs_replaced - replaced_before, upd_count[NUM_RES] - updates_before);
      if ((obs_replaced - replaced_before) != ((offset < 0) ? 1 : 0) ||
          (upd_count[NUM_RES] - updates_before) != ((offset < 0) ? 1 : 2)) begin
        fail($sformatf("second entry %0d cycles from the start of the first", offset));
      end
    end
    $display("rdc_obs_replace: %0d entries replaced, %0d observer updates", obs_replaced,
             obs_updates);
  endtask

  // A slot whose run is low drops its entries and is held restarted.
  task automatic test_obs_run();
    longint at;
    longint updates_before;
    setup(20000, 20);
    tb_run = 4'b0001;
    for (int k = 0; k < 5; k++) begin
      void'(plan_obs_after(0, cycle + 5, 100));
      wait_cycles(600);
    end
    if (prev_obs_valid[0] !== 1'b1) fail("slot 0 not VALID");

    // entries while the run is low are dropped
    tb_run = 4'b0000;
    wait_cycles(3);
    if (prev_obs_valid[0] !== 1'b0) fail("VALID kept with the run low");
    updates_before = upd_count[NUM_RES];
    for (int k = 0; k < 3; k++) begin
      void'(plan_obs_after(0, cycle + 5, 100));
      wait_cycles(300);
    end
    if (upd_count[NUM_RES] != updates_before) fail("update of a slot whose run is low");
    if (obs_dropped != 3) fail($sformatf("%0d entries dropped, expected 3", obs_dropped));

    // the next entry initializes
    tb_run = 4'b0001;
    obs_angle[0] += 0.3;
    void'(plan_obs_after(0, cycle + 5, 100));
    wait_cycles(300);
    if (upd_count[NUM_RES] != updates_before + 1) fail("no update after the run rose");
    if (!last_init[NUM_RES]) fail("the first update after the run rose did not initialize");

    // the run falls while the entry waits, while it is in progress, in its last cycle and in its
    // serve cycle: no update in every case
    tb_on = 8'b0000_1111;
    for (int r = 0; r < 4; r++) begin
      tb_set[r] = set_word(64, 1000);
      tb_set_shadow[r] = tb_set[r];
    end
    for (int k = 0; k < 4; k++) begin
      wait_burst(at);
      void'(plan_obs_after(0, at + 1, 10));
      while (cycle < at + 3) wait_cycles(1);
      updates_before = upd_count[NUM_RES];
      begin
        automatic longint start = at + 1 + 4 * JOB_CYCLES;
        automatic longint fall[4] = '{at + 50, start + 10, start + JOB_CYCLES, start + SERVE_DELAY};
        while (cycle < fall[k]) wait_cycles(1);
      end
      tb_run = 4'b0000;
      wait_cycles(1);
      tb_run = 4'b0001;
      wait_cycles(300);
      if (upd_count[NUM_RES] != updates_before) begin
        fail($sformatf("run fall %0d: update of the dropped entry", k));
      end
    end

    // a one-cycle low run on a VALID slot restarts it
    tb_on = '0;
    for (int k = 0; k < 5; k++) begin
      void'(plan_obs_after(0, cycle + 5, 100));
      wait_cycles(600);
    end
    if (prev_obs_valid[0] !== 1'b1) fail("slot 0 not VALID");
    tb_run = 4'b0000;
    wait_cycles(1);
    tb_run = 4'b0001;
    wait_cycles(2);
    if (prev_obs_valid[0] !== 1'b0) fail("VALID kept over a one-cycle low run");

    // every slot VALID, then every run low as at a park
    tb_run = 4'b1111;
    for (int k = 0; k < 24; k++) begin
      void'(plan_obs_after(k % NUM_OBS, cycle + 5, 50));
      wait_cycles(200);
    end
    if (prev_obs_valid !== 4'b1111) fail("not every slot VALID");
    tb_run = 4'b0000;
    wait_cycles(3);
    if (prev_obs_valid !== 4'b0000) fail("VALID kept after every run fell");
    wait_cycles(100);
    $display("rdc_obs_run: %0d entries dropped, %0d observer updates", obs_dropped, obs_updates);
  endtask

  // res_work as the monitor sampled it from cycle from to cycle to, high from first to last
  task automatic expect_res_work(input longint from, input longint to, input longint first,
                                 input longint last, input string what);
    while (cycle < from) wait_cycles(1);
    while (cycle <= to) begin
      wait_cycles(1);
      if (prev_res_work !== ((cycle - 1 >= first) && (cycle - 1 <= last))) begin
        fail($sformatf("%s: res_work %b in cycle %0d, expected high from %0d to %0d", what,
                       prev_res_work, cycle - 1, first, last));
      end
    end
  endtask

  // en_res, res_busy and the VALID of slot s in count cycles from cycle from: en_res and res_busy
  // as bit i of en_head and busy_head in cycle from + i, then as en_tail and 0; VALID low from
  // cycle valid_low
  task automatic expect_clear(input int s, input longint from, input int count,
                              input logic [7:0] en_head, input logic en_tail,
                              input logic [7:0] busy_head, input longint valid_low,
                              input string what);
    int high;
    longint at;
    logic en_expected;
    logic busy_expected;
    high = 0;
    while (cycle < from) wait_cycles(1);
    repeat (count) begin
      wait_cycles(1);
      at = cycle - 1;
      en_expected = (at - from < 8) ? en_head[at-from] : en_tail;
      busy_expected = (at - from < 8) ? busy_head[at-from] : 1'b0;
      if (prev_en_res !== en_expected) begin
        fail($sformatf("%s: en_res %b in cycle %0d of %0d", what, prev_en_res, at - from, count));
      end
      if (prev_res_busy !== busy_expected) begin
        fail($sformatf("%s: res_busy %b in cycle %0d of %0d", what, prev_res_busy, at - from,
                       count));
      end
      if (prev_en_res === 1'b1) high++;
      if (at >= valid_low && prev_obs_valid[s] !== 1'b0) begin
        fail($sformatf("%s: slot %0d VALID in cycle %0d of %0d", what, s, at - from, count));
      end
    end
    $display("rdc_obs_park: %s: en_res high in %0d of %0d cycles", what, high, count);
  endtask

  task automatic expect_parked_from(input longint first, input string what);
    while (cycle <= first) wait_cycles(1);
    if (parked_from != first) fail($sformatf("%s: parked from cycle %0d, expected %0d", what,
                                             parked_from, first));
  endtask

  // park request cleared; returns in the first cycle of RUN
  task automatic leave_park();
    tb_park_request = 1'b0;
    while (park_state != PARK_RUN) wait_cycles(1);
  endtask

  // the cycle in which a settled job of source r started, at most two cycles ago
  task automatic wait_job_start(input int r, output longint at);
    at = -1;
    while (at < 0) begin
      foreach (queue[i]) begin
        if (queue[i].r == r && queue[i].started && queue[i].sample.settled &&
            queue[i].start >= cycle - 2)
          at = queue[i].start;
      end
      if (at < 0) wait_cycles(1);
    end
  endtask

  task automatic obs_acquire(input logic [NUM_OBS-1:0] slots);
    for (int k = 0; k < 8; k++) begin
      for (int s = 0; s < NUM_OBS; s++) begin
        if (slots[s]) void'(plan_obs_after(s, cycle + 5, 50));
      end
      wait_cycles(200);
    end
    if ((prev_obs_valid & slots) !== slots) fail($sformatf("slots %b not VALID", slots));
  endtask

  // res_work over the life of an observer entry, and a stopped slot cleared at its one clocked
  // edge while the domain is gated as in the block
  task automatic test_obs_park();
    longint at;
    longint mark;
    longint replaced_before;
    longint updates_before;
    setup(20000, 20);
    tb_gated = 1'b1;
    tb_sensorless = 4'b0011;
    tb_run = 4'b0011;
    wait_cycles(20);

    // a lone entry: its cycle, one waiting, the job and the update cycle
    at = cycle + 10;
    plan_obs(0, at, 20);
    obs_last_plan[0] = at;
    obs_last_stamp[0] = at - 20;
    updates_before = upd_count[NUM_RES];
    expect_res_work(at - 5, at + 40, at, at + 1 + SERVE_DELAY, "lone entry");
    if (upd_count[NUM_RES] != updates_before + 1) fail("lone entry: no update");

    // an entry that waits behind a job of slot 1 and is replaced, then served
    at = cycle + 10;
    plan_obs(1, at, 20);
    obs_last_plan[1] = at;
    obs_last_stamp[1] = at - 20;
    plan_obs(0, at + 2, 20);
    plan_obs(0, at + 12, 20);
    obs_last_plan[0] = at + 12;
    obs_last_stamp[0] = at + 12 - 20;
    replaced_before = obs_replaced;
    updates_before = upd_count[NUM_RES];
    expect_res_work(at - 5, at + 75, at, at + 1 + JOB_CYCLES + SERVE_DELAY, "replaced entry");
    if (obs_replaced != replaced_before + 1) fail("replaced entry: no replacement");
    if (upd_count[NUM_RES] != updates_before + 1) fail("replaced entry: not one update of slot 0");

    // the run falls during the job and in the update cycle: the job ends without its update
    for (int k = 0; k < 2; k++) begin
      at = cycle + 10;
      plan_obs(0, at, 20);
      obs_last_plan[0] = at;
      obs_last_stamp[0] = at - 20;
      updates_before = upd_count[NUM_RES];
      fork
        begin
          while (cycle < ((k == 0) ? at + 10 : at + 1 + SERVE_DELAY)) wait_cycles(1);
          tb_run[0] = 1'b0;
          wait_cycles(1);
          tb_run[0] = 1'b1;
        end
        expect_res_work(at - 5, at + 40, at,
                        (k == 0) ? at + 1 + JOB_CYCLES : at + 1 + SERVE_DELAY, "dropped entry");
      join
      if (upd_count[NUM_RES] != updates_before) fail("dropped entry: update given");
    end

    // Park requested while an entry of slot 0 is in hand: the entry waits for its update, the slots
    // stop with parked and the angle unit's run falls a cycle later.
    obs_acquire(4'b0011);
    wait_cycles(100);
    at = cycle + 10;
    plan_obs(0, at, 20);
    obs_last_plan[0] = at;
    obs_last_stamp[0] = at - 20;
    updates_before = upd_count[NUM_RES];
    mark = at + SERVE_DELAY + 3;
    fork
      begin
        while (cycle < at + 2) wait_cycles(1);
        tb_park_request = 1'b1;
        while (cycle < mark + 1) wait_cycles(1);
        tb_run = 4'b0000;
      end
      expect_res_work(at - 5, at + 40, at, at + 1 + SERVE_DELAY, "entry in STOP");
      expect_clear(0, mark, 300, 8'b0000_0001, 1'b0, 8'b0, mark + 1, "park");
    join
    expect_parked_from(mark, "entry in STOP");
    if (upd_count[NUM_RES] != updates_before + 1) fail("entry in STOP: no update before the park");
    if (prev_obs_valid !== 4'b0000) fail("park: a slot VALID");
    if (cfg.obs_status[0][RES_ST_FLAGS][RES_FLAG_VALID] !== 1'b0 ||
        cfg.obs_status[1][RES_ST_FLAGS][RES_FLAG_VALID] !== 1'b0) begin
      fail("park: OBS_FLAGS.VALID set");
    end

    // the angle unit restarts the slots after the park: a low cycle, then the next entries
    // initialize
    leave_park();
    tb_run = 4'b0011;
    for (int s = 0; s < 2; s++) begin
      updates_before = upd_count[NUM_RES+s];
      void'(plan_obs_after(s, cycle + 5, 50));
      wait_cycles(100);
      if (upd_count[NUM_RES+s] != updates_before + 1 || !last_init[NUM_RES+s]) begin
        fail($sformatf("after park: first update of slot %0d missing or not initializing", s));
      end
    end

    // the last sensorless axis disabled in the last STOP cycle: its slot stops in that cycle, whose
    // edge en_res still clocks
    tb_axis_enable = 4'b0001;
    tb_run = 4'b0001;
    obs_acquire(4'b0001);
    wait_cycles(100);
    tb_park_request = 1'b1;
    mark = cycle + 2;
    fork
      begin
        while (cycle < mark) wait_cycles(1);
        tb_axis_enable = 4'b0000;
        wait_cycles(1);
        tb_run = 4'b0000;
      end
      expect_clear(0, mark, 100, 8'b0000_0001, 1'b0, 8'b0, mark + 1,
                   "disable in the last STOP cycle");
    join
    expect_parked_from(mark + 1, "disable in the last STOP cycle");
    leave_park();
    tb_axis_enable = 4'b0001;
    wait_cycles(1);
    tb_run = 4'b0001;
    obs_acquire(4'b0001);

    // a disable outside park, the same one clocked edge
    wait_cycles(100);
    mark = cycle;
    tb_axis_enable = 4'b0000;
    fork
      begin
        wait_cycles(1);
        tb_run = 4'b0000;
      end
      expect_clear(0, mark, 300, 8'b0000_0001, 1'b0, 8'b0, mark + 1, "disable");
    join

    // a one-cycle low run, as at a re-arm, while the axis stays enabled
    tb_axis_enable = 4'b0001;
    wait_cycles(2);
    tb_run = 4'b0001;
    obs_acquire(4'b0001);
    wait_cycles(100);
    tb_run = 4'b0000;
    mark = cycle;
    fork
      begin
        wait_cycles(1);
        tb_run = 4'b0001;
      end
      expect_clear(0, mark, 100, 8'hFF, 1'b1, 8'b0, mark + 1, "restart");
    join

    // The last resolver turned off in STOP during a job: the dropped job still holds the engine, so
    // the entry waits for its end and the domain is off from the first parked cycle. The resolver
    // turns on while the domain is clocked, for the excitation timing the bench expects.
    tb_on = 8'b0000_0001;
    wait_cycles(1);
    tb_axis_enable = 4'b0000;
    tb_run = 4'b0000;
    reacquire(0);
    wait_job_start(0, at);
    tb_park_request = 1'b1;
    mark = cycle + 2;
    updates_before = upd_count[0];
    fork
      begin
        while (cycle < mark) wait_cycles(1);
        tb_on = 8'b0000_0000;
      end
      expect_res_work(cycle, at + JOB_CYCLES + 8, mark, at + JOB_CYCLES, "resolver job in STOP");
      expect_clear(0, at + JOB_CYCLES, 100, 8'b0000_0011, 1'b0, 8'b0000_0001, at + JOB_CYCLES,
                   "resolver job in STOP");
    join
    expect_parked_from(at + JOB_CYCLES + 2, "resolver job in STOP");
    if (upd_count[0] != updates_before) fail("resolver job in STOP: update after the turn-off");
    leave_park();

    // With a resolver on the entry does not wait for its jobs, and the resolver keeps tracking in
    // park. An observer entry counts beside it, and in park it is dropped.
    tb_axis_enable = 4'b0001;
    tb_run = 4'b0001;
    wait_cycles(2);
    tb_on = 8'b0000_0001;
    reacquire(0);
    wait_job_start(0, at);
    mark = cycle;
    tb_park_request = 1'b1;
    expect_res_work(mark, mark + 10, 1, 0, "resolver job with the resolver on");
    expect_parked_from(mark + 3, "resolver job with the resolver on");
    tb_run = 4'b0000;
    updates_before = upd_count[0];
    mark = cycle + 10;
    plan_obs(0, mark, 20);
    obs_last_plan[0] = mark;
    obs_last_stamp[0] = mark - 20;
    expect_res_work(mark - 5, mark + 40, mark, mark, "observer entry in park");
    wait_updates(0, 2, 400_000);
    if (pm.en_res !== 1'b1 || prev_en_res !== 1'b1) fail("resolver on in park: en_res low");
    leave_park();
    wait_cycles(1);
    tb_run = 4'b0001;
    wait_job_start(0, at);
    mark = cycle + 2;
    plan_obs(0, mark, 20);
    obs_last_plan[0] = mark;
    obs_last_stamp[0] = mark - 20;
    expect_res_work(mark - 2, at + 2 * JOB_CYCLES + 10, mark, at + JOB_CYCLES + SERVE_DELAY,
                    "observer entry behind a resolver job");

    // a core reset with the domain gated, the run low from the reset
    tb_on = 8'b0000_0000;
    obs_acquire(4'b0001);
    tb_run = 4'b0000;
    core_reset(4);
    if (prev_obs_valid !== 4'b0000) fail("core reset: a slot VALID");
    tb_run = 4'b0001;
    wait_cycles(100);
    $display("rdc_obs_park: %0d entries, %0d replaced, %0d dropped, %0d observer updates",
             obs_entries, obs_replaced, obs_dropped, obs_updates);
  endtask

  // Failing checks of a slot restart its acquisition and raise nothing else.
  task automatic expect_obs_restart(input int s, input int bit_index, input string name);
    obs_bits_seen[s] = '0;
    for (int k = 0; k < 3; k++) begin
      void'(plan_obs_after(s, cycle + 5, 50));
      wait_cycles(600);
    end
    if (!obs_bits_seen[s][bit_index]) fail($sformatf("%s: no %s bit", name, name));
    if (prev_obs_valid[s] !== 1'b0) fail($sformatf("%s: VALID kept", name));
    $display("rdc_obs_checks: %s: bits 0x%02h, VALID cleared", name, obs_bits_seen[s]);
  endtask

  task automatic obs_reacquire(input int s);
    for (int k = 0; k < 8 && prev_obs_valid[s] !== 1'b1; k++) begin
      void'(plan_obs_after(s, cycle + 5, 50));
      wait_cycles(600);
    end
    if (prev_obs_valid[s] !== 1'b1) fail($sformatf("slot %0d did not reacquire", s));
  endtask

  bit resolver_faults_seen;

  always @(monitor_done) begin
    for (int r = 0; r < NUM_RES; r++) begin
      if (cfg.evt_res_fault[r] != '0 || res.fault[r] !== 1'b0) resolver_faults_seen = 1'b1;
    end
  end

  task automatic test_obs_checks();
    setup(20000, 20);
    resolver_faults_seen = 1'b0;
    tb_run = 4'b0001;
    obs_reacquire(0);

    obs_mag[0] = 2000.0;
    expect_obs_restart(0, RES_FAULT_MAG_LOW, "MAG_LOW");
    obs_mag[0] = 200000.0;
    obs_reacquire(0);
    obs_mag[0] = 4.0e6;
    expect_obs_restart(0, RES_FAULT_MAG_HIGH, "MAG_HIGH");
    obs_mag[0] = 200000.0;
    obs_reacquire(0);
    obs_angle[0] += 0.25;
    obs_bits_seen[0] = '0;
    void'(plan_obs_after(0, cycle + 5, 50));
    wait_cycles(600);
    if (!obs_bits_seen[0][RES_FAULT_TRACK] || prev_obs_valid[0] !== 1'b0) fail("TRACK");
    obs_reacquire(0);
    tb_obs_cfg[0][RES_CFG_SPEED] = 32'd1000;
    expect_obs_restart(0, RES_FAULT_SPEED, "SPEED");
    tb_obs_cfg[0][RES_CFG_SPEED] = 32'h7FFF_FFFF;
    obs_reacquire(0);
    tb_obs_cfg[0][RES_CFG_TRACK] = track_word(16'h0800, 20);
    tb_obs_cfg[0][RES_CFG_ACQ]   = 32'd2;
    obs_angle[0] += 0.25;
    expect_obs_restart(0, RES_FAULT_ACQ, "ACQ");
    tb_obs_cfg[0][RES_CFG_ACQ]   = '0;
    tb_obs_cfg[0][RES_CFG_TRACK] = track_word(16'h0800, 3);
    obs_reacquire(0);

    // RAIL and DC do not apply, whatever word 3 holds; limits of 0 disable their checks
    tb_obs_cfg[0][RES_CFG_DC] = 32'h0001_0001;
    tb_obs_cfg[0][RES_CFG_MAG] = '0;
    tb_obs_cfg[0][RES_CFG_SPEED] = '0;
    tb_obs_cfg[0][RES_CFG_TRACK] = track_word(16'h0000, 3);
    obs_bits_seen[0] = '0;
    obs_mag[0] = 2000.0;
    for (int k = 0; k < 3; k++) begin
      void'(plan_obs_after(0, cycle + 5, 50));
      wait_cycles(600);
    end
    obs_angle[0] += 0.25;
    obs_mag[0] = 4.0e6;
    for (int k = 0; k < 3; k++) begin
      void'(plan_obs_after(0, cycle + 5, 50));
      wait_cycles(600);
    end
    if (obs_bits_seen[0] != '0 || prev_obs_valid[0] !== 1'b1) fail("a disabled check failed");
    if (resolver_faults_seen) fail("an observer check raised a resolver fault or event");
  endtask

  // 10,000 random observer updates beside resolver traffic, against the double-precision model
  task automatic test_obs_random();
    longint target;
    longint next_entry[NUM_OBS];
    target = 10000;
    void'($value$plusargs("updates=%d", target));
    setup(20000, 20);
    for (int r = 0; r < 4; r++) begin
      tb_cfg[r][RES_CFG_MAG] = '0;
      tb_cfg[r][RES_CFG_DC] = '0;
      tb_cfg[r][RES_CFG_TRACK] = track_word(16'hFFFF, 2);
      tb_cfg[r][RES_CFG_SPEED] = '0;
      tb_set[r] = set_word($urandom_range(256, 16), $urandom_range(4999));
      tb_set_shadow[r] = tb_set[r];
    end
    for (int s = 0; s < NUM_OBS; s++) begin
      tb_obs_cfg[s][RES_CFG_MAG] = '0;
      tb_obs_cfg[s][RES_CFG_TRACK] = track_word(16'hFFFF, $urandom_range(4, 1));
      tb_obs_cfg[s][RES_CFG_SPEED] = '0;
      next_entry[s] = cycle + $urandom_range(1000);
    end
    tb_on  = 8'b0000_1111;
    tb_run = 4'b1111;
    while (obs_updates < target) begin
      for (int s = 0; s < NUM_OBS; s++) begin
        if (next_entry[s] <= cycle + 2) begin
          random_obs_source(s);
          void'(plan_obs_after(s, cycle + 3, ($urandom_range(9) == 0) ? 5000 : 300));
          next_entry[s] = cycle +
              (($urandom_range(4) == 0) ? $urandom_range(150, 10) : $urandom_range(1500, 200));
        end
      end
      wait_cycles(1);
    end
    wait_cycles(500);
    $display(
        "rdc_obs_random: %0d observer updates, %0d resolver updates, %0d judged, %0d not judged",
        obs_updates, total_updates - obs_updates, compared, uncertain_count);
    $display(
        "rdc_obs_random: %0d entries replaced, lone observer latency max %0d, largest latency %0d",
        obs_replaced, obs_lone_max, latency_max);
    $display("rdc_obs_random: largest psi error %0.3f LSB of 2^-16 turn (limit 2)", psi_err_max);
    $display("rdc_obs_random: largest theta' error %0.3f LSB of 2^-16 turn (limit 2)",
             theta_err_max);
    $display("rdc_obs_random: largest omega' error %0.3f LSB of 2^-32 turn per cycle (limit 2)",
             omega_err_max);
    if (compared < total_updates * 8 / 10) fail("fewer than 80% of the updates judged");
  endtask

  // random walk of the observer sources and gains
  function automatic void random_obs_source(input int s);
    int pick;
    pick = $urandom_range(99);
    if (pick < 8) begin
      obs_angle[s] = urand();
    end else if (pick < 20) begin
      obs_angle[s] += (urand() - 0.5) * 0.02;
    end else if (pick < 30) begin
      obs_speed[s] = (urand() - 0.5) * 2.0 ** (-real'($urandom_range(24, 9)));
      obs_angle[s] = urand() - obs_speed[s] * real'(cycle);
    end
    if ($urandom_range(9) == 0) obs_mag[s] = 6000.0 * (2.0 ** (urand() * 11.2));
    if ($urandom_range(7) == 0) begin
      tb_obs_cfg[s][RES_CFG_KP] = {11'd0, 5'($urandom_range(8)), 16'($urandom)};
      tb_obs_cfg[s][RES_CFG_KI] = {11'd0, 5'($urandom_range(16, 4)), 16'($urandom)};
    end
  endfunction

  task automatic test_reset();
    setup(20000, 20);
    for (int r = 0; r < 4; r++) begin
      tb_set[r] = set_word(64, 1000);
      tb_set_shadow[r] = tb_set[r];
    end

    // excitation while running, amplitude and the clamp
    exc_check = 1'b1;
    tb_on = 8'b0000_0001;
    wait_cycles(5 * 20000);
    tb_ampl = 16'hFFFF;
    wait_cycles(5 * 20000);
    exc_check = 1'b0;
    $display(
        "rdc_reset: %0d excitation periods judged, amplitude error max %0.4f of full scale (limit 0.02), fundamental %0.1f to %0.1f cycles late",
        exc_periods, exc_ampl_err_max, exc_delay_min, exc_delay_max);
    if (exc_periods < 6) fail("too few excitation periods judged");
    tb_ampl = 16'h4000;

    // core reset in mid-traffic
    tb_on   = 8'b0000_1111;
    for (int r = 0; r < 4; r++) reacquire(r);
    while (queue.size() < 3) wait_cycles(1);
    wait_cycles(5);
    core_reset(3);
    for (int r = 0; r < 4; r++) reacquire(r);

    // core reset while nothing waits
    wait_cycles(3000);
    core_reset(1);
    for (int r = 0; r < 4; r++) reacquire(r);

    // every resolver off stops the pins, on again restarts them
    tb_on = '0;
    wait_cycles(50_000);
    tb_on = 8'b0000_0100;
    reacquire(2);
    tb_on = '0;
    wait_cycles(20);
    core_reset(5);
    wait_cycles(100);
    $display("rdc_reset: %0d updates, %0d fault events", total_updates,
             fault_events[0] + fault_events[1] + fault_events[2] + fault_events[3]);
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    total_updates = 0;
    last_activity = 0;
    prev_rst_n = 1'b0;
    prev2_rst_n = 1'b0;
    prev3_rst_n = 1'b0;
    prev_on = '0;
    prev_chan = '0;
    prev_av = '0;
    prev_fault = '0;
    prev_running = 1'b0;
    prev2_running = 1'b0;
    prev_phase_running = 1'b0;
    started = 1'b0;
    verbose = $test$plusargs("verbose");
    trace_from = -1;
    trace_to = -1;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    prev_apply = 1'b0;
    prev_exc = 1'b0;
    prev_tick = 1'b0;
    exc_x = 0;
    apply_count = 0;
    stamp_skips = 0;
    chan_meets = 0;
    dc_saturated = 0;
    busy_until = -1;
    uncertain_count = 0;
    compared = 0;
    psi_err_max = 0.0;
    theta_err_max = 0.0;
    omega_err_max = 0.0;
    mag_err_max = 0.0;
    lone_latency_max = 0;
    lone_count = 0;
    four_latency_max = 0;
    four_count = 0;
    latency_max = 0;
    exc_ampl_err_max = 0.0;
    exc_delay_min = 0.0;
    exc_delay_max = 0.0;
    corr_sin = 0.0;
    corr_cos = 0.0;
    corr_start = 0;
    corr_ampl = '0;
    exc_check = 1'b0;
    exc_periods = 0;
    corr_count = 0;
    bank_k = 0;
    bank_d = DIV_MIN;
    rst_n = 1'b0;
    tb_rst_n = 1'b0;
    engine_free = 0;
    last_peak = -1;
    prev_run = '0;
    prev_obs_valid = '0;
    obs_replaced = 0;
    obs_dropped = 0;
    obs_updates = 0;
    obs_entries = 0;
    obs_lone_max = 0;
    obs_lone_count = 0;
    obs_five_max = 0;
    obs_five_count = 0;
    full_queue_count = 0;
    for (int s = 0; s < NUM_OBS; s++) begin
      obs_bits_seen[s] = '0;
      emf_word[s] = '0;
      obs_last_stamp[s] = -100_000;
      obs_last_plan[s] = -1;
    end
    for (int r = 0; r < NUM_RES; r++) begin
      dc_hold[r] = 1'b0;
      loose_dc_checked[r] = 1'b0;
    end
    for (int r = 0; r < NUM_SRC; r++) begin
      upd_count[r] = 0;
      last_update_cycle[r] = 0;
      last_age[r] = 0;
      last_init[r] = 1'b0;
      last_dt[r] = 0;
      last_negative[r] = 1'b0;
      last_latency[r] = 0;
      model_bits_seen[r] = '0;
      valid_at_update[r] = 0;
      mark_count[r] = 0;
      loose_seen[r] = '0;
      status_zero[r] = 1'b0;
      fault_events[r] = 0;
      valid_events[r] = 0;
      level_cycles[r] = 0;
      loose_until[r] = -1;
      resync_at[r] = -1;
      valid_expected[r] = 1'b0;
      valid_event_expected[r] = 1'b0;
      dc_word[r] = '0;
      chan_change[r] = -1;
      skip_due[r] = -1;
      on_change[r] = -1;
      model_reset_resolver(r);
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "rdc_acquire";
    max_errors = MAX_ERRORS;
    void'($value$plusargs("max_errors=%d", max_errors));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    watchdog_limit = WATCHDOG_DEFAULT;
    if (test_name == "rdc_track_random" || test_name == "rdc_obs_random") begin
      watchdog_limit = 60_000_000;
    end
    if (test_name == "rdc_stale_dt") watchdog_limit = 20_000_000;
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    setup(20000, 20);

    case (test_name)
      "rdc_track_random": test_track_random();
      "rdc_acquire": test_acquire();
      "rdc_checks": test_checks();
      "rdc_queue": test_queue();
      "rdc_skip": test_skip();
      "rdc_reset": test_reset();
      "rdc_stamp_meet": test_stamp_meet();
      "rdc_dc_hold": test_dc_hold();
      "rdc_first_mark": test_first_mark();
      "rdc_obs_alone": test_obs_alone();
      "rdc_obs_mixed": test_obs_mixed();
      "rdc_obs_replace": test_obs_replace();
      "rdc_obs_run": test_obs_run();
      "rdc_obs_park": test_obs_park();
      "rdc_obs_checks": test_obs_checks();
      "rdc_obs_random": test_obs_random();
      "rdc_stale_dt": test_stale_dt();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(300);

    $display("%s: %0d updates, %0d marks, %0d applies, %0d updates not judged", test_name,
             total_updates, mark_count[0] + mark_count[1] + mark_count[2] + mark_count[3],
             apply_count, uncertain_count);
    $display("%s: largest update latency %0d cycles, lone %0d, last of four %0d", test_name,
             latency_max, lone_latency_max, four_latency_max);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s (%0d errors)", test_name, errors);
      $error("%s failed", test_name);
    end
    $finish;
  end

endmodule
