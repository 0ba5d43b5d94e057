// hysteresis law at the top level: tracking, gate-level switching limits, law changes,
// trips and datapath load

localparam int HYST_SCALE_WORD = 24;

// comparator filter of setup_axis: order 3, OSR 16, so full scale (40 A) is 2048 counts
localparam real HYST_COUNTS_PER_PU = 2048.0 * CURRENT_BASE / CURRENT_FULL_SCALE;

// comparator filter of setup_axis and the modulator clock divider at its reset value
localparam int HYST_COMP_ORDER = 3;
localparam int HYST_COMP_OSR = 16;
localparam int HYST_SDM_DIV = 20;

// Loop delay D of the current-error bound: the comparator filter's group delay, one
// comparator output interval, the path's six cycles, and from sw.state to gate_o the
// modulator's state register, the dead-time stage, the gate stage and the longer turn-on
// dead time.
function automatic int hyst_loop_delay(input axis_setup_t setup);
  int dead;
  dead = setup.dt_high > setup.dt_low ? setup.dt_high : setup.dt_low;
  return HYST_COMP_ORDER * HYST_COMP_OSR * HYST_SDM_DIV / 2 + HYST_COMP_OSR * HYST_SDM_DIV + 6
      + 3 + dead;
endfunction

// The rotor turns during the tracking tests, so the back-EMF and the turning reference make
// the path switch; the datapath's reference then steps once per sample by the angle turned.
localparam real HYST_SPEED = 100.0;
localparam int HYST_POLE_PAIRS = 4;

typedef struct {
  sid_law_e law;
  int band;
  int dwell;
  int rate_period;
  int burst;
} hyst_setup_t;

function automatic hyst_setup_t hyst_default(input sid_law_e law);
  hyst_setup_t setup;
  setup.law = law;
  setup.band = 41;
  setup.dwell = 40;
  setup.rate_period = 400;
  setup.burst = 4;
  return setup;
endfunction

// axis setup for a hysteresis law; the limited form samples at four points per period
function automatic axis_setup_t hyst_axis_setup(input sid_law_e law);
  axis_setup_t setup;
  setup = default_setup();
  setup.law = law;
  if (law == LAW_HYST_LIM) begin
    setup.sample_mode = SMP_QUAD;
    setup.osr = 25;
    setup.event_delay = 375;
  end
  return setup;
endfunction

// shadow words of the path; setup_axis commits them with the rest of the set
task automatic hyst_write_set(input int axis, input hyst_setup_t hs);
  bus_write(shadow_addr(axis, HYST_SCALE_WORD), coef_word(HYST_COUNTS_PER_PU));
  bus_write(shadow_addr(axis, PRM_HYST_BAND), {16'(hs.band), 16'(hs.band)});
  bus_write(shadow_addr(axis, PRM_HYST_DWELL), 32'(hs.dwell));
  bus_write(shadow_addr(axis, PRM_HYST_RATE), {8'h0, 8'(hs.burst), 16'(hs.rate_period)});
endtask

// a new law through a commit of the active set with only PRM_MODE.law changed
task automatic hyst_commit_law(input int axis, input sid_law_e law);
  logic [31:0] mode;
  bus_read(active_addr(axis, PRM_MODE), mode);
  mode[1:0] = 2'(law);
  bus_write(shadow_addr(axis, PRM_MODE), mode);
  bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_COMMIT);
endtask

// gate-level monitor of one axis: switching states rebuilt from the turn-off edges (a
// state change turns the conducting switch off two cycles later, whatever the dead time),
// their changes, dwell and rate, and the on-time of each phase per sample interval
int hyst_axis = 0;
bit hyst_gate_check = 1'b0;
int hyst_dwell_limit = 0;
int hyst_rate_period = 0;
int hyst_burst = 1;
logic [2:0] hyst_leg_state;
bit [2:0] hyst_leg_known;
longint hyst_changes_at[$];
int hyst_changes = 0;
int hyst_min_gap = 32'h7fff_ffff;
int hyst_dwell_violations = 0;
int hyst_rate_violations = 0;
int hyst_max_window = 0;
int hyst_on_count[3];
int hyst_interval_length = 0;
real hyst_duty_alpha[$];
real hyst_duty_beta[$];
longint hyst_duty_end[$];

logic [5:0] hyst_gate_q = '0;

initial begin
  hyst_leg_state = 3'b000;
  hyst_leg_known = 3'b000;
  foreach (hyst_on_count[k]) hyst_on_count[k] = 0;
end

function automatic void hyst_gate_clear();
  hyst_changes_at.delete();
  hyst_changes = 0;
  hyst_min_gap = 32'h7fff_ffff;
  hyst_dwell_violations = 0;
  hyst_rate_violations = 0;
  hyst_max_window = 0;
endfunction

always @(negedge clk) begin
  logic [5:0] now;
  bit changed;
  now = gate[GATES_PER_AXIS*hyst_axis+:GATES_PER_AXIS];
  changed = 1'b0;
  for (int leg = 0; leg < 3; leg++) begin
    bit high;
    bit low;
    high = now[2*leg] === 1'b1;
    low  = now[2*leg+1] === 1'b1;
    if (hyst_gate_q[2*leg] && !high) begin
      if (hyst_leg_known[leg] && hyst_leg_state[leg]) changed = 1'b1;
      hyst_leg_state[leg] = 1'b0;
    end
    if (hyst_gate_q[2*leg+1] && !low) begin
      if (hyst_leg_known[leg] && !hyst_leg_state[leg]) changed = 1'b1;
      hyst_leg_state[leg] = 1'b1;
    end
    if (!hyst_leg_known[leg] && (high || low)) begin
      hyst_leg_state[leg] = high;
      hyst_leg_known[leg] = 1'b1;
    end
  end
  if (changed && hyst_gate_check) begin
    hyst_changes++;
    if (hyst_changes_at.size() > 0) begin
      longint gap;
      gap = cycle - hyst_changes_at[hyst_changes_at.size()-1];
      if (gap < hyst_min_gap) hyst_min_gap = int'(gap);
      if (gap < hyst_dwell_limit) hyst_dwell_violations++;
    end
    hyst_changes_at.push_back(cycle);
    if (hyst_rate_period > 0) begin
      for (int j = hyst_changes_at.size() - 1; j >= 0; j--) begin
        longint window;
        int count;
        window = cycle - hyst_changes_at[j] + 1;
        count = hyst_changes_at.size() - j;
        if (count > hyst_max_window) hyst_max_window = count;
        if (count > hyst_burst + int'((window + hyst_rate_period - 1) / hyst_rate_period)) begin
          hyst_rate_violations++;
          break;
        end
      end
    end
    while (hyst_changes_at.size() > 400) void'(hyst_changes_at.pop_front());
  end
  hyst_gate_q = now;

  // on-time of the rebuilt states between sample events
  for (int k = 0; k < 3; k++) if (hyst_leg_known[k] && hyst_leg_state[k]) hyst_on_count[k]++;
  hyst_interval_length++;
  if (u_dut.events.sample_event[hyst_axis] === 1'b1) begin
    real duty[3];
    for (int k = 0; k < 3; k++) begin
      duty[k] = real'(hyst_on_count[k]) / real'(hyst_interval_length);
      hyst_on_count[k] = 0;
    end
    hyst_duty_alpha.push_back((2.0 * duty[0] - duty[1] - duty[2]) / 3.0);
    hyst_duty_beta.push_back((duty[1] - duty[2]) / sid_ref_pkg::SQRT3);
    hyst_duty_end.push_back(cycle);
    if (hyst_duty_end.size() > 64) begin
      void'(hyst_duty_alpha.pop_front());
      void'(hyst_duty_beta.pop_front());
      void'(hyst_duty_end.pop_front());
    end
    hyst_interval_length = 0;
  end
end

// Current error of the plant's alpha and beta currents against the path's reference
// register, checked in every cycle against the specification's bound: the half-band, D
// times the largest slope, the register's own change over the last D cycles, the wait of
// a change held by the dwell or the rate limit (while HELD has counted within the last
// D + wait cycles) and, under the limited form, one sample interval.
real hyst_worst_alpha;
real hyst_worst_beta;
real hyst_worst_ratio;
real hyst_worst_plain_alpha;
real hyst_worst_plain_beta;
int hyst_bound_violations = 0;
longint hyst_first_violation = -1;
string hyst_violation_text = "";
real hyst_ref_d = 0.0;
real hyst_ref_q = 0.0;
bit hyst_track = 1'b0;
real hyst_fixed_alpha = 0.0;
real hyst_fixed_beta = 0.0;
real hyst_held_term = 0.0;
int hyst_delay = 0;
int hyst_held_span = 0;
longint hyst_held_at = -1;
logic [15:0] hyst_held_q = '0;
real hyst_move_largest = 0.0;
bit hyst_held_seen = 1'b0;

// reference register of the tracked axis, as the path shows it (from the cycle after
// the write), with the cycle each value was first shown
longint hyst_reg_from[$];
real hyst_reg_alpha[$];
real hyst_reg_beta[$];

always @(negedge clk) begin
  if (u_dut.vref.valid[hyst_axis] === 1'b1 && (u_dut.vref.law[hyst_axis] == LAW_HYST_VAR
      || u_dut.vref.law[hyst_axis] == LAW_HYST_LIM)) begin
    hyst_reg_from.push_back(cycle + 1);
    hyst_reg_alpha.push_back(real'(u_dut.vref.i_alpha_ref[hyst_axis]) / HYST_COUNTS_PER_PU);
    hyst_reg_beta.push_back(real'(u_dut.vref.i_beta_ref[hyst_axis]) / HYST_COUNTS_PER_PU);
  end
  while (hyst_reg_from.size() > 2 && hyst_reg_from[1] <= cycle - 20000) begin
    void'(hyst_reg_from.pop_front());
    void'(hyst_reg_alpha.pop_front());
    void'(hyst_reg_beta.pop_front());
  end
  if (u_dut.cfg.hyst_status[hyst_axis][5][31:16] !== hyst_held_q) hyst_held_at = cycle;
  hyst_held_q = u_dut.cfg.hyst_status[hyst_axis][5][31:16];

  if (hyst_track) begin
    real theta;
    real i_alpha;
    real i_beta;
    real r_alpha;
    real r_beta;
    real d;
    real q;
    real move_alpha;
    real move_beta;
    real bound_alpha;
    real bound_beta;
    real error_alpha;
    real error_beta;
    int now;
    plant_currents(hyst_axis, d, q);
    case (hyst_axis)
      0: theta = TWO_PI * g_axis[0].u_plant.electrical_angle();
      1: theta = TWO_PI * g_axis[1].u_plant.electrical_angle();
      2: theta = TWO_PI * g_axis[2].u_plant.electrical_angle();
      default: theta = TWO_PI * g_axis[3].u_plant.electrical_angle();
    endcase
    i_alpha = (d * $cos(theta) - q * $sin(theta)) / CURRENT_BASE;
    i_beta = (d * $sin(theta) + q * $cos(theta)) / CURRENT_BASE;

    // commanded reference at the rotor angle, reported only
    r_alpha = hyst_ref_d * $cos(theta) - hyst_ref_q * $sin(theta);
    r_beta = hyst_ref_d * $sin(theta) + hyst_ref_q * $cos(theta);
    if (magnitude_of(r_alpha - i_alpha) > hyst_worst_plain_alpha) begin
      hyst_worst_plain_alpha = magnitude_of(r_alpha - i_alpha);
    end
    if (magnitude_of(r_beta - i_beta) > hyst_worst_plain_beta) begin
      hyst_worst_plain_beta = magnitude_of(r_beta - i_beta);
    end

    // register now and its change over the last D cycles
    now = -1;
    foreach (hyst_reg_from[k]) if (hyst_reg_from[k] <= cycle) now = k;
    if (now < 0) begin
      hyst_bound_violations++;
      if (hyst_first_violation < 0) begin
        hyst_first_violation = cycle;
        hyst_violation_text = "no reference written to the path";
      end
    end else begin
      move_alpha = 0.0;
      move_beta = 0.0;
      for (int k = now; k >= 0; k--) begin
        if (magnitude_of(hyst_reg_alpha[now] - hyst_reg_alpha[k]) > move_alpha) begin
          move_alpha = magnitude_of(hyst_reg_alpha[now] - hyst_reg_alpha[k]);
        end
        if (magnitude_of(hyst_reg_beta[now] - hyst_reg_beta[k]) > move_beta) begin
          move_beta = magnitude_of(hyst_reg_beta[now] - hyst_reg_beta[k]);
        end
        if (hyst_reg_from[k] <= cycle - hyst_delay) break;
      end
      if (move_alpha > hyst_move_largest) hyst_move_largest = move_alpha;
      if (move_beta > hyst_move_largest) hyst_move_largest = move_beta;
      bound_alpha = hyst_fixed_alpha + move_alpha;
      bound_beta = hyst_fixed_beta + move_beta;
      if (hyst_held_at >= 0 && cycle - hyst_held_at <= hyst_held_span) begin
        hyst_held_seen = 1'b1;
        bound_alpha += hyst_held_term;
        bound_beta += hyst_held_term;
      end
      error_alpha = magnitude_of(hyst_reg_alpha[now] - i_alpha);
      error_beta = magnitude_of(hyst_reg_beta[now] - i_beta);
      if (error_alpha > hyst_worst_alpha) hyst_worst_alpha = error_alpha;
      if (error_beta > hyst_worst_beta) hyst_worst_beta = error_beta;
      if (error_alpha / bound_alpha > hyst_worst_ratio) begin
        hyst_worst_ratio = error_alpha / bound_alpha;
      end
      if (error_beta / bound_beta > hyst_worst_ratio) hyst_worst_ratio = error_beta / bound_beta;
      if (error_alpha > bound_alpha || error_beta > bound_beta) begin
        hyst_bound_violations++;
        if (hyst_first_violation < 0) begin
          hyst_first_violation = cycle;
          hyst_violation_text = $sformatf(
              "reference %.4f %.4f, current %.4f %.4f, error %.4f %.4f, bound %.4f %.4f",
              hyst_reg_alpha[now], hyst_reg_beta[now], i_alpha, i_beta, error_alpha,
              error_beta, bound_alpha, bound_beta);
        end
      end
    end
  end
end

// fastest change of a phase-frame current in per unit per cycle: the largest inverter vector
// (two thirds of the DC link) in line with the back EMF, across the smaller inductance
function automatic real hyst_slope(input int axis);
  real inductance;
  real vdc;
  real back_emf;
  case (axis)
    0: begin
      inductance = g_axis[0].u_plant.inductance_d < g_axis[0].u_plant.inductance_q ?
          g_axis[0].u_plant.inductance_d : g_axis[0].u_plant.inductance_q;
      vdc = g_axis[0].u_plant.vdc_source;
      back_emf = TWO_PI * g_axis[0].u_plant.speed * real'(g_axis[0].u_plant.pole_pairs)
          * g_axis[0].u_plant.flux;
    end
    default: begin
      inductance = g_axis[1].u_plant.inductance_d < g_axis[1].u_plant.inductance_q ?
          g_axis[1].u_plant.inductance_d : g_axis[1].u_plant.inductance_q;
      vdc = g_axis[1].u_plant.vdc_source;
      back_emf = TWO_PI * g_axis[1].u_plant.speed * real'(g_axis[1].u_plant.pole_pairs)
          * g_axis[1].u_plant.flux;
    end
  endcase
  return (2.0 / 3.0 * vdc + magnitude_of(back_emf)) / inductance * CYCLE_TIME / CURRENT_BASE;
endfunction

task automatic hyst_set_reference(input int axis, input real id_ref, input real iq_ref);
  set_reference(axis, id_ref, iq_ref);
  hyst_ref_d = id_ref;
  hyst_ref_q = iq_ref;
endtask

// Plant settings change at the falling edge, because the plant steps at the rising edge, where
// a test resumes after a wait or a bus transfer, in an order that is not defined.
task automatic hyst_plant_speed(input int axis, input real speed);
  @(negedge clk);
  plant_set_speed(axis, speed);
endtask

// bring up axis 0 under a hysteresis law with the gate checks armed
task automatic hyst_bring_up(input axis_setup_t setup, input hyst_setup_t hs,
                            input real speed = HYST_SPEED);
  axis_setup_t setups[NUM_AXES];
  foreach (setups[i]) setups[i] = default_setup();
  setups[0] = setup;
  hyst_axis = 0;
  hyst_write_set(0, hs);
  bring_up(4'b0001, setups, 1'b0);
  hyst_plant_speed(0, speed);
  hyst_dwell_limit = hs.law == setup.law ? hs.dwell : 0;
  hyst_rate_period = hs.rate_period;
  hyst_burst = hs.burst == 0 ? 1 : hs.burst;
endtask

// terms of the current-error bound from the axis's own settings; the limited form takes
// both bands as zero and waits up to one sample interval for an event
task automatic hyst_set_bound(input int axis, input axis_setup_t setup, input hyst_setup_t hs);
  real slope;
  int interval;
  int wait_held;
  int events_per_period;
  slope = hyst_slope(axis);
  hyst_delay = hyst_loop_delay(setup);
  case (setup.sample_mode)
    SMP_QUAD: events_per_period = 4;
    SMP_BOTH: events_per_period = 2;
    default: events_per_period = 1;
  endcase
  interval = hs.law == LAW_HYST_LIM ? 2 * setup.period / events_per_period : 0;
  hyst_fixed_alpha = (hs.law == LAW_HYST_VAR ? real'(hs.band) / HYST_COUNTS_PER_PU : 0.0)
      + slope * real'(hyst_delay + interval);
  hyst_fixed_beta = hyst_fixed_alpha;

  // a held change waits for the dwell or for the next token, and under the limited form
  // for the event after that
  wait_held = hs.rate_period > hs.dwell ? hs.rate_period : hs.dwell;
  if (interval > 0) wait_held = (wait_held + interval - 1) / interval * interval;
  hyst_held_term = slope * real'(wait_held);
  hyst_held_span = hyst_delay + interval + wait_held;
endtask

// measure tracking and switching over a window and check both against the limits
task automatic hyst_measure(input int cycles, input axis_setup_t setup, input hyst_setup_t hs,
                            input string label);
  real rate;
  hyst_set_bound(hyst_axis, setup, hs);
  hyst_worst_alpha = 0.0;
  hyst_worst_beta = 0.0;
  hyst_worst_ratio = 0.0;
  hyst_worst_plain_alpha = 0.0;
  hyst_worst_plain_beta = 0.0;
  hyst_bound_violations = 0;
  hyst_first_violation = -1;
  hyst_violation_text = "";
  hyst_move_largest = 0.0;
  hyst_held_seen = 1'b0;
  hyst_gate_clear();
  hyst_gate_check = 1'b1;
  hyst_track = 1'b1;
  wait_cycles(cycles);
  hyst_track = 1'b0;
  hyst_gate_check = 1'b0;
  rate = real'(hyst_changes) / (real'(cycles) * CYCLE_TIME) / 1000.0;
  note($sformatf(
       "%s: current error against the path's reference alpha %.4f beta %.4f per unit, bound %.4f (half-band and D = %0d cycles at slope %.4e per cycle) plus the reference's change over D (largest %.4f)%s, worst error over bound %.3f; against the commanded reference %.4f %.4f",
       label, hyst_worst_alpha, hyst_worst_beta, hyst_fixed_alpha, hyst_delay,
       hyst_slope(hyst_axis), hyst_move_largest,
       hyst_held_seen ? $sformatf(" plus %.4f for held changes", hyst_held_term) : "",
       hyst_worst_ratio, hyst_worst_plain_alpha, hyst_worst_plain_beta));
  note($sformatf(
       "%s: %0d changes in %0d cycles (%.1f thousand per second), shortest gap %0d cycles (dwell %0d), most changes in one window %0d (burst %0d, period %0d)",
       label, hyst_changes, cycles, rate, hyst_min_gap, hyst_dwell_limit, hyst_max_window,
       hyst_burst, hyst_rate_period));
  check(hyst_changes > 0, $sformatf("%s: no switching at the gates", label));
  check(hyst_bound_violations == 0, $sformatf(
        "%s: current error over the bound in %0d cycles, first in cycle %0d: %s", label,
        hyst_bound_violations, hyst_first_violation, hyst_violation_text));
  check(hyst_dwell_violations == 0, $sformatf(
        "%s: %0d changes at the gates closer than the dwell of %0d cycles", label,
        hyst_dwell_violations, hyst_dwell_limit));
  check(hyst_rate_violations == 0, $sformatf(
        "%s: %0d windows over the rate limit at the gates", label, hyst_rate_violations));
endtask

task automatic hyst_check_law_in_use(input int axis, input bit hyst, input string label);
  logic [31:0] data;
  bus_read(status_addr(axis, ST_PWM_FIRST), data);
  check(data[21] == hyst, $sformatf("%s: modulator hysteresis bit %0b", label, data[21]));
endtask

// current tracking under one form
task automatic test_hyst_track(input sid_law_e law);
  axis_setup_t setup;
  hyst_setup_t hs;
  setup = hyst_axis_setup(law);
  hs = hyst_default(law);
  hyst_bring_up(setup, hs);
  hyst_check_law_in_use(0, 1'b1, "after bring-up");
  hyst_set_reference(0, 0.0, 0.2);
  wait_cycles(20000);

  hyst_measure(60000, setup, hs, law == LAW_HYST_VAR ? "variable form" : "limited form");
  hyst_set_reference(0, 0.1, -0.15);
  wait_cycles(20000);
  hyst_measure(40000, setup, hs, "after a second step");
  check(u_driver.violations(0) == 0, "gate driver violations");
endtask

// the applied voltage of the sample interval that ended at the given event, as fractions
// of the DC link, from the rebuilt switching states
function automatic bit hyst_duty_at(input longint event_cycle, output real alpha,
                                    output real beta);
  foreach (hyst_duty_end[i]) begin
    if (hyst_duty_end[i] == event_cycle) begin
      alpha = hyst_duty_alpha[i];
      beta = hyst_duty_beta[i];
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// sample events and voltage references of axis 0
longint hyst_events[$];
longint hyst_vref_at[$];
sid_law_e hyst_vref_law[$];
real hyst_vref_alpha[$];
real hyst_vref_beta[$];

always @(negedge clk) begin
  if (u_dut.events.sample_event[0] === 1'b1) begin
    hyst_events.push_back(cycle);
    if (hyst_events.size() > 64) void'(hyst_events.pop_front());
  end
  if (u_dut.vref.valid[0] === 1'b1) begin
    hyst_vref_at.push_back(cycle);
    hyst_vref_law.push_back(u_dut.vref.law[0]);
    hyst_vref_alpha.push_back(from_q15(u_dut.vref.v_alpha[0]));
    hyst_vref_beta.push_back(from_q15(u_dut.vref.v_beta[0]));
    if (hyst_vref_at.size() > 64) begin
      void'(hyst_vref_at.pop_front());
      void'(hyst_vref_law.pop_front());
      void'(hyst_vref_alpha.pop_front());
      void'(hyst_vref_beta.pop_front());
    end
  end
end

// the first voltage of a compare law after hysteresis continues from the voltage applied
// in the last interval measured under hysteresis (the interval that ended at the event
// of the last hysteresis job), not from zero
task automatic hyst_check_continuity(input sid_law_e law, input longint since, input real limit,
                                     input string label);
  longint start;
  int first;
  start = cycle;
  first = -1;
  while (first < 0 && cycle - start < 20000) begin
    wait_cycles(10);
    foreach (hyst_vref_at[i]) begin
      if (first < 0 && hyst_vref_at[i] > since && hyst_vref_law[i] == law) first = i;
    end
  end
  check(first >= 0, $sformatf("%s: no voltage reference of the new law", label));
  if (first >= 0) begin
    longint job_event;
    longint previous_event;
    real alpha;
    real beta;
    real error;
    real applied;
    real distance;
    int hold;
    job_event = -1;
    previous_event = -1;
    foreach (hyst_events[i]) begin
      if (hyst_events[i] < hyst_vref_at[first]) begin
        previous_event = job_event;
        job_event = hyst_events[i];
      end
    end
    check(previous_event >= 0 && hyst_duty_at(previous_event, alpha, beta), $sformatf(
          "%s: no measured interval before the last hysteresis job", label));
    applied = $sqrt(alpha * alpha + beta * beta);

    // the changeover applies the hold voltage that the last hysteresis job sent, and the preload
    // reproduces it; the voltage measured under hysteresis must differ from it, or the check could
    // not tell the two rules apart
    hold = -1;
    for (int i = 0; i < first; i++) begin
      if (hyst_vref_law[i] == LAW_HYST_VAR || hyst_vref_law[i] == LAW_HYST_LIM) hold = i;
    end
    check(hold >= 0, $sformatf("%s: no hysteresis reference before the first voltage", label));
    if (hold < 0) return;
    error = $sqrt((hyst_vref_alpha[first] - hyst_vref_alpha[hold]) *
                  (hyst_vref_alpha[first] - hyst_vref_alpha[hold]) +
                  (hyst_vref_beta[first] - hyst_vref_beta[hold]) *
                  (hyst_vref_beta[first] - hyst_vref_beta[hold]));
    distance = $sqrt((alpha - hyst_vref_alpha[hold]) * (alpha - hyst_vref_alpha[hold]) +
                     (beta - hyst_vref_beta[hold]) * (beta - hyst_vref_beta[hold]));
    note($sformatf(
         "%s: first voltage %.4f %.4f, hold of the last hysteresis job %.4f %.4f, difference %.4f; measured under hysteresis %.4f %.4f (magnitude %.4f)",
         label, hyst_vref_alpha[first], hyst_vref_beta[first], hyst_vref_alpha[hold],
         hyst_vref_beta[hold], error, alpha, beta, applied));
    check(distance > 0.05, $sformatf(
          "%s: stimulus: measured voltage within %.4f of the hold, too close to tell", label, distance));
    check(error <= 0.02, $sformatf(
          "%s: first voltage off the hold voltage by %.4f of the DC link", label, error));
  end
endtask

// hysteresis to PI in the middle of a current step
task automatic test_hyst_to_pi();
  axis_setup_t setup;
  hyst_setup_t hs;
  longint change;
  sid_prm_words_t prm;
  logic [31:0] count;
  setup = hyst_axis_setup(LAW_HYST_VAR);
  hs = hyst_default(LAW_HYST_VAR);
  hyst_bring_up(setup, hs, 0.0);
  hyst_set_reference(0, 0.0, 0.05);
  wait_cycles(20000);
  hyst_set_reference(0, 0.0, 0.35);

  // commit once the path drives the step, so the last hysteresis interval carries it
  begin
    int changes_before;
    longint start;
    hyst_gate_check = 1'b1;
    changes_before = hyst_changes;
    start = cycle;
    while (hyst_changes == changes_before && cycle - start < 10000) wait_cycles(1);
    hyst_gate_check = 1'b0;
    check(hyst_changes > changes_before, "hysteresis to PI: no switching after the step");
  end
  wait_cycles(3 * setup.period);
  read_active_set(0, prm);
  change = cycle;
  hyst_commit_law(0, LAW_PI);
  wait_commit_bus(0);

  // the latest record is the last hysteresis job (or one before it)
  bus_read(status_addr(0, ST_DP_FIRST + 7), count);
  count = count - 1;
  fork
    hyst_check_continuity(LAW_PI, change, setup.vlimit, "hysteresis to PI");
    hyst_check_pi_settling(prm, setup.vlimit, 0.0, 0.35, count, 40);
  join
  hyst_check_law_in_use(0, 1'b0, "after the change to PI");
  begin
    real d;
    real q;
    plant_currents(0, d, q);
    note($sformatf("PI after hysteresis: plant id %.4f iq %.4f, target 0 0.35", d / CURRENT_BASE,
                   q / CURRENT_BASE));
    check(q / CURRENT_BASE > 0.2, $sformatf("PI after hysteresis: iq %.4f lost the step",
                                            q / CURRENT_BASE));
  end
  check(u_driver.violations(0) == 0, "gate driver violations");
endtask

// After the change the PI law starts from the last voltage applied under hysteresis (U =
// V m of the last hysteresis job's record): the init job preloads I = U - u, and every later
// job follows the PI law from there. The law is run here on each job's reported currents
// and V (speed zero, W = 0) and each reported voltage must match within 4 LSB of Q1.15,
// job by job over the settling window, so the whole settling is the specification's.
task automatic hyst_check_pi_settling(input sid_prm_words_t prm, input real limit,
                                      input real id_ref, input real iq_ref,
                                      input logic [31:0] after, input int jobs);
  logic [31:0] count;
  logic [31:0] previous;
  logic [31:0] words[8];
  real kp_d;
  real kp_q;
  real ki_d;
  real ki_q;
  real kb;
  real u_d;
  real u_q;
  real int_d;
  real int_q;
  bit have_u;
  int pi_jobs;
  int worst_lsb;
  int last_job;
  real first_error;
  real last_error;
  kp_d = sid_ref_pkg::coef_value(prm[PRM_KP_D]);
  kp_q = sid_ref_pkg::coef_value(prm[PRM_KP_Q]);
  ki_d = sid_ref_pkg::coef_value(prm[PRM_KI_D]);
  ki_q = sid_ref_pkg::coef_value(prm[PRM_KI_Q]);
  kb = sid_ref_pkg::coef_value(prm[PRM_KB]);
  have_u = 1'b0;
  pi_jobs = 0;
  worst_lsb = 0;
  last_job = -1;
  first_error = 0.0;
  last_error = 0.0;
  count = after;
  for (int job = 0; job < jobs + 20 && pi_jobs < jobs; job++) begin
    real i_d;
    real i_q;
    real volts;
    real e_d;
    real e_q;
    real v_d;
    real v_q;
    real m_d;
    real m_q;
    real size;
    real scale;
    int lsb_d;
    int lsb_q;
    sid_law_e law;
    previous = count;
    read_next_job(count, 10000, count, words);
    check(count == previous + 1, $sformatf("hysteresis to PI: job %0d read after job %0d", count,
                                           previous));
    law = sid_law_e'(words[6][5:4]);
    i_d = from_q15(words[0][15:0]);
    i_q = from_q15(words[1][15:0]);
    volts = sid_ref_pkg::wide_value(words[5]);
    if (law == LAW_HYST_VAR || law == LAW_HYST_LIM) begin
      check(pi_jobs == 0, "hysteresis to PI: hysteresis job after the first PI job");
      // hold voltage of the job: R i at standstill with W = 0, limited by the circle
      u_d = sid_ref_pkg::coef_value(prm[PRM_R]) * i_d;
      u_q = sid_ref_pkg::coef_value(prm[PRM_R]) * i_q;
      size = $sqrt(u_d * u_d + u_q * u_q) / volts;
      if (size > limit) begin
        u_d = u_d * limit / size;
        u_q = u_q * limit / size;
      end
      have_u = 1'b1;
      continue;
    end
    check(law == LAW_PI, $sformatf("hysteresis to PI: job of law %0d", law));
    check(have_u, "hysteresis to PI: no hysteresis job read before the first PI job");
    e_d = id_ref - i_d;
    e_q = iq_ref - i_q;
    if (pi_jobs == 0) begin
      check(words[6][2] && !words[6][6] && !words[6][3], $sformatf(
            "hysteresis to PI: first PI job has flags %02h, expected init without restart",
            words[6][6:0]));
      int_d = u_d - kp_d * e_d;
      int_q = u_q - kp_q * e_q;
      first_error = $sqrt(e_d * e_d + e_q * e_q);
    end
    v_d = kp_d * e_d + int_d;
    v_q = kp_q * e_q + int_q;
    m_d = v_d / volts;
    m_q = v_q / volts;
    size = $sqrt(m_d * m_d + m_q * m_q);
    scale = size > limit ? limit / size : 1.0;
    int_d = int_d + ki_d * e_d + kb * (scale - 1.0) * v_d;
    int_q = int_q + ki_q * e_q + kb * (scale - 1.0) * v_q;
    lsb_d = int'($floor(magnitude_of(from_q15(words[2][15:0]) - scale * m_d) * 32768.0));
    lsb_q = int'($floor(magnitude_of(from_q15(words[3][15:0]) - scale * m_q) * 32768.0));
    if (lsb_d > worst_lsb) worst_lsb = lsb_d;
    if (lsb_q > worst_lsb) worst_lsb = lsb_q;
    if (pi_jobs < 4 || pi_jobs == jobs - 1 || lsb_d > 4 || lsb_q > 4) begin
      note($sformatf(
           "hysteresis to PI: PI job %0d: id %.4f iq %.4f, vd %.5f vq %.5f, law gives %.5f %.5f (integrators %.4f %.4f)",
           pi_jobs, i_d, i_q, from_q15(words[2][15:0]), from_q15(words[3][15:0]), scale * m_d,
           scale * m_q, int_d, int_q));
    end
    check(lsb_d <= 4 && lsb_q <= 4, $sformatf(
          "hysteresis to PI: PI job %0d output %.5f %.5f, the PI law from the preload gives %.5f %.5f",
          pi_jobs, from_q15(words[2][15:0]), from_q15(words[3][15:0]), scale * m_d, scale * m_q));
    last_error = $sqrt(e_d * e_d + e_q * e_q);
    pi_jobs++;
  end
  check(pi_jobs == jobs, $sformatf("hysteresis to PI: %0d PI jobs read, %0d wanted", pi_jobs,
                                   jobs));
  note($sformatf(
       "hysteresis to PI: %0d PI jobs follow the law from the preload (worst %0d LSB); current error %.4f at the change, %.4f after %0d samples",
       pi_jobs, worst_lsb, first_error, last_error, pi_jobs));
endtask

// PI to hysteresis in the middle of a current step: the states take over at the load
// point of the first hysteresis reference and the current tracks
task automatic test_pi_to_hyst();
  axis_setup_t setup;
  hyst_setup_t hs;
  axis_setup_t setups[NUM_AXES];
  longint rise;
  longint load;
  foreach (setups[i]) setups[i] = default_setup();
  hs = hyst_default(LAW_HYST_VAR);
  hyst_write_set(0, hs);
  bring_up(4'b0001, setups, 1'b0);
  hyst_plant_speed(0, HYST_SPEED);
  hyst_dwell_limit = hs.dwell;
  hyst_rate_period = hs.rate_period;
  hyst_burst = hs.burst;
  hyst_set_reference(0, 0.0, 0.05);
  wait_cycles(40000);
  hyst_set_reference(0, 0.0, 0.3);
  wait_cycles(3000);
  hyst_commit_law(0, LAW_HYST_VAR);
  rise = -1;
  load = -1;
  begin
    longint start;
    logic [15:0] transfers;
    start = cycle;
    transfers = u_dut.cfg.pwm_status[0][4][15:0];
    while (rise < 0 && cycle - start < 20000) begin
      @(negedge clk);
      if (u_dut.cfg.pwm_status[0][4][15:0] !== transfers) load = cycle;
      transfers = u_dut.cfg.pwm_status[0][4][15:0];
      if (u_dut.sw.hyst_active[0] === 1'b1) rise = cycle;
    end
  end
  check(rise >= 0, "the modulator never took the hysteresis states");
  check(rise >= 0 && load >= rise - 1 && load <= rise, $sformatf(
        "hysteresis taken in cycle %0d, last transfer %0d", rise, load));
  wait_cycles(20000);
  hyst_measure(40000, setups[0], hs, "after PI to hysteresis");
  check(u_driver.violations(0) == 0, "gate driver violations");
endtask

// the sample of the first deadbeat job after a change of law on axis 0
localparam real HYST_CHANGE_SHARE = 0.02;
bit hyst_change_watch = 1'b0;
int hyst_change_sample = -1;

always @(negedge clk) begin
  if (hyst_change_watch && u_dut.job.issue === 1'b1 && u_dut.job.kind == JOB_CONTROL
      && u_dut.job.axis == 0 && u_dut.job.law == LAW_DEADBEAT) begin
    hyst_change_sample = vertex_q[0].size() - 1;
    hyst_change_watch  = 1'b0;
  end
end

// hysteresis to deadbeat on a matched plant: the first deadbeat job predicts with the
// voltage applied under hysteresis, so the step still lands in two samples, and the change
// is bumpless: from the third sample after it iq is within 2% of the reference, and on the
// way it stays within 2% of the band from the current at the change to the reference
task automatic test_hyst_to_deadbeat();
  axis_setup_t setup;
  hyst_setup_t hs;
  axis_setup_t setups[NUM_AXES];
  int step_index;
  longint change;
  setup = deadbeat_setup();
  setup.law = LAW_HYST_VAR;
  hs = hyst_default(LAW_HYST_VAR);
  foreach (setups[i]) setups[i] = setup;
  hyst_write_set(0, hs);
  jsb_start();
  deadbeat_bring_up(4'b0001, setups);
  hyst_dwell_limit = hs.dwell;
  hyst_rate_period = hs.rate_period;
  hyst_burst = hs.burst;
  hyst_set_reference(0, 0.0, 0.05);
  wait_cycles(20000);

  // the step reaches the path with the next job; the commit applies with the job after,
  // which is the first deadbeat job, while the path drives the step
  wait_compares(0);
  hyst_set_reference(0, 0.0, 0.25);
  wait_compares(0);
  step_index = vertex_q[0].size();
  change = cycle;
  hyst_change_sample = -1;
  hyst_change_watch = 1'b1;
  hyst_commit_law(0, LAW_DEADBEAT);
  wait_commit_bus(0);
  hyst_check_deadbeat_start(setup, change, 0.25);
  wait_vertices(0, step_index + 14);
  check(hyst_change_sample >= 0, "hysteresis to deadbeat: no deadbeat job seen");
  if (hyst_change_sample >= 0) hyst_check_bumpless(hyst_change_sample, 0.25);
  note($sformatf("hysteresis to deadbeat: iq at carrier points from the change: %.4f %.4f %.4f %.4f",
                 vertex_q[0][step_index], vertex_q[0][step_index+1], vertex_q[0][step_index+2],
                 vertex_q[0][step_index+3]));
  check(magnitude_of(vertex_q[0][step_index+12] - 0.25) <= PI_SETTLE_BAND
        && magnitude_of(vertex_d[0][step_index+12]) <= PI_SETTLE_BAND, $sformatf(
        "hysteresis to deadbeat: current %.4f %.4f not on the reference after twelve samples",
        vertex_d[0][step_index+12], vertex_q[0][step_index+12]));
  check(u_driver.violations(0) == 0, "gate driver violations");
  check_share_field(0, setup);
  jsb_report(4'b0001, "hysteresis to deadbeat");
endtask

// iq at the carrier points from the sample of the first job after a change of law: within
// the share of the reference from the third sample on, and never further than that share
// outside the band from the current at the change to the reference
task automatic hyst_check_bumpless(input int change_sample, input real iq_ref);
  localparam int SAMPLES = 12;
  real allowed;
  real low;
  real high;
  real worst_band;
  real worst_settled;
  string line;
  wait_vertices(0, change_sample + SAMPLES);
  allowed = HYST_CHANGE_SHARE * magnitude_of(iq_ref);
  low = vertex_q[0][change_sample] < iq_ref ? vertex_q[0][change_sample] : iq_ref;
  high = vertex_q[0][change_sample] < iq_ref ? iq_ref : vertex_q[0][change_sample];
  worst_band = 0.0;
  worst_settled = 0.0;
  line = "";
  for (int k = 0; k < SAMPLES; k++) begin
    real iq;
    real outside;
    iq = vertex_q[0][change_sample+k];
    line = {line, $sformatf(" %.4f", iq)};
    outside = iq < low ? low - iq : (iq > high ? iq - high : 0.0);
    if (outside > worst_band) worst_band = outside;
    if (k >= 3 && magnitude_of(iq - iq_ref) > worst_settled) worst_settled = magnitude_of(iq - iq_ref);
  end
  note($sformatf(
       "hysteresis to deadbeat: iq at carrier points from the first deadbeat sample:%s; furthest outside the band %.4f to %.4f by %.4f, furthest from the reference from the third sample %.4f (each limit %.4f)",
       line, low, high, worst_band, worst_settled, allowed));
  note($sformatf("hysteresis to deadbeat: reported less plant current, d/q, from the first deadbeat sample:%s",
                 sample_errors(0, change_sample, SAMPLES)));
  check(worst_settled <= allowed, $sformatf(
        "hysteresis to deadbeat: iq %.4f off the reference %.4f from the third sample after the change",
        worst_settled, iq_ref));
  check(worst_band <= allowed, $sformatf(
        "hysteresis to deadbeat: iq leaves the band %.4f to %.4f on the way by %.4f (limit %.4f)",
        low, high, worst_band, allowed));
endtask

// The first deadbeat job after hysteresis predicts with U, the hold voltage of the last
// hysteresis job. The deadbeat law from its prediction on (speed zero, the rotor stands) is
// evaluated on the job's reported currents, which are sample-corrected, and V with that U,
// and with U rebuilt from the gates to show that the two can be told apart. The correction
// itself, from the measured voltage to the hold, is scored by the job scoreboard.
task automatic hyst_check_deadbeat_start(input axis_setup_t setup, input longint since,
                                         input real iq_ref);
  logic [31:0] count;
  logic [31:0] words[8];
  int first;
  longint job_event;
  longint previous_event;
  real alpha;
  real beta;
  real theta;
  real u_d;
  real u_q;
  real expect_d[2];
  real expect_q[2];
  real seen_d;
  real seen_q;
  real hold_d;
  real hold_q;
  int hold;
  bus_read(status_addr(0, ST_DP_FIRST + 7), count);
  first = -1;
  for (int tries = 0; tries < 6 && first < 0; tries++) begin
    read_job(0, count, 20000, count, words);
    if (words[6][5:4] == LAW_DEADBEAT) first = 1;
  end
  check(first >= 0, "hysteresis to deadbeat: no deadbeat job");
  if (first < 0) return;
  job_event = -1;
  previous_event = -1;
  hold = -1;
  foreach (hyst_vref_at[i]) begin
    if (first == 1 && (hyst_vref_law[i] == LAW_HYST_VAR || hyst_vref_law[i] == LAW_HYST_LIM)) hold = i;
    if (hyst_vref_at[i] > since && hyst_vref_law[i] == LAW_DEADBEAT && first == 1) begin
      foreach (hyst_events[j]) begin
        if (hyst_events[j] < hyst_vref_at[i]) begin
          previous_event = job_event;
          job_event = hyst_events[j];
        end
      end
      first = 2;
    end
  end
  check(previous_event >= 0 && hyst_duty_at(previous_event, alpha, beta),
        "hysteresis to deadbeat: no measured interval before the first deadbeat job");
  plant_settle();
  check(hold >= 0, "hysteresis to deadbeat: no hysteresis reference before the first deadbeat job");
  if (hold < 0) return;
  theta = TWO_PI * g_axis[0].u_plant.electrical_angle();
  u_d = (alpha * $cos(theta) + beta * $sin(theta)) * g_axis[0].u_plant.vdc_source / VOLTAGE_BASE;
  u_q = (beta * $cos(theta) - alpha * $sin(theta)) * g_axis[0].u_plant.vdc_source / VOLTAGE_BASE;
  hold_d = (hyst_vref_alpha[hold] * $cos(theta) + hyst_vref_beta[hold] * $sin(theta)) *
      g_axis[0].u_plant.vdc_source / VOLTAGE_BASE;
  hold_q = (hyst_vref_beta[hold] * $cos(theta) - hyst_vref_alpha[hold] * $sin(theta)) *
      g_axis[0].u_plant.vdc_source / VOLTAGE_BASE;

  // variant 0 predicts with the hold voltage that the last hysteresis job sent, turned to d and q
  // at the rotor's angle, variant 1 with the voltage rebuilt from the gates
  for (int variant = 0; variant < 2; variant++) begin
    real i_d;
    real i_q;
    real i_d1;
    real i_q1;
    real v_d;
    real v_q;
    real volts;
    real m_d;
    real m_q;
    real size;
    i_d = from_q15(words[0][15:0]);
    i_q = from_q15(words[1][15:0]);
    volts = sid_ref_pkg::wide_value(words[5]);
    i_d1 = i_d + setup.ts / setup.ld * ((variant == 0 ? hold_d : u_d) - setup.r * i_d);
    i_q1 = i_q + setup.ts / setup.lq * ((variant == 0 ? hold_q : u_q) - setup.r * i_q);
    v_d = setup.r * i_d1 + setup.ld / setup.ts * (0.0 - i_d1);
    v_q = setup.r * i_q1 + setup.lq / setup.ts * (iq_ref - i_q1);
    m_d = v_d / volts;
    m_q = v_q / volts;
    size = $sqrt(m_d * m_d + m_q * m_q);
    if (size > setup.vlimit) begin
      m_d = m_d * setup.vlimit / size;
      m_q = m_q * setup.vlimit / size;
    end
    expect_d[variant] = m_d;
    expect_q[variant] = m_q;
  end
  seen_d = from_q15(words[2][15:0]);
  seen_q = from_q15(words[3][15:0]);
  note($sformatf(
       "hysteresis to deadbeat: first job id %.4f iq %.4f, output %.4f %.4f, expected %.4f %.4f from the hold voltage %.4f %.4f of the last hysteresis job (from the gates' voltage %.4f %.4f: %.4f %.4f)",
       from_q15(words[0][15:0]), from_q15(words[1][15:0]), seen_d, seen_q, expect_d[0],
       expect_q[0], hold_d, hold_q, u_d, u_q, expect_d[1], expect_q[1]));
  check(vector_error(seen_d, seen_q, expect_d[0], expect_q[0]) <= 0.03, $sformatf(
        "hysteresis to deadbeat: first output %.4f %.4f, expected %.4f %.4f from the hold voltage",
        seen_d, seen_q, expect_d[0], expect_q[0]));
  check(vector_error(expect_d[0], expect_q[0], expect_d[1], expect_q[1]) > 0.06,
        "hysteresis to deadbeat: stimulus: the hold and the gates' voltage give outputs too close to tell");
endtask

// a comparator over its threshold while the axis runs hysteresis: every gate of the axis
// safe within the trip bound, counted from the flag
task automatic test_hyst_trip();
  axis_setup_t setup;
  hyst_setup_t hs;
  longint flag_at;
  longint safe_at;
  longint start;
  setup = hyst_axis_setup(LAW_HYST_VAR);
  hs = hyst_default(LAW_HYST_VAR);
  hyst_bring_up(setup, hs);
  hyst_set_reference(0, 0.0, 0.2);
  wait_cycles(20000);
  hyst_measure(10000, setup, hs, "before the trip");
  check(gate[5:0] != 6'b0, "stimulus: gates off before the trip");

  // phase a at 0.75 of full scale against a threshold of 0.6
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 4), {16'(-1229), 16'(1229)});
  @(negedge clk);
  plant_freeze(0, 1'b1);
  plant_set_angle(0, 0.0);
  plant_set_currents(0, 0.75 * CURRENT_FULL_SCALE, 0.0);
  flag_at = -1;
  safe_at = -1;
  start = cycle;
  while (safe_at < 0 && cycle - start < 10000) begin
    @(negedge clk);
    if (flag_at < 0 && (u_dut.comp.over_high[0] != '0 || u_dut.comp.under_low[0] != '0)) begin
      flag_at = cycle;
    end
    if (flag_at >= 0 && gate[5:0] == 6'b0) safe_at = cycle;
  end
  check(flag_at >= 0, "no comparator flag");
  check(safe_at >= 0 && safe_at - flag_at <= 10, $sformatf(
        "gates safe %0d cycles after the comparator flag (bound 10)", safe_at - flag_at));
  note($sformatf("comparator flag to all six gates off: %0d cycles", safe_at - flag_at));
  wait_cycles(20);
  check(u_dut.sw.valid[0] === 1'b0, "hysteresis path still armed after the trip");
  check_stays_safe(1'b0, 2000, "after the trip under hysteresis");
  @(negedge clk);
  plant_settle();
  g_axis[0].u_plant.i_d = 0.0;
  plant_freeze(0, 1'b0);
  check(u_driver.violations(0) == 0, "gate driver violations");
endtask

// hysteresis on axis 0 while axes 1 to 3 run deadbeat at the target load: every change
// of axis 0's state comes exactly six cycles after a comparator output, so the datapath's
// load cannot move it, and the other axes keep their latency
int hyst_load_changes = 0;
int hyst_load_late = 0;
bit hyst_load_watch = 1'b0;
longint hyst_comp_at = -100;
logic [2:0] hyst_state_q = '0;

always @(negedge clk) begin
  if (u_dut.comp.valid[0] === 1'b1) hyst_comp_at = cycle;
  if (hyst_load_watch && u_dut.sw.valid[0] === 1'b1 && u_dut.sw.state[0] !== hyst_state_q) begin
    hyst_load_changes++;
    if (cycle - hyst_comp_at != 6) hyst_load_late++;
  end
  hyst_state_q = u_dut.sw.state[0];
end

task automatic test_hyst_load();
  axis_setup_t setups[NUM_AXES];
  hyst_setup_t hs;
  logic [31:0] total;
  logic [31:0] dp;
  foreach (setups[i]) begin
    setups[i] = deadbeat_setup();
    setups[i].phase = 500 * i;
  end
  setups[0] = hyst_axis_setup(LAW_HYST_VAR);
  // the bring-up waits out the speed timeout of axis 0, and the deadbeat axes' shorter one
  // leaves every rotor stopped just the same
  setups[0].speed_timeout = setups[1].speed_timeout;
  hs = hyst_default(LAW_HYST_VAR);
  hs.dwell = 0;
  hs.rate_period = 0;
  hyst_write_set(0, hs);
  hyst_axis = 0;
  hyst_dwell_limit = 0;
  hyst_rate_period = 0;
  deadbeat_bring_up(4'b1111, setups);
  for (int axis = 1; axis < NUM_AXES; axis++) set_reference(axis, 0.0, 0.05 * real'(axis));
  hyst_set_reference(0, 0.0, 0.2);
  wait_cycles(20000);
  hyst_load_watch = 1'b1;
  measure_open(total, dp);
  hyst_measure(60000, setups[0], hs, "hysteresis beside three deadbeat axes");
  measure_close(4'b1110, 1'b0, total, dp, "three deadbeat axes beside hysteresis");
  hyst_load_watch = 1'b0;
  note($sformatf("axis 0: %0d state changes, %0d not six cycles after a comparator output",
                 hyst_load_changes, hyst_load_late));
  check(hyst_load_changes > 0, "no state change under load");
  check(hyst_load_late == 0, $sformatf("%0d state changes moved by the load", hyst_load_late));
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    check(u_driver.violations(axis) == 0, $sformatf("axis %0d gate driver violations", axis));
  end
endtask

`SID_TEST("hyst_track_var", test_hyst_track(LAW_HYST_VAR))
`SID_TEST("hyst_track_lim", test_hyst_track(LAW_HYST_LIM))
`SID_TEST("hyst_to_pi", test_hyst_to_pi())
`SID_TEST("hyst_from_pi", test_pi_to_hyst())
`SID_TEST("hyst_to_deadbeat", test_hyst_to_deadbeat())
`SID_TEST("hyst_trip", test_hyst_trip())
`SID_TEST("hyst_load", test_hyst_load())
