// machine parameters in per unit: currents over CURRENT_BASE, voltages over VOLTAGE_BASE,
// times over TIME_BASE, speeds in radians per TIME_BASE
localparam real TIME_BASE = 50.0e-6;
localparam real CYCLE_TIME = 2.5e-9;
localparam real TWO_PI = 6.28318530717958647692;

// the deadbeat plants: a step of 0.2 per unit stays inside a circle of 0.55 in one sample
localparam real DB_LD = 25.0e-6;
localparam real DB_LQ = 30.0e-6;
localparam real DB_STEP_SHARE = 0.02;

// datapath enable per deadbeat job: busy in cycles 1 to 118 and three drain cycles
localparam int DP_ENABLE_PER_JOB = 121;

// a deadbeat job scored from its reported values may differ by this many Q1.15 counts
localparam real DB_SCORE_COUNTS = 6.0;

// first half-moment of the sinc3 kernel in decimation intervals (quadratic B-spline), and
// the modulator clock divider after reset
localparam real SINC3_HALF_MOMENT = 0.203125;
localparam int SDM_DIVIDER = 20;

// plant current at every carrier point, read at the sample events
localparam int HISTORY = 4096;
real vertex_d[NUM_AXES][$];
real vertex_q[NUM_AXES][$];
int vertex_delay[NUM_AXES] = '{default: 1500};

for (genvar axis = 0; axis < NUM_AXES; axis++) begin : g_vertex
  real history_d[HISTORY];
  real history_q[HISTORY];

  always @(negedge clk) begin
    history_d[cycle%HISTORY] = g_axis[axis].u_plant.i_d / CURRENT_BASE;
    history_q[cycle%HISTORY] = g_axis[axis].u_plant.i_q / CURRENT_BASE;
    if (u_dut.events.sample_event[axis] === 1'b1 && cycle >= vertex_delay[axis]) begin
      vertex_d[axis].push_back(history_d[(cycle-vertex_delay[axis])%HISTORY]);
      vertex_q[axis].push_back(history_q[(cycle-vertex_delay[axis])%HISTORY]);
    end
  end
end

// reported currents of every record, with the carrier point of its sample: the last one
// recorded when the record is sent
real record_d[NUM_AXES][$];
real record_q[NUM_AXES][$];
int record_vertex[NUM_AXES][$];

always @(negedge clk) begin
  if (u_dut.rec.valid === 1'b1) begin
    int axis;
    axis = int'(u_dut.rec.data[97:96]);
    record_d[axis].push_back(from_q15(u_dut.rec.data[15:0]));
    record_q[axis].push_back(from_q15(u_dut.rec.data[31:16]));
    record_vertex[axis].push_back(vertex_q[axis].size() - 1);
  end
end

// reported current of the job that sampled a carrier point, less the plant current there
function automatic string sample_errors(input int axis, input int first, input int count);
  string line;
  line = "";
  for (int k = first; k < first + count; k++) begin
    int found;
    found = -1;
    for (int r = 0; r < record_vertex[axis].size(); r++) begin
      if (record_vertex[axis][r] == k) found = r;
    end
    if (found < 0) line = {line, " -"};
    else
      line = {
        line,
        $sformatf(
            " %.4f/%.4f", record_d[axis][found] - vertex_d[axis][k], record_q[axis][found] - vertex_q[axis][k])
      };
  end
  return line;
endfunction

// plant values of a machine with the deadbeat inductances
task automatic plant_machine(input int axis, input real ld, input real lq);
  plant_settle();
  case (axis)
    0: begin
      g_axis[0].u_plant.inductance_d = ld;
      g_axis[0].u_plant.inductance_q = lq;
    end
    1: begin
      g_axis[1].u_plant.inductance_d = ld;
      g_axis[1].u_plant.inductance_q = lq;
    end
    2: begin
      g_axis[2].u_plant.inductance_d = ld;
      g_axis[2].u_plant.inductance_q = lq;
    end
    default: begin
      g_axis[3].u_plant.inductance_d = ld;
      g_axis[3].u_plant.inductance_q = lq;
    end
  endcase
endtask

task automatic plant_set_angle(input int axis, input real mech_turns);
  plant_settle();
  case (axis)
    0: g_axis[0].u_plant.angle = mech_turns;
    1: g_axis[1].u_plant.angle = mech_turns;
    2: g_axis[2].u_plant.angle = mech_turns;
    default: g_axis[3].u_plant.angle = mech_turns;
  endcase
endtask

// the parameter set matched to the plant, sampled once per carrier period
function automatic axis_setup_t match_machine(input axis_setup_t from, input real ld,
                                              input real lq);
  axis_setup_t setup;
  setup = from;
  setup.r = g_axis[0].u_plant.resistance * CURRENT_BASE / VOLTAGE_BASE;
  setup.ld = ld * CURRENT_BASE / (VOLTAGE_BASE * TIME_BASE);
  setup.lq = lq * CURRENT_BASE / (VOLTAGE_BASE * TIME_BASE);
  setup.psi = g_axis[0].u_plant.flux / (VOLTAGE_BASE * TIME_BASE);
  setup.ts = 2.0 * real'(setup.period) * CYCLE_TIME / TIME_BASE;
  setup.wscale = TWO_PI * TIME_BASE / CYCLE_TIME;
  return setup;
endfunction

// a short speed timeout lets the estimate fall to zero once the rotor stands, so the
// matched speed terms see no speed that the plant lacks. Short dead times, compensated
// by the modulator, keep the voltage lost in them small against the 2% figure, because
// the deadbeat law does not correct it.
function automatic axis_setup_t deadbeat_setup();
  axis_setup_t setup;
  int dead;
  dead = 4;
  setup = default_setup();
  setup.law = LAW_DEADBEAT;
  setup.speed_timeout = 20000;
  setup.dt_high = dead;
  setup.dt_low = dead;
  setup.min_pulse = 2 * dead + 2;
  setup.dead_comp = dead / 2;
  setup.filter_share = sinc3_share_field(setup.osr, SDM_DIVIDER, setup.period);
  setup = match_machine(setup, DB_LD, DB_LQ);
  return setup;
endfunction

// position the rotors, start the axes, wait for the gates and for the speed to fall to zero
task automatic deadbeat_bring_up(input int axis_mask, input axis_setup_t setups[NUM_AXES]);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!axis_mask[axis]) continue;
    plant_machine(axis, DB_LD, DB_LQ);
    vertex_delay[axis] = setups[axis].event_delay;
    u_driver.dead_high[axis] = setups[axis].dt_high;
    u_driver.dead_low[axis] = setups[axis].dt_low;
  end
  bring_up(axis_mask, setups, 1'b0);
  wait_cycles(setups[0].speed_timeout + 4000);
endtask

// error of the vector (d, q) against a target
function automatic real vector_error(input real d, input real q, input real d_target,
                                     input real q_target);
  return $sqrt((d - d_target) * (d - d_target) + (q - q_target) * (q - q_target));
endfunction

task automatic wait_vertices(input int axis, input int count, input int limit = 200000);
  longint start;
  start = cycle;
  while (vertex_q[axis].size() < count && cycle - start < limit) wait_cycles(20);
  check(vertex_q[axis].size() >= count, $sformatf(
        "axis %0d: %0d carrier points not reached in %0d cycles", axis, count, limit));
endtask

task automatic wait_compares(input int axis, input int limit = 20000);
  longint start;
  start = cycle;
  @(negedge clk);
  while (u_dut.events.compares_ready[axis] !== 1'b1 && cycle - start < limit) @(negedge clk);
  check(cycle - start < limit, $sformatf("axis %0d: no compares in %0d cycles", axis, limit));
  @(posedge clk);
endtask

// a reference change timed between two jobs: the job of the next carrier point is the
// first to see it and returns its index in the carrier-point record.
task automatic step_after_compares(input int axis, input real id_ref, input real iq_ref,
                                   output int step_index);
  wait_compares(axis);
  step_index = vertex_q[axis].size();
  set_reference(axis, id_ref, iq_ref);
endtask

// the sinc3 window is centred on the carrier point, so a change of the current's slope
// at that point moves the sample by the slope change times the window's half-moment
// (theory of the filter, not of the design). The interval is two carrier periods.
function automatic real sinc3_share(input int osr, input int divider, input int period);
  return SINC3_HALF_MOMENT * real'(osr * divider) / real'(2 * period);
endfunction

// the share as software writes it to PRM_VLIMIT [31:16]
function automatic int sinc3_share_field(input int osr, input int divider, input int period);
  return int'($floor(sinc3_share(osr, divider, period) * 65536.0 + 0.5));
endfunction

// print the carrier-point currents from a step on, and check the deadbeat figure as a
// user reads it: from the second sample after the step sample the current reaches the
// step within 2% and stays there for the twelve samples printed
localparam int DB_STEP_SAMPLES = 14;
localparam int DB_STEP_REACH = 2;

task automatic check_deadbeat_step(input int axis, input int step_index, input real d_from,
                                   input real q_from, input real d_to, input real q_to,
                                   input string label);
  real step;
  real error;
  real worst;
  int worst_at;
  int first_out;
  string line;
  string errors;
  step = vector_error(d_from, q_from, d_to, q_to);
  wait_vertices(axis, step_index + DB_STEP_SAMPLES);
  line = "";
  errors = "";
  worst = 0.0;
  worst_at = DB_STEP_REACH;
  first_out = -1;
  for (int k = 0; k < DB_STEP_SAMPLES; k++) begin
    line = {
      line,
      $sformatf(
          " %.4f/%.4f", vertex_d[axis][step_index+k], vertex_q[axis][step_index+k])
    };
    if (k < DB_STEP_REACH) continue;
    error = vector_error(vertex_d[axis][step_index+k], vertex_q[axis][step_index+k], d_to, q_to);
    errors = {errors, $sformatf(" %.2f", 100.0 * error / step)};
    if (error > worst) begin
      worst = error;
      worst_at = k;
    end
    if (error > DB_STEP_SHARE * step && first_out < 0) first_out = k;
  end
  note($sformatf("%s: axis %0d id/iq at carrier points from the step sample on:%s", label, axis,
                 line));
  note($sformatf(
       "%s: axis %0d reported less plant current, d/q, from the step sample on:%s", label, axis,
       sample_errors(axis, step_index, DB_STEP_SAMPLES)));
  note($sformatf(
       "%s: axis %0d error in %% of the step from sample %0d on:%s (limit %.0f%%)",
       label,
       axis,
       DB_STEP_REACH,
       errors,
       100.0 * DB_STEP_SHARE
       ));
  check(worst <= DB_STEP_SHARE * step, $sformatf(
        "%s: axis %0d current leaves 2%% of the step at sample %0d, worst %.2f%% at sample %0d (%.4f %.4f, reference %.4f %.4f)",
        label,
        axis,
        first_out,
        100.0 * worst / step,
        worst_at,
        vertex_d[axis][step_index+worst_at],
        vertex_q[axis][step_index+worst_at],
        d_to,
        q_to
        ));
endtask

// status words of the next job of an axis that finishes after a given count, read
// while no other job of the axis finished
task automatic read_job(input int axis, input logic [31:0] after, input int limit,
                        output logic [31:0] count, output logic [31:0] words[8]);
  logic [31:0] again;
  longint start;
  start = cycle;
  forever begin
    bus_read(status_addr(axis, ST_DP_FIRST + 7), count);
    if (count != after) begin
      for (int word = 0; word < 7; word++)
      bus_read(status_addr(axis, ST_DP_FIRST + word), words[word]);
      bus_read(status_addr(axis, ST_DP_FIRST + 7), again);
      if (again == count) break;
      after = again;
    end
    if (cycle - start > limit) begin
      check(1'b0, $sformatf("axis %0d: no job finished in %0d cycles", axis, limit));
      break;
    end
  end
  words[7] = count;
endtask

// the deadbeat law of the specification from its prediction on, evaluated on what a job
// reports: its currents, which are the sample-corrected ones, and the voltage applied in its
// interval, which is the limited voltage of the job before (reported as a fraction of that
// job's V). The speed is taken as zero, so the rotor must stand. Returns the limited output
// as a fraction of V.
function automatic void deadbeat_expected(input logic [31:0] words[8],
                                          input logic [31:0] previous[8], input bit restart,
                                          input logic [31:0] reference,
                                          input axis_setup_t setup, output real m_d,
                                          output real m_q, output bit limited);
  real i_d;
  real i_q;
  real u_d;
  real u_q;
  real volts;
  real volts_before;
  real i_d1;
  real i_q1;
  real v_d;
  real v_q;
  real magnitude;
  real radius;
  real scale;
  i_d = from_q15(words[0][15:0]);
  i_q = from_q15(words[1][15:0]);
  volts = sid_ref_pkg::wide_value(words[5]);
  volts_before = sid_ref_pkg::wide_value(previous[5]);
  u_d = restart ? 0.0 : from_q15(previous[2][15:0]) * volts_before;
  u_q = restart ? 0.0 : from_q15(previous[3][15:0]) * volts_before;
  i_d1 = i_d + (setup.ts / setup.ld) * (u_d - setup.r * i_d);
  i_q1 = i_q + (setup.ts / setup.lq) * (u_q - setup.r * i_q);
  v_d = setup.r * i_d1 + (setup.ld / setup.ts) * (from_q15(reference[15:0]) - i_d1);
  v_q = setup.r * i_q1 + (setup.lq / setup.ts) * (from_q15(reference[31:16]) - i_q1);
  m_d = v_d / volts;
  m_q = v_q / volts;
  magnitude = $sqrt(m_d * m_d + m_q * m_q);
  radius = setup.vlimit;
  scale = 1.0;
  if (magnitude > radius) scale = radius / magnitude;
  m_d = m_d * scale;
  m_q = m_q * scale;
  limited = scale < 1.0;
endfunction

// a deadbeat job against the law, and its output on or inside the circle
task automatic score_deadbeat(input int axis, input logic [31:0] words[8],
                              input logic [31:0] previous[8], input bit restart,
                              input logic [31:0] reference, input axis_setup_t setup,
                              input string label);
  real m_d;
  real m_q;
  real seen_d;
  real seen_q;
  real alpha;
  real beta;
  bit limited;
  deadbeat_expected(words, previous, restart || words[6][6], reference, setup, m_d, m_q,
                    limited);
  seen_d = from_q15(words[2][15:0]);
  seen_q = from_q15(words[3][15:0]);
  check(words[6][5:4] == LAW_DEADBEAT, $sformatf(
        "%s: axis %0d job %0d reports law %0d", label, axis, words[7], words[6][5:4]));
  check(magnitude_of(seen_d - m_d) * 32768.0 <= DB_SCORE_COUNTS
          && magnitude_of(seen_q - m_q) * 32768.0 <= DB_SCORE_COUNTS,
        $sformatf(
        "%s: axis %0d job %0d: vd %.5f vq %.5f, law gives %.5f %.5f (id %.5f iq %.5f)",
        label,
        axis,
        words[7],
        seen_d,
        seen_q,
        m_d,
        m_q,
        from_q15(
            words[0][15:0]
        ),
        from_q15(
            words[1][15:0]
        )
        ));
  if (magnitude_of($sqrt(m_d * m_d + m_q * m_q) - setup.vlimit) > 1.0e-3) begin
    check(words[6][0] == limited, $sformatf(
          "%s: axis %0d job %0d: limit flag %0b, law gives %0b",
          label,
          axis,
          words[7],
          words[6][0],
          limited
          ));
  end
  alpha = from_q15(words[4][15:0]);
  beta = from_q15(words[4][31:16]);
  check($sqrt(alpha * alpha + beta * beta) <= setup.vlimit + 3.0 / 32768.0, $sformatf(
        "%s: axis %0d job %0d: |v_alpha v_beta| %.5f outside the circle %.4f",
        label,
        axis,
        words[7],
        $sqrt(
            alpha * alpha + beta * beta
        ),
        setup.vlimit
        ));
endtask

// one derived coefficient word against its value, with the specification's bounds
function automatic void check_coef_value(input int axis, input int word, input real seen,
                                         input real expected, input real relative,
                                         input real absolute, input string label);
  real allowed;
  allowed = magnitude_of(expected) * relative;
  if (absolute > allowed) allowed = absolute;
  check(magnitude_of(seen - expected) <= allowed, $sformatf(
        "%s: axis %0d COEF%0d %.9g, expected %.9g", label, axis, word, seen, expected));
endfunction

// the active bank's words against the parameter words of a set, in double precision
task automatic check_coef_words(input int axis, input axis_setup_t setup, input string label);
  logic [31:0] words[COEF_WORDS];
  real value[COEF_WORDS];
  real r;
  real ld;
  real lq;
  real psi;
  real ts;
  real rd;
  real rq;
  real gain_d;
  real gain_q;
  for (int word = 0; word < COEF_WORDS; word++) begin
    bus_read(axis_addr(axis, AX_COEF_BASE + 10'(4 * word)), words[word]);
    value[word] = sid_ref_pkg::coef_value(words[word]);
  end
  r = sid_ref_pkg::coef_value(coef_word(setup.r));
  ld = sid_ref_pkg::coef_value(coef_word(setup.ld));
  lq = sid_ref_pkg::coef_value(coef_word(setup.lq));
  psi = sid_ref_pkg::coef_value(coef_word(setup.psi));
  ts = sid_ref_pkg::coef_value(coef_word(setup.ts));
  rd = r * ts / ld;
  rq = r * ts / lq;
  gain_d = value[2];
  gain_q = value[3];
  check_coef_value(axis, 0, value[0], ts / ld, 2.0 ** -16, 2.0 ** -24, label);
  check_coef_value(axis, 1, value[1], ts / lq, 2.0 ** -16, 2.0 ** -24, label);
  check_coef_value(axis, 2, value[2], ld / ts, 2.0 ** -16, 0.0, label);
  check_coef_value(axis, 3, value[3], lq / ts, 2.0 ** -16, 0.0, label);
  check_coef_value(axis, 4, value[2] + value[4], ld / ts, 2.0 ** -20, 0.0, label);
  check_coef_value(axis, 5, value[3] + value[5], lq / ts, 2.0 ** -20, 0.0, label);
  check_coef_value(axis, 6, value[6], rd, 2.0 ** -16, 2.0 ** -24, label);
  check_coef_value(axis, 7, value[7], rq, 2.0 ** -16, 2.0 ** -24, label);
  check_coef_value(axis, 8, value[8], r * (2.0 - rd) - (ld / ts - gain_d), 2.0 ** -16, 2.0 ** -20,
                   label);
  check_coef_value(axis, 9, value[9], r * (2.0 - rq) - (lq / ts - gain_q), 2.0 ** -16, 2.0 ** -20,
                   label);
  check_coef_value(axis, 10, value[10], -lq * (2.0 - rd - rq), 2.0 ** -16, 2.0 ** -24, label);
  check_coef_value(axis, 11, value[11], ld * (2.0 - rd - rq), 2.0 ** -16, 2.0 ** -24, label);
  check_coef_value(axis, 12, value[12], psi * (2.0 - rq), 2.0 ** -16, 2.0 ** -24, label);
  check_coef_value(axis, 13, value[13], 1.0 / (2.0 * real'(setup.period)), 2.0 ** -16,
                   2.0 ** -24, label);
  check_coef_value(axis, 14, value[14], 1.0 / ts, 2.0 ** -16, 2.0 ** -24, label);
  check_coef_value(axis, 15, value[15], psi * rq, 2.0 ** -16, 2.0 ** -24, label);
  check_coef_value(axis, COEF_OBS_SALIENCY, value[COEF_OBS_SALIENCY], (ld - lq) * ts / ld,
                   2.0 ** -16, 2.0 ** -24, label);
  check_coef_value(axis, COEF_OBS_WTS, value[COEF_OBS_WTS], sid_ref_pkg::coef_value(coef_word(
                   setup.wscale)) * ts, 2.0 ** -16, 2.0 ** -24, label);
endtask

// four axes under deadbeat at the target load: every job within the latency target
// and the datapath enable within the duty target, both measured by the monitor
task automatic test_deadbeat_latency();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] skipped[NUM_AXES];
  logic [31:0] total_before;
  logic [31:0] dp_before;
  logic [31:0] jobs_before[NUM_AXES];
  logic [31:0] jobs_after[NUM_AXES];
  logic [31:0] latency;
  foreach (setups[i]) begin
    setups[i] = deadbeat_setup();
    setups[i].phase = 500 * i;
  end
  watchdog_limit = 600_000;
  deadbeat_bring_up(4'b1111, setups);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    set_reference(axis, 0.0, 0.04 * real'(axis + 1));
  end
  wait_cycles(8000);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_read(status_addr(axis, ST_SCHED_FIRST + 2), skipped[axis]);
    bus_read(status_addr(axis, ST_SCHED_FIRST + 0), jobs_before[axis]);
  end
  measure_open(total_before, dp_before);
  wait_cycles(80000);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_read(status_addr(axis, ST_SCHED_FIRST + 0), jobs_after[axis]);
  end
  measure_close(4'b1111, 1'b1, total_before, dp_before, "four deadbeat axes");

  // no preparation runs here, so every run of the enable is one job with its drain
  check(u_loop_monitor.window_longest_run <= DP_ENABLE_PER_JOB, $sformatf(
        "datapath enable high for %0d cycles in a row (%0d per job)",
        u_loop_monitor.window_longest_run,
        DP_ENABLE_PER_JOB
        ));
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    check(jobs_after[axis] - jobs_before[axis] >= 38, $sformatf(
          "axis %0d: %0d deadbeat jobs in 80000 cycles", axis, jobs_after[axis] - jobs_before[axis]
          ));
    bus_read(status_addr(axis, ST_SCHED_FIRST + 3), latency);
    check_latency_reading(axis, latency, latency);
    check_axis_health(axis, skipped[axis]);
  end
endtask

// the active set holds the written share, so the job scoreboard's model corrects with it
task automatic check_share_field(input int axis, input axis_setup_t setup);
  logic [31:0] data;
  bus_read(active_addr(axis, PRM_VLIMIT), data);
  check(data[31:16] == 16'(setup.filter_share), $sformatf(
        "axis %0d: active PRM_VLIMIT %08h, filter share %0d written", axis, data,
        setup.filter_share));
endtask

// matched plant, no saturation: a step reaches the reference in two samples
task automatic test_deadbeat_step();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] skipped;
  logic [31:0] total_before;
  logic [31:0] dp_before;
  int step_index;
  foreach (setups[i]) setups[i] = deadbeat_setup();

  watchdog_limit = 600_000;
  jsb_start();
  deadbeat_bring_up(4'b0001, setups);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);
  check_coef_words(0, setups[0], "prepared set");
  check_share_field(0, setups[0]);
  note($sformatf(
       "sinc3 window error share %.7f of a slope change, field %0d (OSR %0d, divider %0d, period %0d)",
       sinc3_share(setups[0].osr, SDM_DIVIDER, setups[0].period),
       setups[0].filter_share,
       setups[0].osr,
       SDM_DIVIDER,
       setups[0].period
       ));
  measure_open(total_before, dp_before);

  // q step from rest, then a step in both axes
  step_after_compares(0, 0.0, 0.15, step_index);
  check_deadbeat_step(0, step_index, 0.0, 0.0, 0.0, 0.15, "iq step");
  step_after_compares(0, 0.1, -0.05, step_index);
  check_deadbeat_step(0, step_index, 0.0, 0.15, 0.1, -0.05, "id and iq step");
  measure_close(4'b0001, 1'b0, total_before, dp_before, "deadbeat steps");
  check_axis_health(0, skipped);
  jsb_report(4'b0001, "deadbeat steps");
endtask

// saturation on the voltage circle: the limited voltage is applied and predicted with,
// and the current comes onto the reference without overshoot
task automatic test_deadbeat_vlimit_sat();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] skipped;
  logic [31:0] count;
  logic [31:0] words[8];
  logic [31:0] previous[8];
  logic [31:0] reference;
  int step_index;
  int limited_jobs;
  real largest_change;
  real overshoot;
  real bound;
  real share;
  foreach (setups[i]) setups[i] = deadbeat_setup();
  setups[0].vlimit = 0.3;
  watchdog_limit = 600_000;
  deadbeat_bring_up(4'b0001, setups);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);

  // every job from the step on, each against the law with the voltage before it; the
  // step comes right after the compares of the job read first
  step_after_compares(0, 0.0, 0.3, step_index);
  reference = sb_ref[0];
  bus_read(status_addr(0, ST_DP_FIRST + 7), count);
  read_job(0, count - 1, 5000, count, previous);
  limited_jobs = 0;
  for (int job = 0; job < 12; job++) begin
    read_job(0, count, 5000, count, words);
    check(words[7] == previous[7] + 1, $sformatf("job %0d read after job %0d", words[7], previous[7]));
    score_deadbeat(0, words, previous, 1'b0, reference, setups[0], "saturation");
    if (words[6][0]) begin
      real m_d;
      real m_q;
      real alpha;
      real beta;
      limited_jobs++;
      m_d = from_q15(words[2][15:0]);
      m_q = from_q15(words[3][15:0]);
      alpha = from_q15(words[4][15:0]);
      beta = from_q15(words[4][31:16]);
      check(magnitude_of($sqrt(m_d * m_d + m_q * m_q) - setups[0].vlimit) * 32768.0 <= 3.0,
            $sformatf("job %0d: limited |vd vq| %.5f, circle %.4f", words[7], $sqrt(
                      m_d * m_d + m_q * m_q), setups[0].vlimit));
      check(magnitude_of($sqrt(alpha * alpha + beta * beta) - setups[0].vlimit) * 32768.0 <= 3.0,
            $sformatf("job %0d: limited |v_alpha v_beta| %.5f, circle %.4f", words[7], $sqrt(
                      alpha * alpha + beta * beta), setups[0].vlimit));
    end
    previous = words;
  end
  note($sformatf("%0d jobs on the circle after the step", limited_jobs));
  check(limited_jobs >= 2, $sformatf("only %0d jobs limited by a step of 0.3", limited_jobs));

  // overshoot bound: the filter's window error on the largest slope change, plus 2%
  wait_vertices(0, step_index + 16);
  largest_change = 0.0;
  overshoot = 0.0;
  for (int k = step_index; k < step_index + 16; k++) begin
    real change;
    change = magnitude_of(vertex_q[0][k+1] - vertex_q[0][k]);
    if (change > largest_change) largest_change = change;
    if (vertex_q[0][k] - 0.3 > overshoot) overshoot = vertex_q[0][k] - 0.3;
  end
  share = sinc3_share(setups[0].osr, SDM_DIVIDER, setups[0].period);
  bound = share * largest_change + DB_STEP_SHARE * 0.3;
  note($sformatf(
       "overshoot %.4f after saturation, bound %.4f (window share %.3f of the largest change %.4f, plus 2%%)",
       overshoot,
       bound,
       share,
       largest_change
       ));
  check(overshoot <= bound, $sformatf("overshoot %.4f after saturation", overshoot));
  check(magnitude_of(vertex_q[0][step_index+15] - 0.3) <= DB_STEP_SHARE * 0.3, $sformatf(
        "iq %.4f fifteen samples after the step to 0.3", vertex_q[0][step_index+15]));
  check_axis_health(0, skipped);
endtask

// law change in the middle of a current step, each way
task automatic test_deadbeat_law_change();
  axis_setup_t setups[NUM_AXES];
  sid_prm_mode_t mode;
  logic [31:0] skipped;
  logic [31:0] count;
  logic [31:0] words[8];
  logic [31:0] previous[8];
  int step_index;
  int first_index;
  real volts;
  foreach (setups[i]) setups[i] = deadbeat_setup();
  // PI gains for this plant: a step from rest, and the unwinding of a preload taken in
  // the middle of a deadbeat step, both settle well inside the top_pi_step bound
  setups[0].law = LAW_PI;
  setups[0].kp = 1.0;
  setups[0].ki = 0.15;
  setups[0].kb = 0.02;
  watchdog_limit = 800_000;
  deadbeat_bring_up(4'b0001, setups);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);

  // PI to deadbeat three samples into a PI step
  step_after_compares(0, 0.0, 0.15, step_index);
  wait_vertices(0, step_index + 3);
  mode = '0;
  mode.law = LAW_DEADBEAT;
  bus_write(shadow_addr(0, PRM_MODE), 32'(mode));
  bus_read(status_addr(0, ST_DP_FIRST + 7), count);
  read_job(0, count, 5000, count, previous);
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  forever begin
    read_job(0, count, 5000, count, words);
    if (words[6][5:4] == LAW_DEADBEAT || words[7] > previous[7] + 6) break;
    previous = words;
  end
  first_index = vertex_q[0].size() - 1;
  check(words[7] == previous[7] + 1 && words[6][5:4] == LAW_DEADBEAT, $sformatf(
        "no deadbeat job read right after a PI job (job %0d law %0d)", words[7], words[6][5:4]));
  note($sformatf(
       "PI to deadbeat: last PI vd %.5f vq %.5f, first deadbeat vd %.5f vq %.5f",
       from_q15(previous[2][15:0]),
       from_q15(previous[3][15:0]),
       from_q15(words[2][15:0]),
       from_q15(words[3][15:0])
       ));
  score_deadbeat(0, words, previous, 1'b0, sb_ref[0], setups[0], "first deadbeat job");
  wait_vertices(0, first_index + 3);
  note($sformatf(
       "PI to deadbeat: current %.4f %.4f two samples after the change, %.2f%% of the step off",
       vertex_d[0][first_index+2],
       vertex_q[0][first_index+2],
       100.0 * vector_error(vertex_d[0][first_index+2], vertex_q[0][first_index+2], 0.0, 0.15) / 0.15
       ));
  check(vector_error(vertex_d[0][first_index+2], vertex_q[0][first_index+2], 0.0, 0.15)
          <= DB_STEP_SHARE * 0.15,
        $sformatf(
        "PI to deadbeat: current %.4f %.4f two samples after the change",
        vertex_d[0][first_index+2],
        vertex_q[0][first_index+2]
        ));
  wait_commit_bus(0);
  read_active_set(0, sb_prm[0]);
  wait_vertices(0, first_index + 10);

  // deadbeat to PI one sample into a deadbeat step: the first PI job applies the last
  // deadbeat voltage for an unchanged error, so the voltage does not jump
  step_after_compares(0, 0.0, -0.05, step_index);
  wait_compares(0);
  mode.law = LAW_PI;
  bus_write(shadow_addr(0, PRM_MODE), 32'(mode));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  bus_read(status_addr(0, ST_DP_FIRST + 7), count);
  read_job(0, count - 1, 5000, count, previous);
  check(previous[6][5:4] == LAW_DEADBEAT && vertex_q[0].size() == step_index + 1, $sformatf(
        "the job before the change to PI is not the deadbeat step job (law %0d)",
        previous[6][5:4]
        ));
  forever begin
    read_job(0, count, 5000, count, words);
    if (words[6][5:4] == LAW_PI || words[7] > previous[7] + 6) break;
    previous = words;
  end
  check(words[7] == previous[7] + 1 && words[6][5:4] == LAW_PI, $sformatf(
        "no PI job read right after a deadbeat job (job %0d law %0d)", words[7], words[6][5:4]));
  check(words[6][2], $sformatf("first PI job after deadbeat has flags %02h", words[6][5:0]));
  volts = sid_ref_pkg::wide_value(previous[5]) / sid_ref_pkg::wide_value(words[5]);
  note($sformatf(
       "deadbeat to PI: last deadbeat vd %.5f vq %.5f, first PI vd %.5f vq %.5f",
       from_q15(previous[2][15:0]),
       from_q15(previous[3][15:0]),
       from_q15(words[2][15:0]),
       from_q15(words[3][15:0])
       ));
  check(magnitude_of(from_q15(words[2][15:0]) - from_q15(previous[2][15:0]) * volts) * 32768.0
          <= 4.0
          && magnitude_of(from_q15(words[3][15:0]) - from_q15(previous[3][15:0]) * volts) * 32768.0
          <= 4.0,
        "the first PI job does not apply the last deadbeat voltage");
  first_index = vertex_q[0].size() - 1;
  wait_vertices(0, first_index + PI_SETTLE_SAMPLES + 1);
  begin
    int inside_from;
    inside_from = -1;
    for (int k = 0; k <= PI_SETTLE_SAMPLES; k++) begin
      if (vector_error(vertex_d[0][first_index+k], vertex_q[0][first_index+k], 0.0, -0.05)
          > PI_SETTLE_BAND) begin
        inside_from = -1;
      end else if (inside_from < 0) begin
        inside_from = k;
      end
    end
    note($sformatf("deadbeat to PI: current inside %.4f from sample %0d after the change on",
                   PI_SETTLE_BAND, inside_from));
  end
  check(vector_error(vertex_d[0][first_index+PI_SETTLE_SAMPLES],
                     vertex_q[0][first_index+PI_SETTLE_SAMPLES], 0.0, -0.05) <= PI_SETTLE_BAND,
        $sformatf(
        "deadbeat to PI: current %.4f %.4f after %0d samples",
        vertex_d[0][first_index+PI_SETTLE_SAMPLES],
        vertex_q[0][first_index+PI_SETTLE_SAMPLES],
        PI_SETTLE_SAMPLES
        ));
  check_axis_health(0, skipped);
endtask

// OSR and carrier period changed under deadbeat: a new Ts goes through the preparation
// program, and steps after each change still take two samples
task automatic test_deadbeat_osr_period();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] coef_before[COEF_WORDS];
  logic [31:0] coef_after[COEF_WORDS];
  logic [31:0] data;
  int step_index;
  int changed;
  foreach (setups[i]) setups[i] = deadbeat_setup();
  setups[0].missed_limit = 12;
  watchdog_limit = 900_000;
  deadbeat_bring_up(4'b0001, setups);
  step_after_compares(0, 0.0, 0.2, step_index);
  check_deadbeat_step(0, step_index, 0.0, 0.0, 0.0, 0.2, "before the changes");

  // OSR 50 to 25, the event delay at the new group delay, gains through a commit
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 0), 32'd25 | (32'd3 << 16) | (32'd16 << 24));
  bus_write(cfg_addr(0, CFG_PWM_FIRST + 1), 32'd750);
  vertex_delay[0] = 750;
  setups[0].osr = 25;
  setups[0].filter_share = sinc3_share_field(25, SDM_DIVIDER, setups[0].period);
  bus_write(shadow_addr(0, PRM_VLIMIT), {16'(setups[0].filter_share), q15(setups[0].vlimit)});
  for (int channel = 0; channel < 3; channel++) begin
    bus_write(shadow_addr(0, PRM_GAIN0 + channel), coef_word(
              CURRENT_FULL_SCALE / CURRENT_BASE / 7812.5));
  end
  bus_write(shadow_addr(0, PRM_GAIN0 + 3), coef_word(VDC_FULL_SCALE / VOLTAGE_BASE / 7812.5));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  wait_running(0, 40000);
  wait_cycles(12000);
  bus_read(status_addr(0, ST_SDM_FIRST + 1), data);
  check(data[8:0] == 25, $sformatf("OSR in use %0d", data[8:0]));
  check_coef_words(0, setups[0], "after the OSR change");
  step_after_compares(0, 0.0, 0.0, step_index);
  check_deadbeat_step(0, step_index, 0.0, 0.2, 0.0, 0.0, "after the OSR change");

  // carrier period 1000 to 1250 with the new Ts in the same commit
  for (int word = 0; word < COEF_WORDS; word++) begin
    bus_read(axis_addr(0, AX_COEF_BASE + 10'(4 * word)), coef_before[word]);
  end
  setups[0].period = 1250;
  setups[0] = match_machine(setups[0], DB_LD, DB_LQ);
  setups[0].filter_share = sinc3_share_field(setups[0].osr, SDM_DIVIDER, 1250);
  bus_write(shadow_addr(0, PRM_VLIMIT), {16'(setups[0].filter_share), q15(setups[0].vlimit)});
  bus_write(shadow_addr(0, PRM_PERIOD), 32'd1250);
  bus_write(shadow_addr(0, PRM_TS), coef_word(setups[0].ts));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  wait_running(0, 40000);
  wait_cycles(12000);
  bus_read(status_addr(0, ST_PWM_FIRST + 1), data);
  check(data[15:0] == 1250, $sformatf("carrier period in use %0d", data[15:0]));
  changed = 0;
  for (int word = 0; word < COEF_WORDS; word++) begin
    bus_read(axis_addr(0, AX_COEF_BASE + 10'(4 * word)), coef_after[word]);
    if (coef_after[word] != coef_before[word]) changed++;
  end
  note($sformatf("%0d derived coefficient words changed with Ts", changed));
  check_coef_words(0, setups[0], "after the period change");
  step_after_compares(0, 0.0, 0.2, step_index);
  check_deadbeat_step(0, step_index, 0.0, 0.0, 0.0, 0.2, "after the period change");
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched trip causes %05h after the changes", data));
endtask

// core reset alone while four axes run deadbeat, an access in the first cycle after
// it, then the recovery of the specification: the active sets are prepared again on
// their own, and the gates stay off until the axes are enabled and re-armed
task automatic test_deadbeat_core_reset();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] coef_before[NUM_AXES][COEF_WORDS];
  logic [31:0] data;
  logic slverr;
  logic [31:0] total_before;
  logic [31:0] dp_before;
  longint start;
  int gate_on;
  bit ready;
  foreach (setups[i]) begin
    setups[i] = deadbeat_setup();
    setups[i].phase = 500 * i;
  end
  watchdog_limit = 900_000;
  deadbeat_bring_up(4'b1111, setups);
  for (int axis = 0; axis < NUM_AXES; axis++) set_reference(axis, 0.0, 0.04 * real'(axis + 1));
  wait_cycles(10000);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    for (int word = 0; word < COEF_WORDS; word++) begin
      bus_read(axis_addr(axis, AX_COEF_BASE + 10'(4 * word)), coef_before[axis][word]);
    end
  end

  begin
    int nonzero;
    nonzero = 0;
    foreach (coef_before[axis, word]) if (coef_before[axis][word] != 0) nonzero++;
    check(nonzero > 0, "derived coefficients read zero while running");
  end

  // reset at a random point of the stagger, the rotors standing
  wait_cycles($urandom_range(0, 1999));
  rst_n <= 1'b0;
  wait_cycles(2);

  // the encoder count restarts at zero, so the rotors go back to the encoder zero
  for (int axis = 0; axis < NUM_AXES; axis++) plant_set_angle(axis, 0.0);
  wait_cycles(4);
  check(gate == '0, $sformatf("gates %06h in core reset", gate));
  rst_n <= 1'b1;
  fork
    bus_read_raw(status_addr(0, ST_SCHED_FIRST + 0), data, slverr);
    begin
      @(posedge clk);
      check(psel && !penable, "the first access is not in the first cycle after the core reset");
    end
  join
  check(!slverr && data == 0, $sformatf(
        "first access after the core reset: SCHED_JOBS %08h err %0b", data, slverr));

  // the reset cleared the valid bits; the last axis is prepared last
  bus_read(axis_addr(NUM_AXES - 1, AX_CMD), data);
  check(!data[AX_CMD_COEF_VALID], $sformatf(
        "axis %0d coefficients valid right after the core reset", NUM_AXES - 1));

  // the active sets come back without a commit; the gates stay off meanwhile
  start = cycle;
  gate_on = 0;
  ready = 1'b0;
  while (!ready && cycle - start < 40000) begin
    ready = 1'b1;
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      bus_read(axis_addr(axis, AX_CMD), data);
      if (!data[AX_CMD_COEF_VALID]) ready = 1'b0;
    end
    if (gate != '0) gate_on++;
  end
  note($sformatf("coefficients valid on every axis %0d cycles after the core reset", cycle - start
       ));
  check(ready, "coefficients not valid again without a commit");
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    for (int word = 0; word < COEF_WORDS; word++) begin
      bus_read(axis_addr(axis, AX_COEF_BASE + 10'(4 * word)), data);
      check(data == coef_before[axis][word], $sformatf(
            "axis %0d COEF%0d %08h after the re-preparation, %08h before the reset",
            axis,
            word,
            data,
            coef_before[axis][word]
            ));
    end
  end
  check(gate_on == 0, "gates on before the axes were enabled");
  for (int axis = 0; axis < NUM_AXES; axis++) check_coef_words(axis, setups[axis], "re-prepared");
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_read(axis_addr(axis, AX_CTRL), data);
    check(!data[AX_CTRL_ENABLE], $sformatf("axis %0d enabled after the core reset", axis));
    bus_read(axis_addr(axis, AX_CMD), data);
    check(!data[AX_CMD_COMMIT], $sformatf("axis %0d has a commit pending", axis));
    bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
    check(data[CAUSE_RESET], $sformatf("axis %0d: reset cause not latched (%05h)", axis, data));
  end

  // enable and re-arm without a commit; the loops come back under deadbeat
  wait_cycles(3000);
  check(gate == '0, "gates on before the re-arm");
  start_axes(4'b1111);
  for (int axis = 0; axis < NUM_AXES; axis++) wait_running(axis, 30000);
  wait_cycles(10000);
  measure_open(total_before, dp_before);
  wait_cycles(40000);
  measure_close(4'b1111, 1'b1, total_before, dp_before, "after the core reset");
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    int last;
    last = vertex_q[axis].size() - 1;
    check(vector_error(vertex_d[axis][last], vertex_q[axis][last], 0.0, 0.04 * real'(axis + 1))
            <= 0.01,
          $sformatf(
          "axis %0d: current %.4f %.4f after the core reset, reference %.4f",
          axis,
          vertex_d[axis][last],
          vertex_q[axis][last],
          0.04 * real'(axis + 1)
          ));
    bus_read(status_addr(axis, ST_DP_FIRST + 6), data);
    check(data[5:4] == LAW_DEADBEAT, $sformatf("axis %0d runs law %0d", axis, data[5:4]));
  end
endtask

`SID_TEST("deadbeat_latency", test_deadbeat_latency())
`SID_TEST("deadbeat_step", test_deadbeat_step())
`SID_TEST("deadbeat_vlimit_sat", test_deadbeat_vlimit_sat())
`SID_TEST("deadbeat_law_change", test_deadbeat_law_change())
`SID_TEST("deadbeat_osr_period", test_deadbeat_osr_period())
`SID_TEST("deadbeat_core_reset", test_deadbeat_core_reset())
