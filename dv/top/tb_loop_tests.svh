// per-unit bases of the testbench and the channel full scales of the plants
localparam real CURRENT_BASE = 20.0;
localparam real VOLTAGE_BASE = 48.0;
localparam real CURRENT_FULL_SCALE = 40.0;
localparam real VDC_FULL_SCALE = 80.0;
localparam int LATENCY_TARGET = 160;
localparam real DUTY_TARGET = 25.0;

// a PI step from rest settles within this band after this many samples (top_pi_step);
// a restart after an outage is held to the same bound
localparam int PI_SETTLE_SAMPLES = 35;
localparam real PI_SETTLE_BAND = 0.0125;

typedef struct {
  int period;
  int phase;
  int osr;
  int event_delay;
  int dt_high;
  int dt_low;
  int min_pulse;
  int dead_comp;
  sid_law_e law;
  sid_sample_mode_e sample_mode;
  bit async_enable;
  sid_load_mode_e load_mode;
  int timer;
  real vlimit;
  int filter_share;
  real vdc_min;
  real kp;
  real ki;
  real kb;
  int missed_limit;
  int speed_timeout;
  real r;
  real ld;
  real lq;
  real psi;
  real ts;
  real wscale;
} axis_setup_t;

function automatic real magnitude_of(input real value);
  return value < 0.0 ? -value : value;
endfunction

function automatic logic [31:0] coef_word(input real value);
  return sid_ref_pkg::coef_encode(value);
endfunction

function automatic logic [15:0] q15(input real value);
  longint scaled;
  scaled = longint'($floor(value * 32768.0 + 0.5));
  if (scaled > 32767) scaled = 32767;
  if (scaled < -32768) scaled = -32768;
  return 16'(scaled);
endfunction

function automatic real from_q15(input logic [15:0] value);
  return real'($signed(value)) / 32768.0;
endfunction

function automatic axis_setup_t default_setup();
  axis_setup_t setup;
  setup.period = 1000;
  setup.phase = 0;
  setup.osr = 50;
  setup.event_delay = 1500;
  setup.dt_high = 12;
  setup.dt_low = 8;
  setup.min_pulse = 20;
  setup.dead_comp = 0;
  setup.law = LAW_PI;
  setup.sample_mode = SMP_ZERO;
  setup.async_enable = 1'b0;
  setup.load_mode = LOAD_ZERO;
  setup.timer = 700;
  setup.vlimit = 0.55;
  setup.filter_share = 0;
  setup.vdc_min = 0.25;
  setup.kp = 1.3;
  setup.ki = 0.01;
  setup.kb = 0.008;
  setup.missed_limit = 0;
  setup.speed_timeout = 400000;
  setup.r = 0.05 * CURRENT_BASE / VOLTAGE_BASE;
  setup.ld = 0.5;
  setup.lq = 0.6;
  setup.psi = 0.4;
  setup.ts = 0.1;
  setup.wscale = 0.0;
  return setup;
endfunction

// Plant settings and readings move 1 ps past a rising edge (the drive time of the bus), because
// the plant steps at that edge, where a test resumes from a wait in an order the language leaves
// open. From the low phase they go at once, as nothing steps there.
task automatic plant_settle();
  if (clk !== 1'b0) #(1ps);
endtask

// plant access by axis; generate scopes need constant indices
task automatic plant_set_speed(input int axis, input real mech_turns_per_second);
  plant_settle();
  case (axis)
    0: g_axis[0].u_plant.speed = mech_turns_per_second;
    1: g_axis[1].u_plant.speed = mech_turns_per_second;
    2: g_axis[2].u_plant.speed = mech_turns_per_second;
    default: g_axis[3].u_plant.speed = mech_turns_per_second;
  endcase
endtask

task automatic plant_freeze(input int axis, input bit frozen);
  plant_settle();
  case (axis)
    0: g_axis[0].u_plant.frozen = frozen;
    1: g_axis[1].u_plant.frozen = frozen;
    2: g_axis[2].u_plant.frozen = frozen;
    default: g_axis[3].u_plant.frozen = frozen;
  endcase
endtask

task automatic plant_set_currents(input int axis, input real d, input real q);
  plant_settle();
  case (axis)
    0: begin
      g_axis[0].u_plant.i_d = d;
      g_axis[0].u_plant.i_q = q;
    end
    1: begin
      g_axis[1].u_plant.i_d = d;
      g_axis[1].u_plant.i_q = q;
    end
    2: begin
      g_axis[2].u_plant.i_d = d;
      g_axis[2].u_plant.i_q = q;
    end
    default: begin
      g_axis[3].u_plant.i_d = d;
      g_axis[3].u_plant.i_q = q;
    end
  endcase
endtask

task automatic plant_set_supply(input int axis, input real vdc);
  plant_settle();
  case (axis)
    0: g_axis[0].u_plant.vdc_source = vdc;
    1: g_axis[1].u_plant.vdc_source = vdc;
    2: g_axis[2].u_plant.vdc_source = vdc;
    default: g_axis[3].u_plant.vdc_source = vdc;
  endcase
endtask

task automatic plant_currents(input int axis, output real d, output real q);
  plant_settle();
  case (axis)
    0: begin
      d = g_axis[0].u_plant.i_d;
      q = g_axis[0].u_plant.i_q;
    end
    1: begin
      d = g_axis[1].u_plant.i_d;
      q = g_axis[1].u_plant.i_q;
    end
    2: begin
      d = g_axis[2].u_plant.i_d;
      q = g_axis[2].u_plant.i_q;
    end
    default: begin
      d = g_axis[3].u_plant.i_d;
      q = g_axis[3].u_plant.i_q;
    end
  endcase
endtask

// encoder model readings, taken past the rising edge at which the model counts
task automatic enc_count(input int axis, output longint count);
  plant_settle();
  case (axis)
    0: count = g_axis[0].u_enc.count;
    1: count = g_axis[1].u_enc.count;
    2: count = g_axis[2].u_enc.count;
    default: count = g_axis[3].u_enc.count;
  endcase
endtask

task automatic enc_position(input int axis, output longint position);
  plant_settle();
  case (axis)
    0: position = g_axis[0].u_enc.position;
    1: position = g_axis[1].u_enc.position;
    2: position = g_axis[2].u_enc.position;
    default: position = g_axis[3].u_enc.position;
  endcase
endtask

task automatic enc_sector(input int axis, output int sector);
  plant_settle();
  case (axis)
    0: sector = g_axis[0].u_enc.sector;
    1: sector = g_axis[1].u_enc.sector;
    2: sector = g_axis[2].u_enc.sector;
    default: sector = g_axis[3].u_enc.sector;
  endcase
endtask

// job scoreboard state
sid_ref_pkg::sid_ref_model ref_model = new();
sid_prm_words_t sb_prm[NUM_AXES];
sid_prm_words_t sb_prm_next[NUM_AXES];
bit sb_gains_pending[NUM_AXES];
int sb_gains_switch_job[NUM_AXES];
logic [31:0] sb_ref[NUM_AXES];
logic [31:0] sb_ref_previous[NUM_AXES];
logic [31:0] sb_jobs[NUM_AXES];
int sb_jobs_seen[NUM_AXES];
int sb_jobs_lost[NUM_AXES];
int sb_latency_sum[NUM_AXES];
int sb_latency_max[NUM_AXES];
int sb_latency_count[NUM_AXES];
int sb_limited[NUM_AXES];
int sb_period[NUM_AXES];
int sb_dt_high[NUM_AXES];
int sb_dt_low[NUM_AXES];
int sb_min_pulse[NUM_AXES];
int sb_expected_compare[NUM_AXES][3];
bit sb_compare_valid[NUM_AXES];
bit sb_check_compares[NUM_AXES];
bit sb_check_latency[NUM_AXES];
bit sb_check_samples[NUM_AXES];
bit sb_tracking[NUM_AXES];
logic [31:0] sb_last_status[NUM_AXES][8];
bit monitor_stop;
int monitor_mask;
bit latency_checked = 1'b0;
bit sb_verbose = $test$plusargs("sb_verbose");
int sb_compare_checks[NUM_AXES];
int sb_sample_checks[NUM_AXES];

// a job for the reference model that reproduces what the design reports: currents in
// the alpha-beta frame at angle zero through a gain of 2^-20, so Park and inverse Park
// are identities and the model's id, iq and V equal the reported ones
function automatic sid_ref_pkg::sid_ref_job_t observed_job(
    input int axis, input logic [31:0] words[8], input logic [31:0] reference);
  sid_ref_pkg::sid_ref_job_t job;
  real i_d;
  real i_q;
  real phase[CH_PER_AXIS];
  i_d = from_q15(words[0][15:0]);
  i_q = from_q15(words[1][15:0]);
  phase[0] = i_d;
  phase[1] = -0.5 * i_d + 0.5 * sid_ref_pkg::SQRT3 * i_q;
  phase[2] = -0.5 * i_d - 0.5 * sid_ref_pkg::SQRT3 * i_q;
  phase[3] = sid_ref_pkg::wide_value(words[5]);
  job.axis = axis;
  job.kind = JOB_CONTROL;
  job.law = LAW_PI;
  // a restart job is computed from rest and is no preload job
  job.init = words[6][2] && !words[6][6];
  job.hold = words[6][3];
  for (int c = 0; c < CH_PER_AXIS; c++) begin
    job.sample[c] = sid_sample_t'(longint'($floor(phase[c] * 1048576.0 + 0.5)));
  end
  job.sin_park = '0;
  job.cos_park = sid_trig_t'(32'h4000_0000);
  job.sin_out = '0;
  job.cos_out = sid_trig_t'(32'h4000_0000);
  job.omega = '0;
  job.id_ref = reference[15:0];
  job.iq_ref = reference[31:16];
  return job;
endfunction

// the model's view of an active set: channel gains replaced by the observed-job scaling
function automatic sid_prm_words_t model_prm(input sid_prm_words_t active);
  sid_prm_words_t prm;
  prm = active;
  for (int c = 0; c < CH_PER_AXIS; c++) begin
    prm[PRM_GAIN0+c]   = sid_ref_pkg::coef_pack(65536, -19);
    prm[PRM_OFFSET0+c] = '0;
  end
  return prm;
endfunction

task automatic read_active_set(input int axis, output sid_prm_words_t prm);
  for (int word = 0; word < PRM_WORDS; word++) bus_read(active_addr(axis, word), prm[word]);
endtask

// compares of the reference stage, dead-time compensation off
function automatic void expected_compares(input logic [15:0] alpha, input logic [15:0] beta,
                                          input int period, input int dt_high, input int dt_low,
                                          input int min_pulse, output int compare[3]);
  longint a1;
  longint a2;
  longint s;
  longint v  [3];
  longint hi;
  longint lo;
  a1 = longint'($signed(alpha));
  a2 = longint'($signed(beta));
  v[0] = 4 * a1;
  s = (113512 * a2 + 16384) >>> 15;
  v[1] = s - 2 * a1;
  v[2] = -s - 2 * a1;
  hi = v[0];
  lo = v[0];
  for (int k = 1; k < 3; k++) begin
    if (v[k] > hi) hi = v[k];
    if (v[k] < lo) lo = v[k];
  end
  for (int k = 0; k < 3; k++) begin
    longint d;
    longint c;
    d = (2 * v[k] + 131072 - hi - lo) >>> 1;
    if (d < 0) d = 0;
    if (d > 131072) d = 131072;
    c = (d * longint'(period) + 65536) >>> 17;
    if (c < 0) c = 0;
    if (c > period) c = period;
    if (c > 0 && 2 * c < dt_high + min_pulse) c = 0;
    else if (c < period && 2 * (period - c) < dt_low + min_pulse) c = period;
    compare[k] = int'(c);
  end
endfunction

// write the configuration and parameter set of an axis and apply it
task automatic setup_axis(input int axis, input axis_setup_t setup, input bit clear_model = 1'b1);
  sid_prm_mode_t mode;
  real raw_half;
  real current_gain;
  real vdc_gain;
  int delay;

  // sigma-delta bank: data OSR, comparator order 3 at OSR 16, capture delay 8
  delay = 8;
  bus_write(cfg_addr(axis, CFG_SDM_FIRST + 0), 32'(setup.osr) | (32'd3 << 16) | (32'd16 << 24));
  bus_write(cfg_addr(axis, CFG_SDM_FIRST + 1), {4{8'(delay)}});
  bus_write(cfg_addr(axis, CFG_SDM_FIRST + 2), 32'd8);
  bus_write(cfg_addr(axis, CFG_SDM_FIRST + 3), 32'd40);

  // thresholds: phases at 0.9 of full scale, DC link between 0.3 and 0.8
  for (int channel = 0; channel < 3; channel++) begin
    bus_write(cfg_addr(axis, CFG_SDM_FIRST + 4 + channel), {16'(-1843), 16'(1843)});
  end
  bus_write(cfg_addr(axis, CFG_SDM_FIRST + 7), {16'(614), 16'(1638)});

  // modulator
  bus_write(cfg_addr(axis, CFG_PWM_FIRST + 0), 32'(setup.phase));
  bus_write(cfg_addr(axis, CFG_PWM_FIRST + 1), 32'(setup.event_delay));
  bus_write(cfg_addr(axis, CFG_PWM_FIRST + 2), 32'(setup.dt_high) | (32'(setup.dt_low) << 8));
  bus_write(cfg_addr(axis, CFG_PWM_FIRST + 3), 32'(setup.min_pulse));
  bus_write(cfg_addr(axis, CFG_PWM_FIRST + 4), 32'(setup.dead_comp));

  // encoder: 4096 counts, four pole pairs, window of 8 counts
  bus_write(cfg_addr(axis, CFG_ENC_FIRST + 0), 32'd4096);
  bus_write(cfg_addr(axis, CFG_ENC_FIRST + 1), 32'd4);
  bus_write(cfg_addr(axis, CFG_ENC_FIRST + 2), 32'd0);
  bus_write(cfg_addr(axis, CFG_ENC_FIRST + 3), 32'd2);
  bus_write(cfg_addr(axis, CFG_ENC_FIRST + 4), 32'd0);
  bus_write(cfg_addr(axis, CFG_ENC_FIRST + 5), 32'd3 | (32'(setup.speed_timeout) << 8));
  bus_write(cfg_addr(axis, CFG_ENC_FIRST + 6), 32'(setup.period + setup.period / 2));

  // protection: thresholds, driver faults, clock, overrun, missed run, conflicts
  bus_write(cfg_addr(axis, CFG_PROT_FIRST + 0),
            32'h0000_00ff | (32'h7 << CAUSE_DRV_FAULT0) | (32'h1 << CAUSE_CLK_MISSING)
            | (32'h1 << CAUSE_MISSED) | (32'h1 << CAUSE_GATE_CONFLICT));
  bus_write(cfg_addr(axis, CFG_PROT_FIRST + 1), 32'h0);

  // scheduler
  bus_write(cfg_addr(axis, CFG_SCHED_FIRST + 0), 32'(setup.missed_limit));

  // parameter set: channel gains to per unit, currents over 20 A, voltage over 48 V
  raw_half = $pow(real'(setup.osr), 3.0) / 2.0;
  current_gain = CURRENT_FULL_SCALE / CURRENT_BASE / raw_half;
  vdc_gain = VDC_FULL_SCALE / VOLTAGE_BASE / raw_half;
  mode = '0;
  mode.law = setup.law;
  mode.sample_mode = setup.sample_mode;
  mode.async_enable = setup.async_enable;
  mode.load_mode = setup.load_mode;
  bus_write(shadow_addr(axis, PRM_MODE), 32'(mode));
  bus_write(shadow_addr(axis, PRM_PERIOD), 32'(setup.period));
  bus_write(shadow_addr(axis, PRM_TIMER), 32'(setup.timer));
  bus_write(shadow_addr(axis, PRM_VLIMIT), {16'(setup.filter_share), q15(setup.vlimit)});
  for (int channel = 0; channel < 3; channel++) begin
    bus_write(shadow_addr(axis, PRM_GAIN0 + channel), coef_word(current_gain));
    bus_write(shadow_addr(axis, PRM_OFFSET0 + channel), 32'h0);
  end
  bus_write(shadow_addr(axis, PRM_GAIN0 + 3), coef_word(vdc_gain));
  bus_write(shadow_addr(axis, PRM_OFFSET0 + 3), 32'h0);
  bus_write(shadow_addr(axis, PRM_KP_D), coef_word(setup.kp));
  bus_write(shadow_addr(axis, PRM_KI_D), coef_word(setup.ki));
  bus_write(shadow_addr(axis, PRM_KP_Q), coef_word(setup.kp));
  bus_write(shadow_addr(axis, PRM_KI_Q), coef_word(setup.ki));
  bus_write(shadow_addr(axis, PRM_KB), coef_word(setup.kb));
  bus_write(shadow_addr(axis, PRM_R), coef_word(setup.r));
  bus_write(shadow_addr(axis, PRM_LD), coef_word(setup.ld));
  bus_write(shadow_addr(axis, PRM_LQ), coef_word(setup.lq));
  bus_write(shadow_addr(axis, PRM_PSI), coef_word(setup.psi));
  bus_write(shadow_addr(axis, PRM_TS), coef_word(setup.ts));
  bus_write(shadow_addr(axis, PRM_WSCALE), coef_word(setup.wscale));
  bus_write(shadow_addr(axis, PRM_VDC_MIN), 32'(q15(setup.vdc_min)));
  bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(axis);

  // scoreboard expectations
  read_active_set(axis, sb_prm[axis]);
  sb_gains_pending[axis] = 1'b0;
  sb_gains_switch_job[axis] = -1;
  if (clear_model) ref_model.clear_axis(axis);
  sb_ref[axis] = 32'h0;
  sb_ref_previous[axis] = 32'h0;
  sb_period[axis] = setup.period;
  sb_dt_high[axis] = setup.dt_high;
  sb_dt_low[axis] = setup.dt_low;
  sb_min_pulse[axis] = setup.min_pulse;
  sb_compare_valid[axis] = 1'b0;
  sb_check_compares[axis] = !setup.async_enable && setup.sample_mode == SMP_ZERO
      && setup.load_mode == LOAD_ZERO;
  sb_check_latency[axis] = !setup.async_enable && latency_checked;
  sb_check_samples[axis] = !setup.async_enable;
  u_driver.dead_high[axis] = setup.dt_high;
  u_driver.dead_low[axis] = setup.dt_low;
endtask

task automatic wait_commit_bus(input int axis, input int limit = 40000);
  logic [31:0] data;
  int waited;
  waited = 0;
  forever begin
    bus_read(axis_addr(axis, AX_CMD), data);
    if (!data[AX_CMD_COMMIT]) break;
    wait_cycles(20);
    waited += 22;
    if (waited > limit) begin
      check(1'b0, $sformatf("axis %0d commit still pending after %0d cycles", axis, limit));
      break;
    end
  end
endtask

// common part of every loop test
task automatic loop_prologue(input int axis_mask);
  bus_write(REG_SDM_DIV, 32'd20);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    sb_tracking[axis] = 1'b0;
    sb_jobs_seen[axis] = 0;
    sb_jobs_lost[axis] = 0;
    sb_latency_sum[axis] = 0;
    sb_latency_max[axis] = 0;
    sb_latency_count[axis] = 0;
    sb_limited[axis] = 0;
    sb_compare_checks[axis] = 0;
    sb_sample_checks[axis] = 0;
  end
  monitor_mask = axis_mask;
  monitor_stop = 1'b0;
endtask

// turn the rotors to a known electrical angle once the encoder is tracking
task automatic position_rotors(input real mech_speed, input int cycles);
  for (int axis = 0; axis < NUM_AXES; axis++) plant_set_speed(axis, mech_speed);
  wait_cycles(cycles);
  for (int axis = 0; axis < NUM_AXES; axis++) plant_set_speed(axis, 0.0);
endtask

task automatic start_axes(input int axis_mask, input logic safe = 1'b0);
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_RESTART);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!axis_mask[axis]) continue;
    bus_write(
        axis_addr(axis, AX_CTRL),
        (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB) | (32'(safe) << AX_CTRL_SAFE));
  end
  wait_cycles(16);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_REARM);
  end
endtask

task automatic wait_running(input int axis, input int limit);
  logic [31:0] data;
  int waited;
  waited = 0;
  forever begin
    bus_read(status_addr(axis, ST_PWM_FIRST), data);
    if (data[17]) break;
    wait_cycles(100);
    waited += 102;
    if (waited > limit) begin
      check(1'b0, $sformatf("axis %0d gates not running after %0d cycles", axis, limit));
      break;
    end
  end
endtask

task automatic set_reference(input int axis, input real id_ref, input real iq_ref);
  logic [31:0] value;
  value = {q15(iq_ref), q15(id_ref)};
  sb_ref_previous[axis] = sb_ref[axis];
  sb_ref[axis] = value;
  bus_write(axis_addr(axis, AX_REF), value);
endtask

// one finished job: status words 48 to 55 of the datapath
task automatic score_job(input int axis, input logic [31:0] words[8], input logic [31:0] latency,
                         input logic [31:0] compare01, input logic [31:0] compare2);
  bit hold;
  real best_error;
  sid_ref_pkg::sid_ref_result_t best;
  int best_choice;
  logic [31:0] refs[2];
  sid_prm_words_t prm_choice[2];
  int n_sets;
  real out_alpha;
  real out_beta;
  real out_mag;
  real cmd_mag;
  real radius;

  hold = words[6][3];
  if (words[6][6]) ref_model.clear_axis(axis);

  // reported law
  check(words[6][5:4] == LAW_PI, $sformatf("axis %0d job reports law %0d", axis, words[6][5:4]));

  // the reference sampled at pick, and the set before or after a commit; the
  // current ones first, and a candidate is taken once it matches
  refs[0] = sb_ref[axis];
  refs[1] = sb_ref_previous[axis];
  prm_choice[0] = model_prm(sb_prm[axis]);
  n_sets = 1;
  if (sb_gains_pending[axis]) begin
    prm_choice[1] = model_prm(sb_prm_next[axis]);
    n_sets = 2;
  end
  best_error  = 1.0e9;
  best_choice = 0;
  for (int g = 0; g < n_sets; g++) begin
    for (int r = 0; r < 2; r++) begin
      sid_ref_pkg::sid_ref_result_t result;
      real error;
      if (best_error <= 6.0) continue;
      result = ref_model.predict(observed_job(axis, words, refs[r]), prm_choice[g]);
      error = magnitude_of(result.vd * 32768.0 - real'($signed(words[2][15:0]))) +
          magnitude_of(result.vq * 32768.0 - real'($signed(words[3][15:0])));
      if (error < best_error) begin
        best_error = error;
        best = result;
        best_choice = g;
      end
    end
  end
  check(magnitude_of(best.vd * 32768.0 - real'($signed(words[2][15:0]))) <= 3.0 && magnitude_of(
        best.vq * 32768.0 - real'($signed(words[3][15:0]))) <= 3.0, $sformatf(
        "axis %0d job %0d: vd %0d vq %0d, model %.1f %.1f (id %.5f iq %.5f V %.5f flags %02h)",
        axis,
        words[7],
        $signed(
            words[2][15:0]
        ),
        $signed(
            words[3][15:0]
        ),
        best.vd * 32768.0,
        best.vq * 32768.0,
        from_q15(
            words[0][15:0]
        ),
        from_q15(
            words[1][15:0]
        ),
        best.vdc_guarded,
        words[6][5:0]
        ));
  if (best_choice == 1) begin
    sb_prm[axis] = sb_prm_next[axis];
    sb_gains_pending[axis] = 1'b0;
    sb_gains_switch_job[axis] = int'(words[7]);
    note($sformatf("axis %0d: new gains first used by job %0d", axis, words[7]));
  end
  ref_model.state[axis] = best.next;
  if (sb_verbose) begin
    $display(
        "%t job axis %0d #%0d id %.4f iq %.4f vd %.4f vq %.4f V %.4f flags %02h integ %.4f %.4f latency %0d",
        $realtime, axis, words[7], from_q15(words[0][15:0]), from_q15(words[1][15:0]), from_q15(
        words[2][15:0]), from_q15(words[3][15:0]), best.vdc_guarded, words[6][5:0],
        best.next.integ_d, best.next.integ_q, latency[15:0]);
  end
  if (best.limited) sb_limited[axis]++;
  radius = sid_ref_pkg::prm_q15(sb_prm[axis][PRM_VLIMIT]);

  // limit flag, away from the circle's edge
  if (magnitude_of(
          $sqrt(best.norm_d * best.norm_d + best.norm_q * best.norm_q) - radius
      ) > 1.0e-3) begin
    check(words[6][0] == best.limited, $sformatf(
          "axis %0d job %0d: limit flag %0b, model %0b", axis, words[7], words[6][0], best.limited
          ));
  end

  // inverse Park keeps the magnitude
  out_alpha = from_q15(words[4][15:0]);
  out_beta = from_q15(words[4][31:16]);
  out_mag = $sqrt(out_alpha * out_alpha + out_beta * out_beta);
  cmd_mag = $sqrt(
      from_q15(
          words[2][15:0]
      ) * from_q15(
          words[2][15:0]
      ) + from_q15(
          words[3][15:0]
      ) * from_q15(
          words[3][15:0]
      )
  );
  check(magnitude_of(out_mag - cmd_mag) * 32768.0 <= 3.0, $sformatf(
        "axis %0d job %0d: |v_alpha_beta| %.5f, |vd vq| %.5f", axis, words[7], out_mag, cmd_mag));

  // latency of this job
  if (!hold) begin
    int last;
    last = int'(latency[15:0]);
    sb_latency_sum[axis] += last;
    sb_latency_count[axis]++;
    if (last > sb_latency_max[axis]) sb_latency_max[axis] = last;
    if (sb_check_latency[axis]) begin
      check(last <= LATENCY_TARGET && last > 0, $sformatf(
            "axis %0d job %0d: latency %0d cycles", axis, words[7], last));
    end
  end

  // compares in use now are those of the previous job, unless an override ended in
  // between and emptied the shadow (the job then carries init)
  if (sb_check_compares[axis] && sb_compare_valid[axis] && !words[6][2]) begin
    sb_compare_checks[axis]++;
    check(
        int'(compare01[15:0]) == sb_expected_compare[axis][0]
          && int'(compare01[31:16]) == sb_expected_compare[axis][1]
          && int'(compare2[15:0]) == sb_expected_compare[axis][2],
        $sformatf(
        "axis %0d job %0d: compares %0d %0d %0d, expected %0d %0d %0d",
        axis,
        words[7],
        compare01[15:0],
        compare01[31:16],
        compare2[15:0],
        sb_expected_compare[axis][0],
        sb_expected_compare[axis][1],
        sb_expected_compare[axis][2]
        ));
  end
  if (!hold) begin
    int compare[3];
    expected_compares(words[4][15:0], words[4][31:16], sb_period[axis], sb_dt_high[axis],
                      sb_dt_low[axis], sb_min_pulse[axis], compare);
    sb_expected_compare[axis] = compare;
    sb_compare_valid[axis] = 1'b1;
  end
  sb_last_status[axis] = words;
endtask

// the filter outputs of the job are the bank's last samples in synchronous mode. Park
// keeps the magnitude, so the reported currents must have the magnitude of the Clarke
// transform of the scaled samples, and V must be the scaled DC-link sample.
task automatic score_samples(input int axis, input logic [31:0] words[8],
                             input logic [31:0] samples[CH_PER_AXIS]);
  sid_ref_pkg::sid_ref_job_t job;
  sid_ref_pkg::sid_ref_result_t result;
  real expected;
  real reported;
  job = observed_job(axis, words, sb_ref[axis]);
  for (int c = 0; c < CH_PER_AXIS; c++) job.sample[c] = sid_sample_t'(samples[c]);
  result = ref_model.predict(job, sb_prm[axis]);
  sb_sample_checks[axis]++;
  expected = $sqrt(result.i_alpha * result.i_alpha + result.i_beta * result.i_beta);
  reported = $sqrt(
      from_q15(
          words[0][15:0]
      ) * from_q15(
          words[0][15:0]
      ) + from_q15(
          words[1][15:0]
      ) * from_q15(
          words[1][15:0]
      )
  );
  check(magnitude_of(expected - reported) * 32768.0 <= 2.0, $sformatf(
        "axis %0d job %0d: |id iq| %.5f, samples give %.5f (%0d %0d %0d)",
        axis,
        words[7],
        reported,
        expected,
        $signed(
            samples[0]
        ),
        $signed(
            samples[1]
        ),
        $signed(
            samples[2]
        )
        ));
  check(magnitude_of(result.vdc_guarded - sid_ref_pkg::wide_value(words[5])) < 1.0e-5, $sformatf(
        "axis %0d job %0d: V %.6f, sample gives %.6f",
        axis,
        words[7],
        sid_ref_pkg::wide_value(
            words[5]
        ),
        result.vdc_guarded
        ));
endtask

// poll the job counters of the monitored axes and score every job
task automatic job_monitor();
  while (!monitor_stop) begin
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      logic [31:0] count;
      logic [31:0] words[8];
      logic [31:0] latency;
      logic [31:0] compare01;
      logic [31:0] compare2;
      logic [31:0] again;
      logic [31:0] samples[CH_PER_AXIS];
      if (!monitor_mask[axis]) continue;
      bus_read_background(status_addr(axis, ST_DP_FIRST + 7), count);
      if (!sb_tracking[axis]) begin
        sb_jobs[axis] = count;
        sb_tracking[axis] = 1'b1;
        continue;
      end
      if (count == sb_jobs[axis]) continue;
      bus_read_background(status_addr(axis, ST_PWM_FIRST + 2), compare01);
      bus_read_background(status_addr(axis, ST_PWM_FIRST + 3), compare2);
      for (int word = 0; word < 7; word++)
      bus_read_background(status_addr(axis, ST_DP_FIRST + word), words[word]);
      for (int c = 0; c < CH_PER_AXIS; c++)
      bus_read_background(status_addr(axis, ST_SDM_FIRST + 4 + c), samples[c]);
      bus_read_background(status_addr(axis, ST_SCHED_FIRST + 3), latency);
      bus_read_background(status_addr(axis, ST_DP_FIRST + 7), again);
      words[7] = count;
      if (again != count) begin
        // a job finished while the words were read; score from the next one
        sb_jobs_lost[axis] += int'(again - sb_jobs[axis]);
        sb_jobs[axis] = again;
        sb_compare_valid[axis] = 1'b0;
        continue;
      end
      if (count != sb_jobs[axis] + 1) begin
        sb_jobs_lost[axis] += int'(count - sb_jobs[axis]) - 1;
        sb_compare_valid[axis] = 1'b0;
      end
      sb_jobs[axis] = count;
      sb_jobs_seen[axis]++;
      check_latency_reading(axis, latency, latency);
      score_job(axis, words, latency, compare01, compare2);
      if (sb_check_samples[axis]) score_samples(axis, words, samples);
    end
    @(posedge clk);
  end
endtask

event monitor_go;

initial begin
  forever begin
    @(monitor_go);
    job_monitor();
  end
end

task automatic report_latency(input int axis_mask);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!axis_mask[axis]) continue;
    if (sb_latency_count[axis] > 0) begin
      note($sformatf(
           "axis %0d: %0d jobs scored (%0d compares, %0d sample sets checked), %0d missed by the monitor, latency mean %.1f max %0d cycles (target %0d)",
           axis,
           sb_jobs_seen[axis],
           sb_compare_checks[axis],
           sb_sample_checks[axis],
           sb_jobs_lost[axis],
           real'(sb_latency_sum[axis]) / real'(sb_latency_count[axis]),
           sb_latency_max[axis],
           LATENCY_TARGET
           ));
    end else begin
      note($sformatf("axis %0d: %0d jobs scored, no latency measured", axis, sb_jobs_seen[axis]));
    end
    check(sb_jobs_seen[axis] > 0, $sformatf("axis %0d: no job was scored", axis));
    check(sb_jobs_lost[axis] <= sb_jobs_seen[axis] / 4, $sformatf(
          "axis %0d: monitor lost %0d jobs", axis, sb_jobs_lost[axis]));
  end
endtask

// SCHED_LATENCY against the monitor's measurement in the setup cycle of its read; a
// compares_ready up to two cycles before the read may not be in the register yet.
// the measured last value is returned in the low half, the register's largest kept.
task automatic check_latency_reading(input int axis, input logic [31:0] value,
                                     output logic [31:0] measured);
  bit near;
  bit last_ok;
  bit largest_ok;
  near = u_loop_monitor.read_ready_near[axis];
  last_ok = int'(value[15:0]) == u_loop_monitor.read_last[axis]
      || (near && int'(value[15:0]) == u_loop_monitor.read_previous_last[axis]);
  largest_ok = int'(value[31:16]) == u_loop_monitor.read_largest[axis]
      || (near && int'(value[31:16]) == u_loop_monitor.read_previous_largest[axis]);
  check(u_loop_monitor.read_latency_seen[axis] && last_ok && largest_ok, $sformatf(
        "axis %0d: SCHED_LATENCY last %0d largest %0d, measured %0d %0d",
        axis,
        value[15:0],
        value[31:16],
        u_loop_monitor.read_last[axis],
        u_loop_monitor.read_largest[axis]
        ));
  measured = {value[31:16], 16'(u_loop_monitor.read_last[axis])};
endtask

// PM_COUNT TOTAL and DP, each equal to the monitor's count at its read
task automatic read_pm_counts(output logic [31:0] total, output logic [31:0] dp);
  bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * PM_COUNT_TOTAL), total);
  check(u_loop_monitor.read_total_seen && total == 32'(u_loop_monitor.read_total), $sformatf(
        "PM_COUNT TOTAL %0d, monitor counted %0d cycles", total, u_loop_monitor.read_total));
  bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * PM_COUNT_DP), dp);
  check(u_loop_monitor.read_en_dp_seen && dp == 32'(u_loop_monitor.read_en_dp), $sformatf(
        "PM_COUNT DP %0d, monitor counted %0d cycles with en_dp", dp, u_loop_monitor.read_en_dp));
endtask

// open a measured interval on the monitor, with the counters read at its start
task automatic measure_open(output logic [31:0] total, output logic [31:0] dp);
  u_loop_monitor.open_window(LATENCY_TARGET);
  read_pm_counts(total, dp);
endtask

// close the interval, let its last jobs finish, and print and check its figures:
// every sample of the interval answered by compares within the target, and the
// datapath enable duty within the target when asked; the counters' duty over the
// same reads must be the monitor's
task automatic measure_close(input int axis_mask, input bit check_duty,
                             input logic [31:0] total_before, input logic [31:0] dp_before,
                             input string label);
  logic [31:0] total_after;
  logic [31:0] dp_after;
  real duty;
  read_pm_counts(total_after, dp_after);
  u_loop_monitor.close_window();
  wait_cycles(400);
  duty = u_loop_monitor.window_duty();
  note($sformatf(
       "%s: datapath enable high in %.2f%% of %0d cycles (target %.0f%%), longest run %0d cycles, counters give %.2f%%",
       label,
       duty,
       u_loop_monitor.window_total,
       DUTY_TARGET,
       u_loop_monitor.window_longest_run,
       100.0 * real'(dp_after - dp_before) / real'(total_after - total_before)
       ));
  if (check_duty) begin
    check(duty <= DUTY_TARGET, $sformatf("%s: datapath enable duty %.2f%% (limit %.0f%%)", label,
                                          duty, DUTY_TARGET));
  end
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!axis_mask[axis]) continue;
    note($sformatf(
         "%s: axis %0d latency worst %0d mean %.1f cycles over %0d jobs (target %0d), %0d samples, %0d without compares",
         label,
         axis,
         u_loop_monitor.window_max[axis],
         u_loop_monitor.window_mean(axis),
         u_loop_monitor.window_jobs[axis],
         LATENCY_TARGET,
         u_loop_monitor.window_valids[axis],
         u_loop_monitor.window_unanswered[axis]
         ));
    check(u_loop_monitor.window_jobs[axis] > 0, $sformatf(
          "%s: axis %0d: no job measured", label, axis));
    check(u_loop_monitor.window_max[axis] <= LATENCY_TARGET, $sformatf(
          "%s: axis %0d: %0d jobs over %0d cycles, worst %0d",
          label,
          axis,
          u_loop_monitor.window_over[axis],
          LATENCY_TARGET,
          u_loop_monitor.window_max[axis]
          ));
    check(u_loop_monitor.window_unanswered[axis] == 0
            && u_loop_monitor.window_jobs[axis] == u_loop_monitor.window_valids[axis],
          $sformatf(
          "%s: axis %0d: %0d samples, %0d answered by compares",
          label,
          axis,
          u_loop_monitor.window_valids[axis],
          u_loop_monitor.window_jobs[axis]
          ));
  end
endtask

// no trip, no overrun, no skipped event once running
task automatic check_axis_health(input int axis, input logic [31:0] skipped_before);
  logic [31:0] data;
  bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("axis %0d: latched trip causes %05h", axis, data));
  bus_read(status_addr(axis, ST_SCHED_FIRST + 1), data);
  check(data == 0, $sformatf("axis %0d: overruns %08h", axis, data));
  bus_read(status_addr(axis, ST_SCHED_FIRST + 2), data);
  check(data[15:0] == skipped_before[15:0], $sformatf(
        "axis %0d: %0d events skipped while running", axis, data[15:0] - skipped_before[15:0]));
endtask

task automatic check_current(input int axis, input real id_target, input real iq_target,
                             input real tolerance, input string label);
  real d;
  real q;
  real reported_d;
  real reported_q;
  plant_currents(axis, d, q);
  d = d / CURRENT_BASE;
  q = q / CURRENT_BASE;
  reported_d = from_q15(sb_last_status[axis][0][15:0]);
  reported_q = from_q15(sb_last_status[axis][1][15:0]);
  note($sformatf(
       "axis %0d %s: plant id %.4f iq %.4f, reported id %.4f iq %.4f, target %.4f %.4f",
       axis,
       label,
       d,
       q,
       reported_d,
       reported_q,
       id_target,
       iq_target
       ));
  check(magnitude_of(q - iq_target) <= tolerance && magnitude_of(d - id_target) <= tolerance,
        $sformatf(
        "axis %0d %s: plant current %.4f %.4f off target %.4f %.4f",
        axis,
        label,
        d,
        q,
        id_target,
        iq_target
        ));
  check(magnitude_of(reported_q - iq_target) <= tolerance && magnitude_of(reported_d - id_target
        ) <= tolerance, $sformatf(
        "axis %0d %s: reported current %.4f %.4f off target %.4f %.4f",
        axis,
        label,
        reported_d,
        reported_q,
        id_target,
        iq_target
        ));
endtask

// bring up the axes of a mask with one setup each and wait for their gates
task automatic bring_up(input int axis_mask, input axis_setup_t setups[NUM_AXES],
                        input bit score = 1'b1);
  loop_prologue(score ? axis_mask : 0);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) setup_axis(axis, setups[axis]);
  end
  wait_cycles(300);
  position_rotors(2000.0, 4000);
  start_axes(axis_mask);
  ->monitor_go;
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) wait_running(axis, 30000);
  end
endtask

task automatic wait_jobs(input int axis, input int jobs, input int limit = 200000);
  int start;
  int waited;
  start  = sb_jobs_seen[axis] + sb_jobs_lost[axis];
  waited = 0;
  while (sb_jobs_seen[axis] + sb_jobs_lost[axis] < start + jobs) begin
    wait_cycles(50);
    waited += 50;
    if (waited > limit) begin
      check(1'b0, $sformatf("axis %0d: %0d jobs not done in %0d cycles", axis, jobs, limit));
      break;
    end
  end
endtask

task automatic stop_monitor();
  monitor_stop = 1'b1;
  wait_cycles(200);
endtask

// PI current step on axis 0, closed loop through the plant
task automatic test_pi_step();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] skipped;
  foreach (setups[i]) setups[i] = default_setup();
  bring_up(4'b0001, setups);
  wait_jobs(0, 4);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);
  check_current(0, 0.0, 0.0, 0.02, "before the step");
  set_reference(0, 0.0, 0.25);
  wait_jobs(0, PI_SETTLE_SAMPLES);
  check_current(0, 0.0, 0.25, PI_SETTLE_BAND, "after the settling samples");
  set_reference(0, 0.1, -0.2);
  wait_jobs(0, PI_SETTLE_SAMPLES);
  check_current(0, 0.1, -0.2, PI_SETTLE_BAND, "after the second step");
  stop_monitor();
  check_axis_health(0, skipped);
  report_latency(4'b0001);
endtask

// one axis running while the others keep their reset configuration
task automatic test_idle_axes_latency();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] total_before;
  logic [31:0] total_after;
  logic [31:0] cordic_before;
  logic [31:0] cordic_after;
  foreach (setups[i]) setups[i] = default_setup();
  latency_checked = 1'b1;
  bring_up(4'b0001, setups);
  bus_read(REG_PM_COUNT_BASE + 4 * PM_COUNT_TOTAL, total_before);
  bus_read(REG_PM_COUNT_BASE + 4 * PM_COUNT_CORDIC, cordic_before);
  set_reference(0, 0.0, 0.1);
  wait_jobs(0, 10);
  bus_read(REG_PM_COUNT_BASE + 4 * PM_COUNT_TOTAL, total_after);
  bus_read(REG_PM_COUNT_BASE + 4 * PM_COUNT_CORDIC, cordic_after);
  note($sformatf(
       "CORDIC clock enabled in %.1f%% of cycles",
       100.0 * real'(cordic_after - cordic_before) / real'(total_after - total_before)
       ));
  stop_monitor();
  report_latency(4'b0001);
endtask

// four axes with carriers a quarter period apart
task automatic test_four_axis();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] skipped[NUM_AXES];
  logic [31:0] total_before;
  logic [31:0] dp_before;
  foreach (setups[i]) begin
    setups[i] = default_setup();
    setups[i].phase = 500 * i;
  end
  latency_checked = 1'b1;
  bring_up(4'b1111, setups);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_read(status_addr(axis, ST_SCHED_FIRST + 2), skipped[axis]);
  end
  wait_jobs(3, 3);
  for (int axis = 0; axis < NUM_AXES; axis++) set_reference(axis, 0.0, 0.05 * real'(axis + 1));
  measure_open(total_before, dp_before);
  wait_jobs(3, 35);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    check_current(axis, 0.0, 0.05 * real'(axis + 1), 0.0125, "staggered");
  end

  // the duty target is stated for deadbeat; four PI axes must meet it too
  measure_close(4'b1111, 1'b1, total_before, dp_before, "four PI axes");
  stop_monitor();
  for (int axis = 0; axis < NUM_AXES; axis++) check_axis_health(axis, skipped[axis]);
  report_latency(4'b1111);
endtask

// references refreshed at both vertices, and by the loop timer off the carrier
task automatic test_refresh(input bit asynchronous);
  axis_setup_t setups[NUM_AXES];
  logic [31:0] skipped;
  logic [31:0] jobs_before;
  logic [31:0] jobs_after;
  longint start;
  foreach (setups[i]) setups[i] = default_setup();
  if (asynchronous) begin
    setups[0].async_enable = 1'b1;
    setups[0].timer = 700;
    setups[0].load_mode = LOAD_IMMEDIATE;
  end else begin
    setups[0].sample_mode = SMP_BOTH;
    setups[0].load_mode   = LOAD_BOTH;
  end
  // twice as many samples per second: halve the gains per sample
  setups[0].ki = setups[0].ki / (asynchronous ? 2.857 : 2.0);
  setups[0].kb = setups[0].kb / (asynchronous ? 2.857 : 2.0);
  bring_up(4'b0001, setups);
  wait_jobs(0, 4);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);
  bus_read(status_addr(0, ST_SCHED_FIRST + 0), jobs_before);
  start = cycle;
  set_reference(0, 0.0, 0.2);
  wait_jobs(0, asynchronous ? 90 : 70);
  bus_read(status_addr(0, ST_SCHED_FIRST + 0), jobs_after);
  note($sformatf("%0d jobs in %0d cycles", jobs_after - jobs_before, cycle - start));
  if (asynchronous) begin
    check(magnitude_of(real'(cycle - start) / real'(jobs_after - jobs_before) - 700.0) < 20.0,
          "jobs do not follow the loop timer");
  end else begin
    check(magnitude_of(real'(cycle - start) / real'(jobs_after - jobs_before) - 1000.0) < 30.0,
          "jobs do not follow both vertices");
  end
  check_current(0, 0.0, 0.2, 0.0125, "after the step");
  stop_monitor();
  check_axis_health(0, skipped);
  report_latency(4'b0001);
endtask

// the voltage circle limits the command, with the plant held at zero current
task automatic test_vlimit_sat();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] skipped;
  foreach (setups[i]) setups[i] = default_setup();
  setups[0].vlimit = 0.3;
  plant_freeze(0, 1'b1);
  bring_up(4'b0001, setups);
  wait_jobs(0, 3);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);
  set_reference(0, 0.1, 0.4);
  wait_jobs(0, 30);
  check(sb_limited[0] >= 25, $sformatf("only %0d jobs limited", sb_limited[0]));
  begin
    real md;
    real mq;
    md = from_q15(sb_last_status[0][2][15:0]);
    mq = from_q15(sb_last_status[0][3][15:0]);
    check(magnitude_of($sqrt(md * md + mq * mq) - 0.3) < 3.0 / 32768.0, $sformatf(
          "limited command magnitude %.5f, circle 0.3", $sqrt(md * md + mq * mq)));
    check(sb_last_status[0][6][0] == 1'b1, "limit flag clear on a limited job");
  end

  // back inside the circle the integrators have not wound up
  set_reference(0, 0.0, 0.05);
  wait_jobs(0, 3);
  check(sb_last_status[0][6][0] == 1'b0, "still limited after the reference fell");
  stop_monitor();
  plant_freeze(0, 1'b0);
  check_axis_health(0, skipped);
  report_latency(4'b0001);
endtask

// new gains committed while running are used from one job on
task automatic test_gain_commit();
  axis_setup_t setups[NUM_AXES];
  axis_setup_t changed;
  logic [31:0] apply_before;
  logic [31:0] apply_after;
  logic [31:0] irq_status;
  logic [31:0] skipped;
  logic [31:0] jobs_at_apply;
  foreach (setups[i]) setups[i] = default_setup();
  bring_up(4'b0001, setups);
  set_reference(0, 0.0, 0.15);
  wait_jobs(0, 10);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);
  bus_read(status_addr(0, ST_SCHED_FIRST + 4), apply_before);
  bus_write(axis_addr(0, AX_IRQ_STATUS), 32'((1 << AX_IRQ_W) - 1));

  changed = setups[0];
  changed.kp = 0.8;
  changed.ki = 0.006;
  sb_prm_next[0] = sb_prm[0];
  sb_prm_next[0][PRM_KP_D] = coef_word(changed.kp);
  sb_prm_next[0][PRM_KP_Q] = coef_word(changed.kp);
  sb_prm_next[0][PRM_KI_D] = coef_word(changed.ki);
  sb_prm_next[0][PRM_KI_Q] = coef_word(changed.ki);
  bus_write(shadow_addr(0, PRM_KP_D), coef_word(changed.kp));
  bus_write(shadow_addr(0, PRM_KP_Q), coef_word(changed.kp));
  bus_write(shadow_addr(0, PRM_KI_D), coef_word(changed.ki));
  bus_write(shadow_addr(0, PRM_KI_Q), coef_word(changed.ki));
  sb_gains_pending[0] = 1'b1;
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  bus_read(status_addr(0, ST_DP_FIRST + 7), jobs_at_apply);
  wait_jobs(0, 5);
  check(!sb_gains_pending[0], "the committed gains were never seen in a job");
  check(sb_gains_switch_job[0] == int'(jobs_at_apply) + 1, $sformatf(
        "new gains first used by job %0d, the job after the apply is %0d",
        sb_gains_switch_job[0],
        jobs_at_apply + 1
        ));
  bus_read(status_addr(0, ST_SCHED_FIRST + 4), apply_after);
  check(apply_after[15:0] == apply_before[15:0] + 1, $sformatf(
        "applies with a job went from %0d to %0d", apply_before[15:0], apply_after[15:0]));
  bus_read(axis_addr(0, AX_IRQ_STATUS), irq_status);
  check(irq_status[AX_IRQ_APPLIED], "APPLIED not raised by the commit");
  set_reference(0, 0.0, 0.25);
  wait_jobs(0, 40);
  check_current(0, 0.0, 0.25, 0.0125, "with the new gains");
  stop_monitor();
  check_axis_health(0, skipped);
  report_latency(4'b0001);
endtask

// 0% and 100% duty and pulses near the minimum, open loop through a proportional gain
task automatic test_duty_limits();
  axis_setup_t setups[NUM_AXES];
  real targets[$];
  logic [31:0] skipped;
  foreach (setups[i]) setups[i] = default_setup();
  setups[0].ki = 0.0;
  setups[0].kb = 0.0;
  setups[0].kp = 1.0;
  setups[0].vlimit = 0.95;
  setups[0].dt_high = 20;
  setups[0].dt_low = 10;
  setups[0].min_pulse = 40;

  // the DC-link guard makes V exactly Vmin, so the commands do not carry its noise
  setups[0].vdc_min = 0.9;
  plant_set_supply(0, 40.0);
  plant_freeze(0, 1'b1);
  bring_up(4'b0001, setups);
  wait_jobs(0, 2);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);

  // magnitudes from deep overmodulation down to pulses around the minimum
  targets = '{0.95, 0.7, 0.66, 0.64, 0.63, 0.62, 0.6, 0.3, 0.0};
  foreach (targets[i]) begin
    int compare[3];
    set_reference(0, 0.0, targets[i] * 0.9);
    wait_jobs(0, 3);
    compare = sb_expected_compare[0];
    u_driver.clear_counts();
    wait_cycles(8 * setups[0].period);
    for (int leg = 0; leg < 3; leg++) begin
      int high_on;
      int low_on;
      int expect_high;
      int expect_low;
      high_on = u_driver.on_cycles[2*leg];
      low_on  = u_driver.on_cycles[2*leg+1];
      if (compare[leg] == 0) begin
        expect_high = 0;
        expect_low  = 8 * setups[0].period;
      end else if (compare[leg] >= setups[0].period) begin
        expect_high = 8 * setups[0].period;
        expect_low  = 0;
      end else begin
        expect_high = 4 * (2 * compare[leg] - setups[0].dt_high);
        expect_low  = 4 * (2 * (setups[0].period - compare[leg]) - setups[0].dt_low);
      end
      check(magnitude_of(high_on - expect_high) <= 4 && magnitude_of(low_on - expect_low) <= 4,
            $sformatf(
            "target %.3f leg %0d compare %0d: on cycles %0d %0d, expected %0d %0d",
            targets[i],
            leg,
            compare[leg],
            high_on,
            low_on,
            expect_high,
            expect_low
            ));
      if (u_driver.min_on[2*leg] != 32'h7fff_ffff) begin
        check(u_driver.min_on[2*leg] >= setups[0].min_pulse, $sformatf(
              "leg %0d high-side pulse of %0d cycles", leg, u_driver.min_on[2*leg]));
      end
      if (u_driver.min_on[2*leg+1] != 32'h7fff_ffff) begin
        check(u_driver.min_on[2*leg+1] >= setups[0].min_pulse, $sformatf(
              "leg %0d low-side pulse of %0d cycles", leg, u_driver.min_on[2*leg+1]));
      end
    end
  end
  stop_monitor();
  plant_freeze(0, 1'b0);
  check_axis_health(0, skipped);
endtask

// OSR and then carrier period changed while the loop runs
task automatic test_osr_period_change();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  foreach (setups[i]) setups[i] = default_setup();
  setups[0].missed_limit = 12;
  bring_up(4'b0001, setups);
  set_reference(0, 0.0, 0.2);
  wait_jobs(0, 20);
  check_current(0, 0.0, 0.2, 0.0125, "before the changes");

  // OSR 50 to 25 with the event delay at the new group delay; the channel gains
  // follow through a commit, so the samples are not checked until it is applied
  sb_check_compares[0] = 1'b0;
  sb_check_samples[0]  = 1'b0;
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 0), 32'd25 | (32'd3 << 16) | (32'd16 << 24));
  bus_write(cfg_addr(0, CFG_PWM_FIRST + 1), 32'd750);
  for (int channel = 0; channel < 3; channel++) begin
    bus_write(shadow_addr(0, PRM_GAIN0 + channel), coef_word(
              CURRENT_FULL_SCALE / CURRENT_BASE / 7812.5));
  end
  bus_write(shadow_addr(0, PRM_GAIN0 + 3), coef_word(VDC_FULL_SCALE / VOLTAGE_BASE / 7812.5));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  read_active_set(0, sb_prm[0]);
  wait_running(0, 40000);
  wait_jobs(0, 2);
  sb_check_samples[0] = 1'b1;
  wait_jobs(0, 18);
  check_current(0, 0.0, 0.2, 0.0125, "after the OSR change");
  bus_read(status_addr(0, ST_SDM_FIRST + 1), data);
  check(data[8:0] == 25, $sformatf("OSR in use %0d", data[8:0]));

  // carrier period 1000 to 1250, 160 kHz, still locked at OSR 25
  bus_write(shadow_addr(0, PRM_PERIOD), 32'd1250);
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  read_active_set(0, sb_prm[0]);
  sb_period[0] = 1250;
  wait_running(0, 40000);
  wait_jobs(0, 6);
  sb_compare_valid[0]  = 1'b0;
  sb_check_compares[0] = 1'b1;
  wait_jobs(0, 34);
  bus_read(status_addr(0, ST_PWM_FIRST + 1), data);
  check(data[15:0] == 1250, $sformatf("carrier period in use %0d", data[15:0]));
  check_current(0, 0.0, 0.2, 0.0125, "after the period change");
  stop_monitor();
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched trip causes %05h after the changes", data));
  report_latency(4'b0001);
endtask

// cycles until every gate of axis 0 is in the safe state, at most a limit
task automatic wait_safe(input logic safe, input int limit, output int cycles);
  cycles = 0;
  while (cycles <= limit) begin
    if (safe ? (gate[0] == 1'b0 && gate[2] == 1'b0 && gate[4] == 1'b0) : gate[5:0] == 6'b0) begin
      break;
    end
    @(posedge clk);
    cycles++;
  end
endtask

// the gates of axis 0 hold the safe state for a number of cycles
task automatic check_stays_safe(input logic safe, input int cycles, input string label);
  int unsafe;
  unsafe = 0;
  repeat (cycles) begin
    if (safe ? (gate[0] || gate[2] || gate[4]) : gate[5:0] != 6'b0) unsafe++;
    @(posedge clk);
  end
  check(unsafe == 0, $sformatf("gates left the safe state in %0d cycles %s", unsafe, label));
endtask

// a driver fault trips the axis; re-arm holds while it lasts and releases after
task automatic test_driver_fault_trip();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  logic [31:0] total_before;
  logic [31:0] dp_before;
  logic [31:0] applies;
  int cycles;
  foreach (setups[i]) setups[i] = default_setup();
  bring_up(4'b0001, setups);
  set_reference(0, 0.0, 0.2);
  wait_jobs(0, 10);

  // all-off from the pin while the datapath is gated, with a commit pending
  do begin
    bus_read(REG_GLB_STATUS, data);
  end while (data[4]);
  sb_prm_next[0] = sb_prm[0];
  sb_prm_next[0][PRM_KP_D] = coef_word(1.1);
  sb_prm_next[0][PRM_KP_Q] = coef_word(1.1);
  bus_write(shadow_addr(0, PRM_KP_D), sb_prm_next[0][PRM_KP_D]);
  bus_write(shadow_addr(0, PRM_KP_Q), sb_prm_next[0][PRM_KP_Q]);
  bus_read(status_addr(0, ST_SCHED_FIRST + 4), applies);
  sb_gains_pending[0] = 1'b1;
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  u_driver.set_fault(1, 1'b1);
  wait_safe(1'b0, 20, cycles);
  note($sformatf("driver fault to all-off in %0d cycles", cycles));
  check(cycles <= 10, $sformatf("all-off reached %0d cycles after the driver fault", cycles));
  check_stays_safe(1'b0, 100, "after the driver fault");
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data[CAUSE_DRV_FAULT0+1], $sformatf("latched causes %05h without the driver fault", data));
  bus_read(axis_addr(0, AX_IRQ_STATUS), data);
  check(data[AX_IRQ_TRIP], "TRIP interrupt not raised");

  // the commit applies without a job while the axis is tripped; its jobs all preload
  wait_commit_bus(0);
  read_active_set(0, sb_prm[0]);
  sb_gains_pending[0] = 1'b0;
  bus_read(status_addr(0, ST_SCHED_FIRST + 4), data);
  check(data[31:16] == applies[31:16] + 1, $sformatf(
        "applies without a job went from %0d to %0d", applies[31:16], data[31:16]));

  // jobs go on with hold and the gates stay off
  wait_jobs(0, 3);
  check(sb_last_status[0][6][3] == 1'b1, "job without hold while tripped");
  check(gate[5:0] == 6'b0, "gates on while tripped");

  // re-arm while the pin is low does not release
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(10);
  bus_read(status_addr(0, ST_PROT_FIRST + 2), data);
  check(data[0], "re-arm released a trip whose cause is still present");

  // pin released, re-arm: the loop restarts from rest and settles like a step from rest
  stop_monitor();
  u_driver.set_fault(1, 1'b0);
  wait_cycles(10);
  bus_read(status_addr(0, ST_DP_FIRST + 7), data);
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  settle_after_release(0.0, 0.2, sid_ref_pkg::coef_value(sb_prm[0][PRM_KP_Q]), setups[0].vlimit,
                       data, "after the re-arm");

  // low-side short: high sides off at once, low sides on after their dead time
  bus_write(axis_addr(0, AX_CTRL),
            (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB) | (32'h1 << AX_CTRL_SAFE));
  u_driver.set_fault(2, 1'b1);
  wait_safe(1'b1, 20, cycles);
  note($sformatf("driver fault to high sides off in %0d cycles", cycles));
  check(cycles <= 10, $sformatf("high sides off %0d cycles after the driver fault", cycles));
  check_stays_safe(1'b1, setups[0].dt_low + 4, "under the low-side short");
  check(gate[5:0] == 6'b101010, $sformatf("gates %b under the low-side short", gate[5:0]));
  u_driver.set_fault(2, 1'b0);
  wait_cycles(10);
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_running(0, 20000);
  measure_open(total_before, dp_before);
  wait_cycles(10 * 2 * setups[0].period);
  measure_close(4'b0001, 1'b0, total_before, dp_before, "after the second re-arm");
endtask

// an illegal A and B transition trips the axis through the encoder cause
task automatic test_encoder_fault_trip();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  longint position;
  int sector;
  foreach (setups[i]) setups[i] = default_setup();
  bring_up(4'b0001, setups);
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0),
            32'h0000_00ff | (32'h7 << CAUSE_DRV_FAULT0) | (32'h1 << CAUSE_CLK_MISSING)
            | (32'h1 << CAUSE_ENCODER) | (32'h1 << CAUSE_GATE_CONFLICT));
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 4), 32'h1 << 26);
  set_reference(0, 0.0, 0.1);
  wait_jobs(0, 5);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h before the fault", data));

  // position and Hall sector against the encoder model
  bus_read(status_addr(0, ST_ENC_FIRST + 0), data);
  enc_position(0, position);
  check(longint'(data[23:0]) == position, $sformatf(
        "position %0d, encoder at %0d", data[23:0], position));
  bus_read(status_addr(0, ST_ENC_FIRST + 4), data);
  enc_sector(0, sector);
  check(int'(data[14:12]) == sector, $sformatf(
        "Hall sector %0d, encoder in %0d", data[14:12], sector));

  // a glitch shorter than the filter is ignored
  g_axis[0].u_enc.glitch(0, 2);
  wait_cycles(20);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("a filtered glitch tripped the axis (%05h)", data));

  // A and B change together
  g_axis[0].u_enc.jump(2);
  wait_cycles(30);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data[CAUSE_ENCODER], $sformatf("latched causes %05h without the encoder fault", data));
  check(gate[5:0] == 6'b0, "gates on after the encoder fault");
  bus_read(status_addr(0, ST_ENC_FIRST + 5), data);
  check(data[15:0] == 1, $sformatf("%0d illegal transitions counted", data[15:0]));

  // clearing the check enable clears the flag, and a re-arm releases
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 4), 32'h0);
  wait_cycles(10);
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_running(0, 20000);
  wait_jobs(0, 5);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h after the re-arm", data));

  // an invalid Hall code with the Hall check on
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 4), 32'h1 << 27);
  g_axis[0].u_enc.hall_force(3'b111, 40);
  wait_cycles(10);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data[CAUSE_ENCODER], $sformatf("latched causes %05h after an invalid Hall code", data));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(10);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h after the Hall code returned", data));
  stop_monitor();
endtask

task automatic restart_monitor();
  for (int axis = 0; axis < NUM_AXES; axis++) sb_tracking[axis] = 1'b0;
  monitor_stop = 1'b0;
  ->monitor_go;
endtask

// gates are all off and every dead-time rule held through a reset
task automatic check_gates_off(input string label);
  check(gate[5:0] == 6'b0, $sformatf("gates %b %s", gate[5:0], label));
  check(u_driver.violations(0) == 0, $sformatf("gate driver violations %s", label));
endtask

// core reset while the loop runs, then the documented way back
task automatic test_reset_core_running();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  foreach (setups[i]) setups[i] = default_setup();
  bring_up(4'b0001, setups);
  set_reference(0, 0.0, 0.2);
  wait_jobs(0, 10);
  stop_monitor();

  // reset in the middle of a carrier period, the rotor returned to the encoder zero
  wait_cycles($urandom_range(0, 1999));
  rst_n <= 1'b0;
  wait_cycles(2);
  check_gates_off("in core reset");
  plant_set_angle(0, 0.0);
  wait_cycles(20);
  check_gates_off("in core reset");
  rst_n <= 1'b1;
  wait_cycles(300);
  check_gates_off("after core reset");

  // enable cleared, reset cause latched, host registers kept
  bus_read(axis_addr(0, AX_CTRL), data);
  check(data == 32'h0000_00f0, $sformatf("AX_CTRL %08h after core reset", data));
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == (32'h1 << CAUSE_RESET), $sformatf("latched causes %05h after core reset", data));
  bus_read(active_addr(0, PRM_PERIOD), data);
  check(data == 1000, "active set lost in core reset");

  // enable, commit, re-arm, from a zero reference so the preload starts at zero error
  ref_model.clear_axis(0);
  set_reference(0, 0.0, 0.0);
  position_rotors(2000.0, 4000);
  bus_write(axis_addr(0, AX_CTRL), (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  wait_cycles(2000);
  check_gates_off("before the re-arm");
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  restart_monitor();
  wait_running(0, 30000);
  wait_jobs(0, 2);
  set_reference(0, 0.0, 0.2);
  wait_jobs(0, 35);
  check_current(0, 0.0, 0.2, 0.0125, "after the core reset");
  stop_monitor();
  check(u_driver.violations(0) == 0, "gate driver violations");
  report_latency(4'b0001);
endtask

// host reset while the loop runs: the axis stops through its disable
task automatic test_reset_host_running();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  foreach (setups[i]) setups[i] = default_setup();
  bring_up(4'b0001, setups);
  set_reference(0, 0.0, 0.2);
  wait_jobs(0, 10);
  stop_monitor();

  wait_cycles($urandom_range(0, 1999));
  presetn <= 1'b0;
  wait_cycles(4);
  check_gates_off("in host reset");
  presetn <= 1'b1;
  wait_cycles(100);
  check_gates_off("after host reset");
  bus_read(axis_addr(0, AX_CTRL), data);
  check(data == 0, $sformatf("AX_CTRL %08h after host reset", data));
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h after host reset", data));

  // the configuration is gone with the host registers; the datapath state is kept
  plant_set_angle(0, 0.0);
  setup_axis(0, setups[0], 1'b0);
  wait_cycles(300);
  position_rotors(2000.0, 4000);
  start_axes(4'b0001);
  restart_monitor();
  wait_running(0, 30000);
  wait_jobs(0, 2);
  set_reference(0, 0.0, 0.2);
  wait_jobs(0, 35);

  // the init job preloads from the voltage applied before the reset, which the
  // integrator then unwinds at its own rate; the model checks every job exactly
  check_current(0, 0.0, 0.2, 0.07, "after the host reset");
  stop_monitor();
  check(u_driver.violations(0) == 0, "gate driver violations");
  report_latency(4'b0001);
endtask

// a phase current over the comparator threshold trips the axis
task automatic test_overcurrent_trip();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  longint start;
  int cycles;
  foreach (setups[i]) setups[i] = default_setup();
  bring_up(4'b0001, setups);
  wait_jobs(0, 3);

  // phase a at 0.75 of full scale against a threshold of 0.6, held by the frozen plant
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 4), {16'(-1229), 16'(1229)});
  plant_freeze(0, 1'b1);
  plant_set_angle(0, 0.0);
  plant_set_currents(0, 0.75 * CURRENT_FULL_SCALE, 0.0);
  start = cycle;
  do begin
    bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  end while (!data[CAUSE_CMP_HIGH0] && cycle - start < 5000);
  note($sformatf(
       "CMP_HIGH0 latched %0d cycles after the current step, comparator filter included",
       cycle - start
       ));
  check(data[CAUSE_CMP_HIGH0], $sformatf("latched causes %05h without CMP_HIGH0", data));
  check(!data[CAUSE_CMP_HIGH0+1] && !data[CAUSE_CMP_HIGH0+2], $sformatf(
        "latched causes %05h on phases below the threshold", data));
  cycles = 0;
  repeat (200) begin
    if (gate[5:0] != 6'b0) cycles++;
    @(posedge clk);
  end
  check(cycles == 0, $sformatf("gates on in %0d cycles after the trip", cycles));

  // re-arm is refused while the current is high, accepted once it is back
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(10);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data[CAUSE_CMP_HIGH0], "re-arm cleared a present overcurrent");
  plant_settle();
  g_axis[0].u_plant.i_d = 0.0;
  wait_cycles(2000);
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(10);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h after the current fell", data));
  plant_freeze(0, 1'b0);
  wait_running(0, 20000);
  stop_monitor();
endtask

// park stops every domain but encoder tracking and registers, and the loop resumes
task automatic test_park_resume();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  logic [31:0] counts_before[PM_COUNT_WORDS];
  logic [31:0] counts_after[PM_COUNT_WORDS];
  logic [31:0] position;
  longint encoder;
  foreach (setups[i]) setups[i] = default_setup();
  bring_up(4'b0001, setups);
  set_reference(0, 0.0, 0.1);
  wait_jobs(0, 10);
  stop_monitor();
  sb_check_compares[0] = 1'b0;
  bus_write(REG_GLB_IRQ_ENABLE, 32'h1 << GLB_IRQ_PARKED);
  bus_write(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK);
  wait_cycles(400);
  bus_read(REG_GLB_STATUS, data);
  check(data[0] && data[3:2] == 2, $sformatf("GLB_STATUS %08h after a park request", data));
  check(data[10:4] == 0 && data[16:12] == 0, $sformatf(
        "domains enabled while parked: GLB_STATUS %08h", data));
  check(gate[5:0] == 6'b0, "gates on while parked");
  check(irq[NUM_AXES] === 1'b1, "PARKED interrupt line low");
  bus_read(REG_GLB_IRQ_STATUS, data);
  check(data[GLB_IRQ_PARKED], "PARKED not raised");

  // only the total counter moves; the encoder keeps tracking
  for (int i = 0; i < PM_COUNT_WORDS; i++)
    bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * i), counts_before[i]);
  plant_set_speed(0, 500.0);
  wait_cycles(4000);
  plant_set_speed(0, 0.0);
  for (int i = 0; i < PM_COUNT_WORDS; i++)
    bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * i), counts_after[i]);
  check(counts_after[PM_COUNT_TOTAL] - counts_before[PM_COUNT_TOTAL] > 4000,
        "total counter stopped in park");
  for (int i = 1; i < PM_COUNT_WORDS; i++) begin
    check(counts_after[i] == counts_before[i], $sformatf(
          "PM_COUNT[%0d] moved by %0d while parked", i, counts_after[i] - counts_before[i]));
  end
  wait_cycles(50);
  bus_read(status_addr(0, ST_ENC_FIRST + 0), position);
  enc_position(0, encoder);
  check(longint'(position[23:0]) == encoder, $sformatf(
        "position %0d while parked, encoder at %0d", position[23:0], encoder));

  // leave park; the gates come back with fresh compares
  bus_write(REG_GLB_IRQ_STATUS, 32'h1 << GLB_IRQ_PARKED);
  bus_write(REG_GLB_CTRL, 32'h0);
  restart_monitor();
  wait_running(0, 30000);
  wait_jobs(0, 10);
  bus_read(REG_GLB_STATUS, data);
  check(data[3:2] == 0, $sformatf("GLB_STATUS %08h after leaving park", data));
  stop_monitor();
  report_latency(4'b0001);
endtask
