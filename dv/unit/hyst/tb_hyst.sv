module tb_hyst;
  timeunit 1ns; timeprecision 1ps;
  import sid_pkg::*;
  import sid_hyst_model_pkg::*;

  localparam int COMP_SPACING = 130;
  localparam int VALUE_MAX = 16384;
  localparam longint REF_MAX = 131071;
  localparam longint REF_MIN = -131072;
  localparam int HISTORY = 600;

  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  string test_name;
  longint watchdog_limit = 2_000_000;

  always #1 clk = ~clk;

  sid_cfg_if cfg ();
  sid_comp_if comp ();
  sid_vref_if vref ();
  sid_event_if events ();
  sid_switch_if sw ();
  sid_trip_if trip ();

  // axis clocks, enable latched while the clock is low
  logic [NUM_AXES-1:0] en_axis = '1;
  logic [NUM_AXES-1:0] en_latched = '1;
  logic [NUM_AXES-1:0] clk_axis;

  always @(negedge clk) en_latched <= en_axis;

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis
    assign clk_axis[n] = clk & en_latched[n];

    sid_hyst #(
        .AXIS(n)
    ) u_dut (
        .clk_i(clk_axis[n]),
        .rst_ni(rst_n),
        .cfg(cfg),
        .comp(comp),
        .vref(vref),
        .events(events),
        .sw(sw),
        .trip(trip)
    );
  end

  // requests, set between clock edges and applied at the next rising edge
  bit req_comp[NUM_AXES];
  int req_value[NUM_AXES][NUM_LEGS];
  bit req_vref[NUM_AXES];
  sid_law_e req_vref_law[NUM_AXES];
  int req_ref_alpha[NUM_AXES];
  int req_ref_beta[NUM_AXES];
  bit req_event[NUM_AXES];
  bit req_hyst_active[NUM_AXES];
  bit req_override[NUM_AXES];
  bit req_en[NUM_AXES];
  sid_word_t req_mode[NUM_AXES];
  sid_word_t req_band[NUM_AXES];
  sid_word_t req_dwell[NUM_AXES];
  sid_word_t req_rate[NUM_AXES];
  bit req_rst_n;
  longint last_comp[NUM_AXES];

  initial begin
    for (int n = 0; n < NUM_AXES; n++) begin
      req_comp[n] = 1'b0;
      req_vref[n] = 1'b0;
      req_vref_law[n] = LAW_PI;
      req_ref_alpha[n] = 0;
      req_ref_beta[n] = 0;
      req_event[n] = 1'b0;
      req_hyst_active[n] = 1'b0;
      req_override[n] = 1'b0;
      req_en[n] = 1'b1;
      req_mode[n] = '0;
      req_band[n] = '0;
      req_dwell[n] = '0;
      req_rate[n] = '0;
      last_comp[n] = -1000;
      for (int k = 0; k < NUM_LEGS; k++) req_value[n][k] = 0;
    end
    req_rst_n = 1'b0;
  end

  // the other interface fields are not used by the path
  initial begin
    cfg.park_request = 1'b0;
    cfg.sdm_div = '0;
    cfg.restart = 1'b0;
    cfg.cap_trigger_sw = 1'b0;
    cfg.cap_ctrl = '0;
    cfg.axis_enable = '1;
    cfg.capture_select = '0;
    cfg.commit_pending = '0;
    cfg.apply = '0;
    cfg.rearm = '0;
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.ch_enable[n] = '1;
      cfg.safe_state[n] = SAFE_ALL_OFF;
      cfg.angle_src[n] = ANGLE_ENCODER;
      cfg.ref_dq[n] = '0;
      cfg.cfg[n] = '0;
      cfg.prm_shadow[n] = '0;
      comp.over_high[n] = '0;
      comp.under_low[n] = '0;
      comp.current_pos[n] = '0;
      comp.current_neg[n] = '0;
      vref.v_alpha[n] = '0;
      vref.v_beta[n] = '0;
      events.deadline[n] = '0;
    end
    events.job_event = '0;
    events.compares_ready = '0;
    trip.tripped = '0;
    trip.released = '0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= req_rst_n;
    for (int n = 0; n < NUM_AXES; n++) begin
      comp.valid[n] <= req_comp[n];
      for (int k = 0; k < NUM_LEGS; k++) comp.value[n][k] <= sid_comp_t'(req_value[n][k]);
      comp.value[n][VDC_CH] <= '0;
      vref.valid[n] <= req_vref[n];
      vref.law[n] <= req_vref_law[n];
      vref.i_alpha_ref[n] <= sid_hyst_ref_t'(req_ref_alpha[n]);
      vref.i_beta_ref[n] <= sid_hyst_ref_t'(req_ref_beta[n]);
      events.sample_event[n] <= req_event[n];
      sw.hyst_active[n] <= req_hyst_active[n];
      trip.override[n] <= req_override[n];
      en_axis[n] <= req_en[n];
      for (int w = 0; w < PRM_WORDS; w++) begin
        cfg.prm[n][w] <= w == PRM_MODE ? req_mode[n] : w == PRM_HYST_BAND ? req_band[n]
            : w == PRM_HYST_DWELL ? req_dwell[n] : w == PRM_HYST_RATE ? req_rate[n] : '0;
      end
      req_comp[n]  = 1'b0;
      req_vref[n]  = 1'b0;
      req_event[n] = 1'b0;
    end
  end

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 40) $display("%t ERROR %s: %s", $realtime, test_name, message);
    end
  endfunction

  function automatic void note(input string message);
    $display("%t %s: %s", $realtime, test_name, message);
  endfunction

  // models and the per-cycle comparison
  sid_hyst_model model[NUM_AXES];
  int quiet[NUM_AXES];
  longint tb_change[NUM_AXES];
  sid_word_t previous_set[NUM_AXES][4];
  int status_checks[NUM_AXES];
  bit status_enable = 1'b1;
  int trace_axis = -1;

  // changes seen at the outputs, for the dwell and rate invariants
  longint change_at[NUM_AXES][$];
  logic [2:0] seen_state[NUM_AXES];
  bit seen_valid[NUM_AXES];
  sid_word_t seen_dwell[NUM_AXES];
  sid_word_t seen_rate[NUM_AXES];
  int invariant_checks[NUM_AXES];
  int max_window_count[NUM_AXES];

  initial begin
    for (int n = 0; n < NUM_AXES; n++) begin
      model[n] = new(n);
      quiet[n] = 0;
      tb_change[n] = -1;
      for (int w = 0; w < 4; w++) previous_set[n][w] = '0;
      status_checks[n] = 0;
      seen_state[n] = 3'b000;
      seen_valid[n] = 1'b0;
      seen_dwell[n] = '0;
      seen_rate[n] = '0;
      invariant_checks[n] = 0;
      max_window_count[n] = 0;
    end
  end

  function automatic sid_hyst_in_t inputs_of(input int n);
    sid_hyst_in_t in;
    in.comp_valid = comp.valid[n];
    for (int k = 0; k < NUM_LEGS; k++) in.value[k] = int'($signed(comp.value[n][k]));
    in.vref_valid = vref.valid[n];
    in.vref_law = vref.law[n];
    in.ref_alpha = int'($signed(vref.i_alpha_ref[n]));
    in.ref_beta = int'($signed(vref.i_beta_ref[n]));
    in.sample_event = events.sample_event[n];
    in.hyst_active = sw.hyst_active[n];
    in.override = trip.override[n];
    in.mode = cfg.prm[n][PRM_MODE];
    in.band = cfg.prm[n][PRM_HYST_BAND];
    in.dwell = cfg.prm[n][PRM_HYST_DWELL];
    in.rate = cfg.prm[n][PRM_HYST_RATE];
    return in;
  endfunction

  // dwell and rate limit from the outputs alone, independent of the model
  function automatic void check_invariants(input int n, input longint now);
    int dwell;
    int period;
    int capacity;
    dwell = int'(seen_dwell[n][15:0]);
    period = int'(seen_rate[n][15:0]);
    capacity = seen_rate[n][23:16] == 0 ? 1 : int'(seen_rate[n][23:16]);
    if (change_at[n].size() >= 2) begin
      longint gap;
      gap = now - change_at[n][change_at[n].size()-2];
      invariant_checks[n]++;
      check(gap >= longint'(dwell), $sformatf(
            "axis %0d: changes %0d cycles apart at cycle %0d, dwell %0d", n, gap, now, dwell));
    end
    if (period != 0) begin
      for (int j = change_at[n].size() - 1; j >= 0; j--) begin
        longint window;
        int count;
        int limit;
        window = now - change_at[n][j] + 1;
        count = change_at[n].size() - j;
        limit = capacity + int'((window + longint'(period) - 1) / longint'(period));
        if (count > max_window_count[n]) max_window_count[n] = count;
        if (count > limit) begin
          check(1'b0, $sformatf(
                "axis %0d: %0d changes in %0d cycles, limit %0d (burst %0d, period %0d)",
                n, count, window, limit, capacity, period));
          break;
        end
      end
    end
    while (change_at[n].size() > HISTORY) void'(change_at[n].pop_front());
  endfunction

  // sampled at the rising edge, before the edge's updates land, so every value is the
  // one of the cycle that the edge ends
  always @(posedge clk) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      sid_hyst_in_t in;
      bit clocked;
      in = inputs_of(n);
      clocked = en_latched[n] === 1'b1;

      if (n == trace_axis) begin
        $display("%0d axis %0d now %0d en %b rst %b | comp %b %0d %0d %0d vref %b %0d %0d %0d ev %b act %b ovr %b mode %0h rate %08h dw %0d | dut %b %b st %08h | model %b %b lv %0d %0d S %b cand %b tok %0d k %0d",
                 cycle, n, model[n].now, clocked, rst_n, in.comp_valid, in.value[0], in.value[1],
                 in.value[2], in.vref_valid, in.vref_law, in.ref_alpha, in.ref_beta,
                 in.sample_event, in.hyst_active, in.override, in.mode, in.rate, in.dwell, sw.valid[n], sw.state[n],
                 cfg.hyst_status[n][0], model[n].armed, model[n].state, model[n].level_alpha, model[n].level_beta,
                 model[n].select, model[n].candidate, model[n].tokens, model[n].refill);
      end

      // outputs of this cycle against the model
      if (rst_n === 1'b1) begin
        check(sw.valid[n] === model[n].armed, $sformatf(
              "axis %0d cycle %0d: sw.valid %b, model %b", n, model[n].now, sw.valid[n],
              model[n].armed));
        check(sw.state[n] === model[n].state, $sformatf(
              "axis %0d cycle %0d: sw.state %b, model %b (levels %0d %0d S %0d candidate %0d tokens %0d)",
              n, model[n].now, sw.state[n], model[n].state, model[n].level_alpha,
              model[n].level_beta, model[n].select, model[n].candidate, model[n].tokens));

        // status words once the path and its set have been quiet for a while
        if (status_enable && quiet[n] >= 8 && !model[n].in_flight() && in.mode == previous_set[n][0]
            && in.band == previous_set[n][1] && in.dwell == previous_set[n][2]
            && in.rate == previous_set[n][3]) begin
          for (int w = 0; w < ST_HYST_WORDS; w++) begin
            sid_word_t expected;
            expected = model[n].status_word(w, in.mode, in.rate);
            check(cfg.hyst_status[n][w] === expected, $sformatf(
                  "axis %0d cycle %0d: STATUS %0d = %08h, model %08h", n, model[n].now,
                  ST_HYST_FIRST + w, cfg.hyst_status[n][w], expected));
          end
          status_checks[n]++;
        end
      end

      // invariants at the outputs while armed with a steady set
      if (rst_n === 1'b1) begin
        if (!sw.valid[n] || !seen_valid[n] || cfg.prm[n][PRM_HYST_DWELL] != seen_dwell[n]
            || cfg.prm[n][PRM_HYST_RATE] != seen_rate[n]) begin
          change_at[n].delete();
        end else if (sw.state[n] !== seen_state[n]) begin
          change_at[n].push_back(cycle);
          check_invariants(n, cycle);
        end
        seen_valid[n] = sw.valid[n];
        seen_state[n] = sw.state[n];
        seen_dwell[n] = cfg.prm[n][PRM_HYST_DWELL];
        seen_rate[n]  = cfg.prm[n][PRM_HYST_RATE];
      end else begin
        change_at[n].delete();
        seen_valid[n] = 1'b0;
      end

      // advance the model by the edge that ends this cycle
      if (clocked) begin
        bit active;
        int tokens_before;
        active = in.comp_valid || in.vref_valid || in.sample_event || rst_n !== 1'b1
            || in.mode != previous_set[n][0] || in.band != previous_set[n][1]
            || in.dwell != previous_set[n][2] || in.rate != previous_set[n][3];
        tokens_before = model[n].tokens;
        if (rst_n !== 1'b1) begin
          model[n].reset(sid_hyst_model::capacity_of(in.rate));
        end else begin
          model[n].step(in);
          if (model[n].last_changed) tb_change[n] = cycle;
          active = active || model[n].last_changed || model[n].last_disarm || model[n].last_arm
              || model[n].tokens != tokens_before;
        end
        quiet[n] = active ? 0 : quiet[n] + 1;
      end
      previous_set[n][0] = in.mode;
      previous_set[n][1] = in.band;
      previous_set[n][2] = in.dwell;
      previous_set[n][3] = in.rate;
    end
  end

  // stimulus helpers; each returns between clock edges

  task automatic next_cycle(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_set(input int n, input sid_law_e law, input int band_alpha,
                         input int band_beta, input int dwell, input int period, input int burst);
    req_mode[n] = 32'(law);
    req_band[n] = {16'(band_beta), 16'(band_alpha)};
    req_dwell[n] = 32'(dwell);
    req_rate[n] = {8'h0, 8'(burst), 16'(period)};
  endtask

  function automatic sid_law_e law_of(input int n);
    return sid_law_e'(req_mode[n][1:0]);
  endfunction

  // one reference write in the next cycle
  task automatic write_ref(input int n, input sid_law_e law, input longint ref_alpha,
                           input longint ref_beta);
    req_vref[n] = 1'b1;
    req_vref_law[n] = law;
    req_ref_alpha[n] = int'(ref_alpha);
    req_ref_beta[n] = int'(ref_beta);
    next_cycle();
  endtask

  task automatic wait_spacing(input int n);
    while (cycle + 1 - last_comp[n] < COMP_SPACING) next_cycle();
  endtask

  // one comparator output in the next cycle
  task automatic comp_output(input int n, input int values[NUM_LEGS]);
    wait_spacing(n);
    req_comp[n] = 1'b1;
    for (int k = 0; k < NUM_LEGS; k++) req_value[n][k] = values[k];
    last_comp[n] = cycle + 1;
    next_cycle();
  endtask

  task automatic sample_event(input int n);
    req_event[n] = 1'b1;
    next_cycle();
  endtask

  function automatic int clip_value(input longint value);
    if (value > VALUE_MAX) return VALUE_MAX;
    if (value < -VALUE_MAX) return -VALUE_MAX;
    return int'(value);
  endfunction

  // phase values for alpha and beta currents in counts, with a common-mode part
  function automatic void phase_values(input longint i_alpha, input longint i_beta,
                                       output int values[NUM_LEGS]);
    real alpha;
    real beta;
    int common;
    alpha = real'(i_alpha);
    beta = real'(i_beta);
    common = $urandom_range(0, 400) - 200;
    values[0] = clip_value(longint'(alpha) + common);
    values[1] = clip_value(longint'($floor(-0.5 * alpha + 0.8660254 * beta + 0.5)) + common);
    values[2] = clip_value(longint'($floor(-0.5 * alpha - 0.8660254 * beta + 0.5)) + common);
  endfunction

  function automatic longint clip_current(input longint value);
    if (value > 12000) return 12000;
    if (value < -12000) return -12000;
    return value;
  endfunction

  // an evaluation whose errors are exactly e_alpha and e_beta: the reference is written
  // in the cycle before the comparator output (cycle t), and sample events can be placed
  // in cycles t + k for the bits k (1 to 5) of event_mask; returns in cycle t + 5, the
  // first cycle in which the candidate shows
  task automatic evaluate_errors(input int n, input longint e_alpha, input longint e_beta,
                                 input int event_mask = 0, input bit write = 1'b1);
    int values[NUM_LEGS];
    longint i_alpha;
    longint i_beta;
    longint ref_alpha;
    longint ref_beta;
    phase_values(clip_current(-e_alpha / 2 + $urandom_range(0, 2000) - 1000),
                 clip_current(-e_beta / 2 + $urandom_range(0, 2000) - 1000), values);
    i_alpha = clarke_alpha(values[0], values[1], values[2]);
    i_beta = clarke_beta(values[1], values[2]);
    ref_alpha = e_alpha + i_alpha;
    ref_beta = e_beta + i_beta;
    check(ref_alpha <= REF_MAX && ref_alpha >= REF_MIN && ref_beta <= REF_MAX
          && ref_beta >= REF_MIN, $sformatf("stimulus: reference %0d %0d out of range",
          ref_alpha, ref_beta));
    while (cycle + 2 - last_comp[n] < COMP_SPACING) next_cycle();
    if (write) write_ref(n, is_hyst(law_of(n)) ? law_of(n) : LAW_HYST_VAR, ref_alpha, ref_beta);
    comp_output(n, values);
    for (int k = 1; k <= 5; k++) begin
      if (event_mask[k]) req_event[n] = 1'b1;
      next_cycle();
    end
  endtask

  // an error that gives the wanted level from the present one, or the present level's
  // escape first when the wanted level cannot be reached in one evaluation
  function automatic longint error_for(input int level, input int sign, input longint half);
    longint spread;
    spread = $urandom_range(0, 40);
    if (level == 1) return half + 1 + spread;
    if (level == -1) return -half - 1 - spread;
    if (sign == 0 || half == 0) return 0;
    if (sign > 0) return 1 + longint'($urandom_range(0, int'(half - 1)));
    return -1 - longint'($urandom_range(0, int'(half - 1)));
  endfunction

  // drive the comparators to levels and error signs, through a zero step where a
  // held level would otherwise stay
  task automatic drive_levels(input int n, input int level_alpha, input int sign_alpha,
                              input int level_beta, input int sign_beta);
    longint half_alpha;
    longint half_beta;
    bit form;
    form = model[n].form_limited(req_mode[n]);
    half_alpha = form ? 0 : longint'(req_band[n][15:0]);
    half_beta = form ? 0 : longint'(req_band[n][31:16]);
    if ((level_alpha == 0 && sign_alpha != 0 && model[n].level_alpha == sign_alpha)
        || (level_beta == 0 && sign_beta != 0 && model[n].level_beta == sign_beta)) begin
      evaluate_errors(n, level_alpha == 0 ? 0 : error_for(level_alpha, sign_alpha, half_alpha),
                      level_beta == 0 ? 0 : error_for(level_beta, sign_beta, half_beta));
      next_cycle(2);
    end
    evaluate_errors(n, error_for(level_alpha, sign_alpha, half_alpha),
                    error_for(level_beta, sign_beta, half_beta));
  endtask

  task automatic arm(input int n);
    write_ref(n, is_hyst(law_of(n)) ? law_of(n) : LAW_HYST_VAR, 0, 0);
    next_cycle();
    check(model[n].armed, $sformatf("axis %0d: not armed by a reference write", n));
  endtask

  task automatic disarm_override(input int n, input int cycles = 2);
    req_override[n] = 1'b1;
    next_cycle(cycles);
    req_override[n] = 1'b0;
    next_cycle();
  endtask

  task automatic core_reset(input int cycles = 3);
    req_rst_n = 1'b0;
    next_cycle(cycles);
    req_rst_n = 1'b1;
    next_cycle(2);
  endtask

  // counts of how many times a coverage bin was reached, with a check that it was
  task automatic require(input int count, input string what);
    check(count > 0, $sformatf("not reached: %s", what));
  endtask

  `include "tb_hyst_tests.svh"

  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED %s", test_name);
      $error("watchdog: %0d cycles", watchdog_limit);
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "hyst_table";
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("trace=%d", trace_axis));
    next_cycle(4);
    req_rst_n = 1'b1;
    next_cycle(4);
    case (test_name)
      "hyst_table": test_table(0);
      "hyst_bands": test_bands(1);
      "hyst_var": test_var(2);
      "hyst_lim": test_lim(3);
      "hyst_dwell": test_dwell(0);
      "hyst_rate": test_rate(1);
      "hyst_arming": test_arming(2);
      "hyst_gating": test_gating(3);
      "hyst_random": test_random();
      default: check(1'b0, $sformatf("unknown test %s", test_name));
    endcase
    next_cycle(20);
    for (int n = 0; n < NUM_AXES; n++) begin
      note($sformatf(
           "axis %0d: %0d changes, %0d held, %0d status comparisons, %0d invariant checks, most changes in one window %0d",
           n, model[n].changes, model[n].held, status_checks[n], invariant_checks[n],
           max_window_count[n]));
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s", test_name);
      $error("%0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
