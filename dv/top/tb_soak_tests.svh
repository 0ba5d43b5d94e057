// long random run of four axes under host traffic

// Settling in sample events after a disturbance. PI keeps the band of top_pi_step, whose 35
// samples for a 0.45 step at Kp 1.3 and Ki 0.01 become 40 for the gains committed here. Deadbeat
// and hysteresis cover a step of at most 0.52 at the circle's slope of 0.05 per sample in 11.
localparam int SOAK_PI_SETTLE = 40;
localparam int SOAK_DB_SETTLE = 16;
localparam int SOAK_HYST_SETTLE = 16;
localparam int SOAK_CHECK_SAMPLES = 3;
localparam real SOAK_ID_SPAN = 0.08;
localparam real SOAK_IQ_SPAN = 0.25;
localparam int SOAK_STATUS_WORDS = 64;

// plant and deadbeat parameters
localparam real SOAK_LD = 100.0e-6;
localparam int SOAK_MISSED_LIMIT = 12;
localparam int SOAK_SPEED_TIMEOUT = 20000;

// One random stream per process, so that no draw depends on the order in which the simulator
// runs the processes.
localparam int SOAK_CONTROLLER = NUM_AXES;
localparam int SOAK_TRAFFIC = NUM_AXES + 1;
int unsigned soak_rng[NUM_AXES + 2];

typedef enum int {
  SOAK_STEP,
  SOAK_LAW,
  SOAK_GAINS,
  SOAK_DEAD,
  SOAK_PERIOD,
  SOAK_OSR,
  SOAK_PIN_TRIP,
  SOAK_CURRENT_TRIP,
  SOAK_KINDS
} soak_kind_e;

bit soak_on = 1'b0;
bit soak_trace = $test$plusargs("soak_trace");
bit soak_stop = 1'b0;
longint soak_end;

// intended state of the axes
axis_setup_t soak_setup[NUM_AXES];
hyst_setup_t soak_hyst;
logic [31:0] soak_ctrl[NUM_AXES];
real soak_ref_d[NUM_AXES];
real soak_ref_q[NUM_AXES];
int soak_capture_mask;

// flags for the bus monitor
bit soak_trip_expected[NUM_AXES];
bit soak_settings_stable[NUM_AXES];
bit soak_from_hyst[NUM_AXES];
bit soak_global_busy = 1'b0;

// barrier of the block-wide events
bit soak_hold = 1'b0;
bit soak_idle[NUM_AXES];
bit soak_resumed[NUM_AXES];
string soak_global_label = "";

// The first three law changes of every axis walk a quarter of a circuit through all twelve
// directions, with the laws numbered PI, deadbeat, variable and limited hysteresis.
int soak_tour[NUM_AXES][$];
localparam int SOAK_TOUR_START[NUM_AXES] = '{0, 0, 0, 3};

// tallies
int soak_kind_count[NUM_AXES][SOAK_KINDS];
int soak_law_changes[4][4];
int soak_regulations[NUM_AXES];
real soak_worst_ratio[NUM_AXES];
string soak_worst_text[NUM_AXES];
int soak_global_count[3];
int soak_ring_reads = 0;
int soak_waived = 0;
int soak_sw_triggers = 0;

// sample events and records per axis
longint soak_samples[NUM_AXES];
longint soak_records[NUM_AXES];

// interrupt enables as written
logic [AX_IRQ_W-1:0] soak_irq_enable[NUM_AXES];
logic [1:0] soak_glb_irq_enable = '0;
longint soak_irq_written = -100;
bit soak_irq_busy = 1'b0;

// bus monitor
longint soak_last_host_reset = -1000;
longint soak_last_core_reset = -1000;
longint am_setup = -1;
logic [PADDR_W-1:0] am_addr;
bit am_write;
bit am_window;
longint am_expect_records;
bit am_quiet;
bit am_stable;
logic [AX_IRQ_W-1:0] am_enable;
logic [1:0] am_glb_enable;
int am_transfers = 0;
int am_window_reads = 0;
int am_worst_register = 0;
int am_worst_window = 0;
int am_over_bound = 0;
int am_value_checks = 0;
int am_value_bad = 0;
bit soak_status_read[NUM_AXES][SOAK_STATUS_WORDS];

function automatic int unsigned soak_next(input int stream);
  int unsigned x;
  x = soak_rng[stream];
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  soak_rng[stream] = x;
  return x;
endfunction

function automatic int soak_range(input int stream, input int low, input int high);
  return low + int'(soak_next(stream) % (high - low + 1));
endfunction

function automatic real soak_real(input int stream, input real low, input real high);
  return low + (high - low) * real'(soak_next(stream) % 100001) / 100000.0;
endfunction

function automatic void soak_seed(input int seed);
  for (int stream = 0; stream < NUM_AXES + 2; stream++) begin
    soak_rng[stream] = 32'h9e37_79b9 * (32'(seed) * 8 + 32'(stream) + 1);
    repeat (4) void'(soak_next(stream));
  end
endfunction

function automatic string soak_law_name(input sid_law_e law);
  case (law)
    LAW_PI: return "PI";
    LAW_DEADBEAT: return "deadbeat";
    LAW_HYST_VAR: return "variable hysteresis";
    default: return "limited hysteresis";
  endcase
endfunction

// resets, sample events and transfers
always @(negedge clk) begin
  if (presetn !== 1'b1) begin
    soak_last_host_reset = cycle;
    foreach (soak_irq_enable[axis]) soak_irq_enable[axis] = '0;
    soak_glb_irq_enable = '0;
  end
  if (rst_n !== 1'b1) soak_last_core_reset = cycle;
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (u_dut.events.sample_event[axis] === 1'b1) soak_samples[axis]++;
  end

  if (soak_on && psel === 1'b1 && penable !== 1'b1) begin
    int axis;
    am_setup = cycle;
    am_addr = paddr;
    am_write = pwrite;
    am_window = !pwrite && window_address(paddr) && paddr[1:0] == 2'b00;
    axis = paddr >= AXIS_BASE && paddr < CAP_WINDOW_BASE ? int'(paddr - AXIS_BASE) / AXIS_STRIDE : 0;
    am_expect_records = soak_records[axis];
    am_quiet = !soak_trip_expected[axis] && !soak_global_busy;
    am_stable = soak_settings_stable[axis] && !soak_global_busy;
    am_enable = soak_irq_enable[axis];
    am_glb_enable = soak_glb_irq_enable;
  end
  if (soak_on && am_setup >= 0 && psel === 1'b1 && penable === 1'b1 && pready === 1'b1) begin
    int length;
    int bound;
    bit reset_near;
    length = int'(cycle - am_setup);
    am_transfers++;

    // A host reset moves the decision past its end, and a window read that it drops is answered
    // before the read is requested again.
    bound = am_window ? 4 : 1;
    if (soak_last_host_reset >= am_setup - 1) begin
      bound = int'(soak_last_host_reset - am_setup) + (am_window ? 10 : 2);
    end
    if (am_window) begin
      am_window_reads++;
      if (length > am_worst_window) am_worst_window = length;
    end else if (length > am_worst_register) begin
      am_worst_register = length;
    end
    if (length > bound) begin
      am_over_bound++;
      check(1'b0, $sformatf("transfer at 0x%04h took %0d cycles from its setup cycle %0d, bound %0d",
                            am_addr, length, am_setup, bound));
    end

    // refused window reads are checked by the capture reference
    reset_near = soak_last_host_reset >= am_setup - 2 || soak_last_core_reset >= am_setup - 2;
    if (!am_window && pslverr === 1'b1 && soak_last_core_reset < am_setup - 1) begin
      check(1'b0, $sformatf("transfer at 0x%04h from cycle %0d answered PSLVERR", am_addr, am_setup));
    end
    if (!am_write && !am_window && pslverr !== 1'b1 && !reset_near) soak_check_read(prdata);
    am_setup = -1;
  end
end

always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    foreach (soak_records[axis]) soak_records[axis] = 0;
  end else if (u_dut.rec.valid === 1'b1) begin
    soak_records[int'(u_dut.rec.data[97:96])]++;
  end
end

// read values fixed by the specification or counted by the bench
function automatic void soak_value(input bit good, input string message);
  am_value_checks++;
  if (!good) begin
    am_value_bad++;
    check(1'b0, message);
  end
endfunction

function automatic void soak_check_read(input logic [31:0] data);
  int axis;
  int offset;
  int word;
  if (am_addr == REG_ID) begin
    soak_value(data == 32'h51D0_0100, $sformatf("ID %08h", data));
    return;
  end
  if (am_addr >= REG_PM_COUNT_BASE && am_addr < REG_PM_COUNT_BASE + PADDR_W'(4 * PM_COUNT_WORDS)) begin
    int index;
    index = int'(am_addr - REG_PM_COUNT_BASE) / 4;
    soak_value(data == 32'(jsb_en_read[index]), $sformatf("PM_COUNT[%0d] %0d, counted %0d", index,
                                                          data, jsb_en_read[index]));
    return;
  end
  if (am_addr == REG_GLB_IRQ_STATUS && !soak_irq_busy && soak_irq_written < am_setup - 2) begin
    soak_value(irq[NUM_AXES] === |(data[1:0] & am_glb_enable), $sformatf(
               "GLB_IRQ_STATUS %08h with enables %b, block interrupt line %b", data,
               am_glb_enable, irq[NUM_AXES]));
    return;
  end
  if (am_addr == REG_GLB_STATUS && !soak_global_busy && am_quiet) begin
    soak_value(!data[0] && data[3:2] == 2'd0, $sformatf("GLB_STATUS %08h outside park", data));
    return;
  end
  if (am_addr < AXIS_BASE || am_addr >= CAP_WINDOW_BASE) return;
  axis = int'(am_addr - AXIS_BASE) / AXIS_STRIDE;
  offset = int'(am_addr - AXIS_BASE) % AXIS_STRIDE;
  if (offset == AX_IRQ_STATUS && !soak_irq_busy && soak_irq_written < am_setup - 2) begin
    soak_value(irq[axis] === |(data[AX_IRQ_W-1:0] & am_enable), $sformatf(
               "axis %0d AX_IRQ_STATUS %08h with enables %b, interrupt line %b", axis, data,
               am_enable, irq[axis]));
    return;
  end
  if (offset < AX_STATUS_BASE || offset >= AX_STATUS_BASE + 4 * SOAK_STATUS_WORDS) return;
  word = (offset - AX_STATUS_BASE) / 4;
  soak_status_read[axis][word] = 1'b1;
  if (word == ST_DP_FIRST + 7) begin
    soak_value(longint'(data) >= am_expect_records - 1 && longint'(data) <= am_expect_records + 1,
               $sformatf("axis %0d completed control jobs %0d, %0d records seen", axis, data,
                         am_expect_records));
  end else if (word == ST_PROT_FIRST + 0 && am_quiet) begin
    soak_value(data == 32'h0, $sformatf("axis %0d latched causes %05h with no trip applied", axis,
                                        data));
  end else if (word == ST_PWM_FIRST + 1 && am_stable) begin
    soak_value(int'(data[15:0]) == soak_setup[axis].period, $sformatf(
               "axis %0d carrier period in use %0d, committed %0d", axis, data[15:0],
               soak_setup[axis].period));
  end else if (word == ST_SDM_FIRST + 1 && am_stable) begin
    soak_value(int'(data[8:0]) == soak_setup[axis].osr, $sformatf(
               "axis %0d OSR in use %0d, written %0d", axis, data[8:0], soak_setup[axis].osr));
  end
endfunction

// The speed estimate falls to zero once the rotors stand, and the missed-event limit lets a
// filter or carrier change pass.
function automatic axis_setup_t soak_axis_setup(input sid_law_e law);
  axis_setup_t setup;
  setup = default_setup();
  setup.speed_timeout = SOAK_SPEED_TIMEOUT;
  setup.missed_limit = SOAK_MISSED_LIMIT;
  setup = match_machine(setup, SOAK_LD, g_axis[0].u_plant.inductance_q);
  setup.law = law;
  return setup;
endfunction

function automatic sid_law_e soak_law_of(input int index);
  case (index)
    0: return LAW_PI;
    1: return LAW_DEADBEAT;
    2: return LAW_HYST_VAR;
    default: return LAW_HYST_LIM;
  endcase
endfunction

function automatic int soak_law_index(input sid_law_e law);
  case (law)
    LAW_PI: return 0;
    LAW_DEADBEAT: return 1;
    LAW_HYST_VAR: return 2;
    default: return 3;
  endcase
endfunction

function automatic logic [31:0] soak_mode_word(input sid_law_e law);
  sid_prm_mode_t mode;
  mode = '0;
  mode.law = law;
  mode.sample_mode = SMP_ZERO;
  mode.async_enable = 1'b0;
  mode.load_mode = LOAD_ZERO;
  return 32'(mode);
endfunction

task automatic soak_write_ctrl(input int axis);
  bus_write(axis_addr(axis, AX_CTRL), soak_ctrl[axis]);
endtask

task automatic soak_write_irq_enables();
  soak_irq_busy = 1'b1;
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_write(axis_addr(axis, AX_IRQ_ENABLE), 32'((1 << AX_IRQ_W) - 1));
    soak_irq_enable[axis] = '1;
  end
  bus_write(REG_GLB_IRQ_ENABLE, 32'h3);
  soak_glb_irq_enable = 2'b11;
  soak_irq_written = cycle;
  soak_irq_busy = 1'b0;
endtask

task automatic soak_write_reference(input int axis, input real id_ref, input real iq_ref);
  soak_ref_d[axis] = id_ref;
  soak_ref_q[axis] = iq_ref;
  bus_write(axis_addr(axis, AX_REF), {q15(iq_ref), q15(id_ref)});
endtask

task automatic soak_new_reference(input int axis);
  soak_write_reference(axis, soak_real(axis, -SOAK_ID_SPAN, SOAK_ID_SPAN),
                       soak_real(axis, -SOAK_IQ_SPAN, SOAK_IQ_SPAN));
endtask

// commit of the shadow words written before
task automatic soak_commit(input int axis, input string label);
  logic [31:0] data;
  bus_write(axis_addr(axis, AX_IRQ_STATUS), 32'h1 << AX_IRQ_APPLIED);
  bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(axis);
  bus_read(axis_addr(axis, AX_IRQ_STATUS), data);
  check(data[AX_IRQ_APPLIED], $sformatf("axis %0d %s: APPLIED not set by the commit (%02h)", axis,
                                        label, data[AX_IRQ_W-1:0]));
  bus_read(active_addr(axis, PRM_MODE), data);
  check(data == soak_mode_word(soak_setup[axis].law), $sformatf(
        "axis %0d %s: active mode %08h, committed %08h", axis, label, data,
        soak_mode_word(soak_setup[axis].law)));
endtask

// sample events of an axis, with a hang limit
task automatic soak_wait_samples(input int axis, input int samples, input string label);
  longint target;
  longint start;
  target = soak_samples[axis] + samples;
  start  = cycle;
  while (soak_samples[axis] < target) begin
    @(posedge clk);
    if (cycle - start > longint'(samples + 4) * 2 * 1500 + 20000) begin
      check(1'b0, $sformatf("axis %0d %s: %0d of %0d sample events in %0d cycles", axis, label,
                            samples - (target - soak_samples[axis]), samples, cycle - start));
      break;
    end
  end
  @(posedge clk);
endtask

// Hysteresis takes the specification's bound of the alpha and beta errors, the wait of a held
// change included, on both at once.
task automatic soak_tolerance(input int axis, output real tolerance);
  axis_setup_t setup;
  hyst_setup_t hs;
  setup = soak_setup[axis];
  if (setup.law == LAW_PI || setup.law == LAW_DEADBEAT) begin
    tolerance = PI_SETTLE_BAND;
  end else begin
    hs = soak_hyst;
    hs.law = setup.law;
    hyst_set_bound(axis, setup, hs);
    tolerance = $sqrt(2.0) * (hyst_fixed_alpha + hyst_held_term);
  end
endtask

function automatic int soak_settle_samples(input sid_law_e law);
  case (law)
    LAW_PI: return SOAK_PI_SETTLE;
    LAW_DEADBEAT: return SOAK_DB_SETTLE;
    default: return SOAK_HYST_SETTLE;
  endcase
endfunction

// regulation at the carrier points after the settling samples
task automatic soak_regulate(input int axis, input string label);
  real tolerance;
  real worst;
  logic [31:0] data;
  string text;
  string title;
  bit relaxed;
  relaxed = soak_from_hyst[axis];
  title = relaxed ? {label, " (not checked)"} : label;
  soak_tolerance(axis, tolerance);
  if (soak_trace) begin
    for (int sample = 0; sample < soak_settle_samples(soak_setup[axis].law); sample++) begin
      soak_wait_samples(axis, 1, label);
      note($sformatf("axis %0d %s sample %0d: id %.4f iq %.4f", axis, label, sample,
                     vertex_d[axis][$], vertex_q[axis][$]));
    end
  end else begin
    soak_wait_samples(axis, soak_settle_samples(soak_setup[axis].law), label);
  end
  worst = 0.0;
  text  = "";
  for (int sample = 0; sample < SOAK_CHECK_SAMPLES; sample++) begin
    real d;
    real q;
    real error;
    soak_wait_samples(axis, 1, label);
    d = vertex_d[axis][$];
    q = vertex_q[axis][$];
    error = $sqrt((d - soak_ref_d[axis]) * (d - soak_ref_d[axis])
                  + (q - soak_ref_q[axis]) * (q - soak_ref_q[axis]));
    if (soak_setup[axis].law == LAW_PI || soak_setup[axis].law == LAW_DEADBEAT) begin
      real component;
      component = magnitude_of(d - soak_ref_d[axis]);
      if (magnitude_of(q - soak_ref_q[axis]) > component) component = magnitude_of(q - soak_ref_q[axis]);
      error = component;
    end
    if (error > worst) begin
      worst = error;
      text  = $sformatf("id %.4f iq %.4f against %.4f %.4f", d, q, soak_ref_d[axis], soak_ref_q[axis]);
    end
  end
  if (worst > tolerance) begin
    logic [31:0] reported[2];
    logic [31:0] gains[2];
    bus_read(status_addr(axis, ST_DP_FIRST + 0), reported[0]);
    bus_read(status_addr(axis, ST_DP_FIRST + 1), reported[1]);
    bus_read(active_addr(axis, PRM_KP_Q), gains[0]);
    bus_read(active_addr(axis, PRM_KI_Q), gains[1]);
    text = $sformatf("%s (reported %.4f %.4f, active Kp %.4f Ki %.5f)", text,
                     from_q15(reported[0][15:0]), from_q15(reported[1][15:0]),
                     sid_ref_pkg::coef_value(gains[0]), sid_ref_pkg::coef_value(gains[1]));
  end
  soak_regulations[axis]++;
  soak_from_hyst[axis] = 1'b0;
  if (relaxed) begin
    soak_waived++;
    note($sformatf("axis %0d %s: %s, error %.4f against the PI band %.4f, not checked", axis,
                   label, text, worst, PI_SETTLE_BAND));
  end else if (worst / tolerance > soak_worst_ratio[axis]) begin
    soak_worst_ratio[axis] = worst / tolerance;
    soak_worst_text[axis]  = $sformatf("%s under %s: %s, error %.4f, tolerance %.4f", title,
                                       soak_law_name(soak_setup[axis].law), text, worst, tolerance);
  end
  check(relaxed || worst <= tolerance, $sformatf(
        "axis %0d %s: not back in regulation under %s after %0d samples: %s, error %.4f, tolerance %.4f",
        axis, title, soak_law_name(soak_setup[axis].law),
        soak_settle_samples(soak_setup[axis].law), text, worst, tolerance));
  bus_read(status_addr(axis, ST_PWM_FIRST), data);
  check(data[17], $sformatf("axis %0d %s: gates not running", axis, label));
  bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
  check(data == 32'h0, $sformatf("axis %0d %s: latched causes %05h", axis, title, data));
endtask

// A change from hysteresis to PI comes with the axis settled, and its regulation is not checked.
// The integrators start from the voltage measured over the last interval, which carries the
// dead-time loss of every switching under the variable form and is one whole vector under the
// limited form, and settle at the integral rate, which the specification leaves open.
task automatic soak_law_change(input int axis, input bit settled, output string done);
  sid_law_e law;
  sid_law_e previous;
  previous = soak_setup[axis].law;
  if (soak_tour[axis].size() > 0) begin
    law = soak_law_of(soak_tour[axis].pop_front());
  end else begin
    law = soak_law_of((soak_law_index(previous) + soak_range(axis, 1, 3)) % 4);
  end
  if (law == LAW_PI && previous != LAW_DEADBEAT && !settled) law = LAW_DEADBEAT;
  if (law != LAW_PI && soak_range(axis, 0, 1) == 1) begin
    soak_new_reference(axis);
    wait_cycles(soak_range(axis, 0, 3 * soak_setup[axis].period));
  end
  soak_setup[axis].law = law;
  soak_from_hyst[axis] = 1'b0;
  if (law == LAW_PI && previous != LAW_DEADBEAT) soak_from_hyst[axis] = 1'b1;
  bus_write(shadow_addr(axis, PRM_MODE), soak_mode_word(law));
  soak_commit(axis, $sformatf("%s to %s", soak_law_name(previous), soak_law_name(law)));
  soak_law_changes[soak_law_index(previous)][soak_law_index(law)]++;
  done = $sformatf("%s to %s", soak_law_name(previous), soak_law_name(law));
endtask

// gains and limit committed during a step
task automatic soak_gains(input int axis, output string done);
  soak_setup[axis].kp = soak_real(axis, 1.3, 1.5);
  soak_setup[axis].ki = soak_real(axis, 0.009, 0.011);
  soak_setup[axis].vlimit = soak_real(axis, 0.55, 0.6);
  soak_new_reference(axis);
  wait_cycles(soak_range(axis, 0, 3 * soak_setup[axis].period));
  bus_write(shadow_addr(axis, PRM_KP_D), coef_word(soak_setup[axis].kp));
  bus_write(shadow_addr(axis, PRM_KP_Q), coef_word(soak_setup[axis].kp));
  bus_write(shadow_addr(axis, PRM_KI_D), coef_word(soak_setup[axis].ki));
  bus_write(shadow_addr(axis, PRM_KI_Q), coef_word(soak_setup[axis].ki));
  bus_write(shadow_addr(axis, PRM_VLIMIT), 32'(q15(soak_setup[axis].vlimit)));
  soak_commit(axis, "gain commit");
  done = $sformatf("gains %.3f %.4f and limit %.3f", soak_setup[axis].kp, soak_setup[axis].ki,
                   soak_setup[axis].vlimit);
endtask

// The driver model holds the shorter dead times until every phase has taken the new ones.
task automatic soak_dead(input int axis, output string done);
  int high;
  int low;
  high = soak_range(axis, 6, 20);
  low  = soak_range(axis, 6, 20);
  if (high < u_driver.dead_high[axis]) u_driver.dead_high[axis] = high;
  if (low < u_driver.dead_low[axis]) u_driver.dead_low[axis] = low;
  bus_write(cfg_addr(axis, CFG_PWM_FIRST + 2), 32'(high) | (32'(low) << 8));
  soak_setup[axis].dt_high = high;
  soak_setup[axis].dt_low  = low;
  wait_cycles(4 * 2 * soak_setup[axis].period);
  u_driver.dead_high[axis] = high;
  u_driver.dead_low[axis]  = low;
  done = $sformatf("dead times %0d %0d", high, low);
endtask

// carrier period 1000 or 1500, both locked at OSR 25 and 50, with Ts
task automatic soak_period(input int axis, output string done);
  int period;
  logic [31:0] data;
  longint start;
  period = soak_setup[axis].period == 1000 ? 1500 : 1000;
  soak_settings_stable[axis] = 1'b0;
  soak_setup[axis].period = period;
  soak_setup[axis].ts = 2.0 * real'(period) * CYCLE_TIME / TIME_BASE;
  bus_write(cfg_addr(axis, CFG_ENC_FIRST + 6), 32'(period + period / 2));
  bus_write(shadow_addr(axis, PRM_PERIOD), 32'(period));
  bus_write(shadow_addr(axis, PRM_TS), coef_word(soak_setup[axis].ts));
  soak_commit(axis, "period commit");
  start = cycle;
  do begin
    wait_cycles(200);
    bus_read(status_addr(axis, ST_PWM_FIRST + 1), data);
  end while (int'(data[15:0]) != period && cycle - start < 20000);
  check(int'(data[15:0]) == period, $sformatf("axis %0d: carrier period %0d in use, %0d committed",
                                             axis, data[15:0], period));
  soak_settings_stable[axis] = 1'b1;
  done = $sformatf("period %0d", period);
endtask

// data filter OSR 50 or 25, event delay and channel gains
task automatic soak_osr(input int axis, output string done);
  int osr;
  real raw_half;
  logic [31:0] data;
  longint start;
  osr = soak_setup[axis].osr == 50 ? 25 : 50;
  soak_settings_stable[axis] = 1'b0;
  soak_setup[axis].osr = osr;
  soak_setup[axis].event_delay = 3 * osr * HYST_SDM_DIV / 2;
  raw_half = $pow(real'(osr), 3.0) / 2.0;
  bus_write(cfg_addr(axis, CFG_SDM_FIRST + 0), 32'(osr) | (32'd3 << 16) | (32'd16 << 24));
  bus_write(cfg_addr(axis, CFG_PWM_FIRST + 1), 32'(soak_setup[axis].event_delay));
  vertex_delay[axis] = soak_setup[axis].event_delay;
  for (int channel = 0; channel < 3; channel++) begin
    bus_write(shadow_addr(axis, PRM_GAIN0 + channel), coef_word(
              CURRENT_FULL_SCALE / CURRENT_BASE / raw_half));
  end
  bus_write(shadow_addr(axis, PRM_GAIN0 + 3), coef_word(VDC_FULL_SCALE / VOLTAGE_BASE / raw_half));
  soak_commit(axis, "OSR gains");
  start = cycle;
  do begin
    wait_cycles(200);
    bus_read(status_addr(axis, ST_SDM_FIRST + 1), data);
  end while (int'(data[8:0]) != osr && cycle - start < 20000);
  check(int'(data[8:0]) == osr, $sformatf("axis %0d: OSR %0d in use, %0d written", axis, data[8:0],
                                         osr));
  soak_settings_stable[axis] = 1'b1;
  done = $sformatf("OSR %0d", osr);
endtask

task automatic soak_safe_state(input int axis, input bit short_state);
  soak_ctrl[axis][AX_CTRL_SAFE] = short_state;
  soak_write_ctrl(axis);
  wait_cycles(4);
endtask

task automatic soak_trip_counts(input int axis, output logic [31:0] trips);
  bus_read(status_addr(axis, ST_PROT_FIRST + 4), trips);
endtask

// TRIP and PROT_TRIPS after a trip
task automatic soak_trip_status(input int axis, input logic [31:0] trips_before, input string label);
  logic [31:0] data;
  bus_read(axis_addr(axis, AX_IRQ_STATUS), data);
  check(data[AX_IRQ_TRIP], $sformatf("axis %0d %s: TRIP not raised (%02h)", axis, label,
                                     data[AX_IRQ_W-1:0]));
  soak_trip_counts(axis, data);
  check(data[15:0] == trips_before[15:0] + 16'd1, $sformatf(
        "axis %0d %s: PROT_TRIPS went from %0d to %0d", axis, label, trips_before[15:0], data[15:0]));
  bus_write(axis_addr(axis, AX_IRQ_STATUS), 32'h1 << AX_IRQ_TRIP);
  bus_read(axis_addr(axis, AX_IRQ_STATUS), data);
  check(!data[AX_IRQ_TRIP], $sformatf("axis %0d %s: TRIP still set after its clear", axis, label));
endtask

// driver fault, re-armed while present and after
task automatic soak_pin_trip(input int axis, output string done);
  int leg;
  bit short_state;
  longint pin;
  longint release_at;
  logic [31:0] trips;
  string label;
  leg = soak_range(axis, 0, 2);
  short_state = soak_range(axis, 0, 1) == 1;
  label = $sformatf("driver fault on leg %0d, %s", leg, short_state ? "low-side short" : "all-off");
  soak_trip_expected[axis] = 1'b1;
  soak_from_hyst[axis] = 1'b0;
  soak_safe_state(axis, short_state);
  bus_write(axis_addr(axis, AX_IRQ_STATUS), 32'h1 << AX_IRQ_TRIP);
  soak_trip_counts(axis, trips);
  wait_cycles(soak_range(axis, 0, 2 * soak_setup[axis].period));
  fault_pin(axis, leg, 1'b1, pin);
  ts_start(axis, pin + TRIP_PIN_CYCLES, short_state);
  wait_cycles(soak_setup[axis].dt_low + 10);
  sys_expect_latched(axis, CAUSE_DRV_FAULT0 + leg, label);
  sys_rearm_present(axis, CAUSE_DRV_FAULT0 + leg, label);
  wait_cycles(soak_range(axis, 100, 2 * soak_setup[axis].period));
  fault_pin(axis, leg, 1'b0, release_at);
  sys_wait_live_clear(axis, CAUSE_DRV_FAULT0 + leg, 200, label);
  ts_stop(axis, pin, label);
  sys_rearm_gone(axis, label);
  soak_trip_status(axis, trips, label);
  soak_trip_expected[axis] = 1'b0;
  soak_safe_state(axis, 1'b0);
  done = label;
endtask

// The cause latches at the end of the flag's cycle, so the axis is tripped from the next one.
task automatic soak_threshold_trip(input int axis, input int channel, input bit high,
                                   input bit short_state, input string label);
  logic [31:0] saved;
  longint flag_at;
  longint start;
  int cause;
  cause = high ? CAUSE_CMP_HIGH0 + channel : CAUSE_CMP_LOW0 + channel;
  bus_read(cfg_addr(axis, CFG_SDM_FIRST + 4 + channel), saved);
  bus_write(cfg_addr(axis, CFG_SDM_FIRST + 4 + channel),
            high ? {saved[31:16], 16'h8001} : {16'h7fff, saved[15:0]});
  flag_at = -1;
  start = cycle;
  while (flag_at < 0 && cycle - start < 4 * SYS_COMPARATOR_INTERVAL) begin
    @(negedge clk);
    if ((high ? u_dut.comp.over_high[axis][channel] : u_dut.comp.under_low[axis][channel])
        === 1'b1) begin
      flag_at = cycle;
      ts_start(axis, flag_at + SYS_FLAG_BOUND, short_state);
    end
  end
  check(flag_at >= 0, $sformatf("axis %0d %s: no comparator flag", axis, label));
  @(negedge clk);
  check(u_dut.trip.tripped[axis] === 1'b1, $sformatf("axis %0d %s: not tripped in the cycle after the flag",
                                                     axis, label));
  sys_check_safe(axis, short_state, soak_setup[axis].dt_low, label);
  sys_expect_latched(axis, cause, label);
  sys_rearm_present(axis, cause, label);
  wait_cycles(soak_range(axis, 100, 2 * soak_setup[axis].period));
  sys_check_safe(axis, short_state, soak_setup[axis].dt_low, {label, ", after the re-arm"});
  bus_write(cfg_addr(axis, CFG_SDM_FIRST + 4 + channel), saved);
  sys_wait_live_clear(axis, cause, 4 * SYS_COMPARATOR_INTERVAL, label);
  ts_on[axis] = 1'b0;
  check(ts_bad[axis] == 0 && ts_safe_at[axis] >= 0 && ts_safe_at[axis] <= flag_at + SYS_FLAG_BOUND,
        $sformatf("axis %0d %s: gates unsafe in %0d cycles from %0d cycles after the flag, first at cycle %0d (flag at %0d)",
                  axis, label, ts_bad[axis], SYS_FLAG_BOUND, ts_first_bad[axis], flag_at));
  sys_rearm_gone(axis, label);
endtask

// threshold moved past the channel's value and back
task automatic soak_current_trip(input int axis, output string done);
  int channel;
  bit high;
  bit short_state;
  logic [31:0] trips;
  string label;
  channel = soak_range(axis, 0, 3);
  high = soak_range(axis, 0, 1) == 1;
  short_state = soak_range(axis, 0, 1) == 1;
  label = $sformatf("%s threshold of channel %0d, %s", high ? "high" : "low", channel,
                    short_state ? "low-side short" : "all-off");
  soak_trip_expected[axis] = 1'b1;
  soak_from_hyst[axis] = 1'b0;
  soak_safe_state(axis, short_state);
  bus_write(axis_addr(axis, AX_IRQ_STATUS), 32'h1 << AX_IRQ_TRIP);
  soak_trip_counts(axis, trips);
  soak_threshold_trip(axis, channel, high, short_state, label);
  soak_trip_status(axis, trips, label);
  soak_trip_expected[axis] = 1'b0;
  soak_safe_state(axis, 1'b0);
  done = label;
endtask

// disturbances of one axis
task automatic soak_axis(input int axis);
  soak_kind_e plan[$];
  // the three law changes of the tour and every other kind but the step once, in a shuffled
  // order with a law change at the head of each third, before the random draws
  for (int kind = SOAK_GAINS; kind < SOAK_KINDS; kind++) plan.push_back(soak_kind_e'(kind));
  for (int i = plan.size() - 1; i > 0; i--) begin
    int j;
    soak_kind_e swap;
    j = soak_range(axis, 0, i);
    swap = plan[i];
    plan[i] = plan[j];
    plan[j] = swap;
  end
  plan.insert(4, SOAK_LAW);
  plan.insert(2, SOAK_LAW);
  plan.push_front(SOAK_LAW);
  while (!soak_stop) begin
    soak_kind_e kind;
    int draw;
    int burst;
    string label;
    if (soak_hold) begin
      soak_idle[axis] = 1'b1;
      wait (!soak_hold);
      soak_idle[axis] = 1'b0;
    end
    if (soak_resumed[axis]) begin
      soak_resumed[axis] = 1'b0;
      soak_regulate(axis, {"after ", soak_global_label});
      continue;
    end
    // a burst, each one in the transient of the one before
    burst = plan.size() > 0 ? 1 : soak_range(axis, 1, 3);
    label = "";
    for (int item = 0; item < burst; item++) begin
      string done;
      draw = soak_range(axis, 0, 99);
      if (plan.size() > 0) kind = plan.pop_front();
      else if (draw < 25) kind = SOAK_STEP;
      else if (draw < 55) kind = SOAK_LAW;
      else if (draw < 63) kind = SOAK_GAINS;
      else if (draw < 71) kind = SOAK_DEAD;
      else if (draw < 78) kind = SOAK_PERIOD;
      else if (draw < 85) kind = SOAK_OSR;
      else if (draw < 93) kind = SOAK_PIN_TRIP;
      else kind = SOAK_CURRENT_TRIP;
      soak_kind_count[axis][kind]++;
      wait_cycles(soak_range(axis, 0, 2 * soak_setup[axis].period));
      case (kind)
        SOAK_STEP: begin
          soak_new_reference(axis);
          done = "a reference step";
        end
        SOAK_LAW: soak_law_change(axis, item == 0, done);
        SOAK_GAINS: soak_gains(axis, done);
        SOAK_DEAD: soak_dead(axis, done);
        SOAK_PERIOD: soak_period(axis, done);
        SOAK_OSR: soak_osr(axis, done);
        SOAK_PIN_TRIP: soak_pin_trip(axis, done);
        default: soak_current_trip(axis, done);
      endcase
      label = item == 0 ? done : {label, ", ", done};
    end
    soak_regulate(axis, {"after ", label});
  end
  soak_idle[axis] = 1'b1;
endtask

// random reads, the status words in a permuted order
task automatic soak_traffic();
  int index;
  int stride;
  index  = soak_range(SOAK_TRAFFIC, 0, NUM_AXES * SOAK_STATUS_WORDS - 1);
  stride = 2 * soak_range(SOAK_TRAFFIC, 0, 60) + 1;
  while (!soak_stop) begin
    logic [PADDR_W-1:0] addr;
    logic [31:0] data;
    logic slverr;
    int draw;
    wait_cycles(soak_range(SOAK_TRAFFIC, 4, 240));
    draw = soak_range(SOAK_TRAFFIC, 0, 99);
    if (draw < 70) begin
      index = (index + stride) % (NUM_AXES * SOAK_STATUS_WORDS);
      addr  = status_addr(index / SOAK_STATUS_WORDS, index % SOAK_STATUS_WORDS);
    end else if (draw < 76) begin
      addr = REG_PM_COUNT_BASE + PADDR_W'(4 * soak_range(SOAK_TRAFFIC, 0, PM_COUNT_WORDS - 1));
    end else if (draw < 82) begin
      addr = axis_addr(soak_range(SOAK_TRAFFIC, 0, NUM_AXES - 1), AX_IRQ_STATUS);
    end else if (draw < 86) begin
      addr = REG_GLB_IRQ_STATUS;
    end else if (draw < 90) begin
      addr = REG_GLB_STATUS;
    end else if (draw < 95) begin
      addr = REG_CAP_STATUS;
    end else begin
      addr = REG_ID;
    end
    bus_read_raw(addr, data, slverr);
  end
endtask

// capture: read a frozen ring whole and arm again, or trigger
task automatic soak_capture_step();
  logic [31:0] status;
  logic [31:0] data;
  cap_status(status);
  if (status[1:0] == 2'(CAP_FROZEN)) begin
    soak_ring_reads++;
    bus_read(REG_GLB_IRQ_STATUS, data);
    check(data[GLB_IRQ_CAP_TRIGGERED], $sformatf("CAP_TRIGGERED not raised by a frozen ring (%02h)",
                                                 data[1:0]));
    cap_read_ring(soak_capture_mask, $sformatf("ring %0d", soak_ring_reads), 1'b1);
    bus_write(REG_GLB_IRQ_STATUS, 32'h1 << GLB_IRQ_CAP_TRIGGERED);
    cap_arm(soak_range(SOAK_CONTROLLER, 0, 1) == 1, soak_range(SOAK_CONTROLLER, 24, 96));
  end else if (status[1:0] == 2'(CAP_RUN) && soak_range(SOAK_CONTROLLER, 0, 3) == 0) begin
    soak_sw_triggers++;
    bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_CAP_TRIGGER);
  end else if (status[1:0] == 2'(CAP_IDLE)) begin
    cap_arm(soak_range(SOAK_CONTROLLER, 0, 1) == 1, soak_range(SOAK_CONTROLLER, 24, 96));
  end
endtask

// positions against the encoder model
task automatic soak_check_positions(input string label);
  logic [31:0] data;
  wait_cycles(50);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    longint expected;
    bus_read(status_addr(axis, ST_ENC_FIRST + 0), data);
    enc_position(axis, expected);
    check(longint'(data[23:0]) == expected, $sformatf("axis %0d %s: position %0d, encoder at %0d",
                                                      axis, label, data[23:0], expected));
  end
endtask

// The rotors turn only once the angle unit counts again (about 250 cycles after a core reset) and
// the diodes have brought every current to zero; with a current flowing the back-EMF would drive
// the plant through the diodes.
task automatic soak_restart_axes(input bit commit);
  longint start;
  wait_cycles(300);
  start = cycle;
  forever begin
    bit flowing;
    flowing = 1'b0;
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      real d;
      real q;
      plant_currents(axis, d, q);
      if (d != 0.0 || q != 0.0) flowing = 1'b1;
    end
    if (!flowing) break;
    if (cycle - start > 20000) begin
      check(1'b0, "plant currents still flowing 20000 cycles after the gates went off");
      break;
    end
    wait_cycles(50);
  end
  position_rotors(2000.0, 4000);
  for (int axis = 0; axis < NUM_AXES; axis++) soak_write_ctrl(axis);
  if (commit) begin
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_COMMIT);
      wait_commit_bus(axis);
    end
  end
  wait_cycles(16);
  rearm_axes(4'b1111);
  for (int axis = 0; axis < NUM_AXES; axis++) wait_running(axis, 40000);
endtask

task automatic soak_park();
  logic [31:0] data;
  logic slverr;
  int hold;
  int on_cycles;
  bus_write(REG_GLB_IRQ_STATUS, 32'h1 << GLB_IRQ_PARKED);
  bus_write(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK);
  wait_parked(1'b1);
  bus_read(REG_GLB_IRQ_STATUS, data);
  check(data[GLB_IRQ_PARKED], "PARKED not raised by park");
  check(irq[NUM_AXES] === 1'b1, "block interrupt line low with PARKED raised and enabled");
  bus_read_raw(CAP_WINDOW_BASE, data, slverr);
  check(slverr && data == 32'h0, $sformatf("window read served while parked (%08h)", data));
  hold = soak_range(SOAK_CONTROLLER, 2000, 8000);
  on_cycles = 0;
  repeat (hold) begin
    @(negedge clk);
    if (gate !== '0) on_cycles++;
  end
  check(on_cycles == 0, $sformatf("gates on in %0d of %0d parked cycles", on_cycles, hold));
  bus_write(REG_GLB_CTRL, 32'h0);
  wait_parked(1'b0);
  bus_write(REG_GLB_IRQ_STATUS, 32'h1 << GLB_IRQ_PARKED);
  for (int axis = 0; axis < NUM_AXES; axis++) wait_running(axis, 40000);
endtask

task automatic soak_core_reset();
  logic [31:0] data;
  int length;
  wait_cycles(soak_range(SOAK_CONTROLLER, 0, 1999));
  length = soak_range(SOAK_CONTROLLER, 10, 16);

  // the reset sets the position to 0, so the rotors return to the encoder's zero inside it; the
  // reset outlasts the synchronizer and glitch filter, so that the jump is not counted after it
  rst_n <= 1'b0;
  for (int axis = 0; axis < NUM_AXES; axis++) plant_set_angle(axis, 0.0);
  wait_cycles(length);
  rst_n <= 1'b1;
  wait_cycles(2);
  check(gate == '0, $sformatf("gates %06h after a core reset", gate));
  wait_cycles(100);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_read(axis_addr(axis, AX_CTRL), data);
    check(data == (soak_ctrl[axis] & ~(32'h1 << AX_CTRL_ENABLE)), $sformatf(
          "axis %0d AX_CTRL %08h after a core reset, %08h written", axis, data, soak_ctrl[axis]));
    bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
    check(data == (32'h1 << CAUSE_RESET), $sformatf("axis %0d latched causes %05h after a core reset",
                                                    axis, data));
    bus_read(axis_addr(axis, AX_IRQ_STATUS), data);
    check(data[AX_IRQ_TRIP], $sformatf("axis %0d TRIP not raised by the core reset", axis));
    bus_write(axis_addr(axis, AX_IRQ_STATUS), 32'((1 << AX_IRQ_W) - 1));
    bus_read(active_addr(axis, PRM_PERIOD), data);
    check(int'(data) == soak_setup[axis].period, $sformatf(
          "axis %0d active PERIOD %0d after a core reset, %0d committed", axis, data,
          soak_setup[axis].period));
  end
  cap_status(data);
  check(data == 32'h0, $sformatf("CAP_STATUS %08h after a core reset", data));
  check(gate == '0, $sformatf("gates %06h before the re-arm", gate));
  soak_restart_axes(1'b1);
  soak_check_positions("after a core reset");
  cap_arm(soak_range(SOAK_CONTROLLER, 0, 1) == 1, soak_range(SOAK_CONTROLLER, 24, 96));
  wait_cycles(SOAK_SPEED_TIMEOUT + 4000);
endtask

// host reset, then the axes set up again from their intended state
task automatic soak_host_reset();
  logic [31:0] data;
  int length;
  wait_cycles(soak_range(SOAK_CONTROLLER, 0, 1999));
  length = soak_range(SOAK_CONTROLLER, 1, 6);
  presetn <= 1'b0;
  wait_cycles(length);
  presetn <= 1'b1;
  wait_cycles(40);
  check(gate == '0, $sformatf("gates %06h after a host reset", gate));
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_read(axis_addr(axis, AX_CTRL), data);
    check(data == 32'h0, $sformatf("axis %0d AX_CTRL %08h after a host reset", axis, data));
    bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
    check(data == 32'h0, $sformatf("axis %0d latched causes %05h after a host reset", axis, data));
  end
  bus_read(REG_CAP_CTRL, data);
  check(data == 32'h0, $sformatf("CAP_CTRL %08h after a host reset", data));
  // the CPR write of the setup sets the position to 0, with the rotors at the encoder's zero
  for (int axis = 0; axis < NUM_AXES; axis++) plant_set_angle(axis, 0.0);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    hyst_write_set(axis, soak_hyst);
    setup_axis(axis, soak_setup[axis], 1'b0);
    soak_write_reference(axis, soak_ref_d[axis], soak_ref_q[axis]);
  end
  soak_write_irq_enables();
  soak_restart_axes(1'b0);
  soak_check_positions("after a host reset");
  cap_arm(soak_range(SOAK_CONTROLLER, 0, 1) == 1, soak_range(SOAK_CONTROLLER, 24, 96));
  wait_cycles(SOAK_SPEED_TIMEOUT + 4000);
endtask

// block-wide event at the barrier
task automatic soak_global(input int which);
  longint start;
  string names[3];
  names = '{"park", "a core reset", "a host reset"};
  soak_hold = 1'b1;
  start = cycle;
  wait (soak_idle[0] && soak_idle[1] && soak_idle[2] && soak_idle[3]);
  soak_global_busy = 1'b1;
  for (int axis = 0; axis < NUM_AXES; axis++) soak_trip_expected[axis] = 1'b1;
  note($sformatf("%s after %0d cycles at the barrier", names[which], cycle - start));
  case (which)
    0: soak_park();
    1: soak_core_reset();
    default: soak_host_reset();
  endcase
  soak_global_count[which]++;
  soak_global_label = names[which];
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    soak_trip_expected[axis] = 1'b0;
    soak_from_hyst[axis] = 1'b0;
    soak_resumed[axis] = 1'b1;
  end
  soak_global_busy = 1'b0;
  soak_hold = 1'b0;
endtask

// block-wide events in a shuffled order, capture in between
task automatic soak_controller();
  int order[3];
  int next;
  longint start;
  order = '{0, 1, 2};
  for (int i = 2; i > 0; i--) begin
    int j;
    int swap;
    j = soak_range(SOAK_CONTROLLER, 0, i);
    swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  next  = 0;
  start = cycle;
  while (cycle < soak_end) begin
    wait_cycles(soak_range(SOAK_CONTROLLER, 4000, 16000));
    soak_capture_step();
    if (next < 3 && cycle - start >= (soak_end - start) * longint'(next + 1) / 4) begin
      soak_global(order[next]);
      next++;
    end
  end
  soak_stop = 1'b1;
endtask

task automatic soak_bring_up();
  axis_setup_t setups[NUM_AXES];
  soak_hyst = hyst_default(LAW_HYST_VAR);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    setups[axis] = soak_axis_setup(soak_law_of(SOAK_TOUR_START[axis]));
    setups[axis].phase = 500 * axis;
    soak_setup[axis] = setups[axis];
    soak_ctrl[axis] = (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB);
    soak_trip_expected[axis] = 1'b1;
    soak_settings_stable[axis] = 1'b1;
    soak_idle[axis] = 1'b0;
    soak_resumed[axis] = 1'b0;
    soak_from_hyst[axis] = 1'b0;
    soak_worst_ratio[axis] = 0.0;
    soak_worst_text[axis] = "";
    soak_regulations[axis] = 0;
    vertex_delay[axis] = setups[axis].event_delay;
    hyst_write_set(axis, soak_hyst);
  end
  soak_tour[0] = '{1, 2, 0};
  soak_tour[1] = '{2, 3, 0};
  soak_tour[2] = '{3, 1, 3};
  soak_tour[3] = '{2, 1, 0};
  cm_start();
  jsb_start();
  bring_up(4'b1111, setups, 1'b0);
  soak_capture_mask = soak_range(SOAK_CONTROLLER, 1, 15);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    soak_ctrl[axis][AX_CTRL_CAPTURE] = soak_capture_mask[axis];
    soak_write_ctrl(axis);
    soak_new_reference(axis);
  end
  soak_write_irq_enables();
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_write(axis_addr(axis, AX_IRQ_STATUS), 32'((1 << AX_IRQ_W) - 1));
  end
  bus_write(REG_GLB_IRQ_STATUS, 32'h3);
  cap_arm(1'b1, soak_range(SOAK_CONTROLLER, 24, 96));
  wait_cycles(SOAK_SPEED_TIMEOUT + 4000);
  for (int axis = 0; axis < NUM_AXES; axis++) soak_trip_expected[axis] = 1'b0;
endtask

task automatic soak_report();
  int unread;
  string kinds;
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    note($sformatf(
         "axis %0d: %0d steps, %0d law changes, %0d gain commits, %0d dead-time, %0d period and %0d OSR changes, %0d pin and %0d threshold trips; %0d regulation checks, worst error %.2f of its tolerance (%s)",
         axis, soak_kind_count[axis][SOAK_STEP], soak_kind_count[axis][SOAK_LAW],
         soak_kind_count[axis][SOAK_GAINS], soak_kind_count[axis][SOAK_DEAD],
         soak_kind_count[axis][SOAK_PERIOD], soak_kind_count[axis][SOAK_OSR],
         soak_kind_count[axis][SOAK_PIN_TRIP], soak_kind_count[axis][SOAK_CURRENT_TRIP],
         soak_regulations[axis], soak_worst_ratio[axis], soak_worst_text[axis]));
    check(soak_regulations[axis] > 0, $sformatf("axis %0d: no regulation check", axis));
    check(u_driver.violations(axis) == 0, $sformatf("axis %0d: %0d shoot-through and %0d dead-time violations",
                                                    axis, u_driver.shoot_through[axis],
                                                    u_driver.dead_violation[axis]));
  end
  kinds = "";
  for (int from = 0; from < 4; from++) begin
    for (int to = 0; to < 4; to++) begin
      if (from != to) kinds = {kinds, $sformatf(" %0d", soak_law_changes[from][to])};
    end
  end
  note($sformatf("law changes PI to deadbeat, variable, limited; deadbeat to PI, variable, limited; variable to PI, deadbeat, limited; limited to PI, deadbeat, variable:%s",
                 kinds));
  note($sformatf("%0d parks, %0d core resets, %0d host resets; %0d rings read whole, %0d software triggers; %0d regulation checks after a change from hysteresis to PI not made",
                 soak_global_count[0], soak_global_count[1], soak_global_count[2], soak_ring_reads,
                 soak_sw_triggers, soak_waived));
  unread = 0;
  foreach (soak_status_read[axis, word]) if (!soak_status_read[axis][word]) unread++;
  note($sformatf("%0d transfers, longest register access %0d cycles and window read %0d cycles from the setup cycle (%0d window reads), %0d over the bound; %0d read values checked, %0d wrong; %0d of %0d status words not read",
                 am_transfers, am_worst_register, am_worst_window, am_window_reads, am_over_bound,
                 am_value_checks, am_value_bad, unread, NUM_AXES * SOAK_STATUS_WORDS));
  check(unread == 0, $sformatf("%0d status words never read", unread));
  check(soak_global_count[0] == 1 && soak_global_count[1] == 1 && soak_global_count[2] == 1,
        "a block-wide event did not run");
  jsb_report(4'b1111, "soak");
  cap_report("soak");
endtask

task automatic test_soak();
  int seed;
  longint cycles;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  cycles = 600_000;
  void'($value$plusargs("soak_cycles=%d", cycles));
  soak_seed(seed);
  note($sformatf("seed %0d, %0d cycles of disturbances", seed, cycles));
  watchdog_limit = cycles + 600_000;
  foreach (soak_kind_count[axis, kind]) soak_kind_count[axis][kind] = 0;
  foreach (soak_law_changes[from, to]) soak_law_changes[from][to] = 0;
  foreach (soak_global_count[i]) soak_global_count[i] = 0;
  foreach (soak_status_read[axis, word]) soak_status_read[axis][word] = 1'b0;
  foreach (soak_samples[axis]) soak_samples[axis] = 0;
  soak_bring_up();
  soak_on = 1'b1;
  soak_end = cycle + cycles;
  fork
    soak_axis(0);
    soak_axis(1);
    soak_axis(2);
    soak_axis(3);
    soak_traffic();
    soak_controller();
  join
  soak_on = 1'b0;
  wait_cycles(200);
  soak_report();
endtask


