// salient plant of the sensorless tests in per unit: Ld 0.3, Lq 0.45, flux 0.9
localparam real SLT_LD = 0.3;
localparam real SLT_LQ = 0.45;
localparam real SLT_PSI = 0.9;
localparam int SLT_POLES = 4;

// EMF levels of the tests, per unit: the handover speed, the 2 degree level, the deadbeat and
// PI steps, the top of the tracking range, the catch and the slot's floor
localparam real SLT_EMF_HANDOVER = 0.1;
localparam real SLT_EMF_TRACK = 0.2;
localparam real SLT_EMF_STEP = 0.3;
localparam real SLT_EMF_TOP = 0.45;
localparam real SLT_EMF_CATCH = 0.5;
localparam real SLT_EMF_FLOOR = 0.03;

// targets
localparam real SLT_TRACK_TARGET = 2.0;
localparam real SLT_HANDOVER_TARGET = 5.0;
localparam real SLT_MISMATCH_TARGET = 5.0;
localparam real SLT_SPEED_TARGET = 0.01;
localparam int SLT_CATCH_SAMPLES = 200;
localparam real SLT_CATCH_CURRENT = 0.1;
localparam real SLT_PEAK_SHARE = 1.2;

// sample interval of the setup in cycles, two carrier periods of 1000
localparam int SLT_INTERVAL = 2000;
localparam real SLT_TURN_DEGREES = 360.0;

// mechanics of the start tests: the rotor follows the forced angle within a few dozen samples,
// and the friction damps its swing about that angle
localparam real SLT_INERTIA = 1.0e-8;
localparam real SLT_FRICTION = 3.0e-5;
localparam real SLT_LOAD = 0.01;

// start current along the forced d axis, and the largest running current
localparam real SLT_START_CURRENT = 0.4;
localparam real SLT_RUN_CURRENT = 0.35;

// sample events of each axis, and the sample and carrier-point record at its last enable
int slt_samples[NUM_AXES];
int slt_enabled_sample[NUM_AXES];
int slt_enabled_vertex[NUM_AXES];

// electrical speed in per unit (radians per time base) for an EMF, and its encodings
function automatic real slt_speed_of_emf(input real emf);
  return emf / SLT_PSI;
endfunction

function automatic real slt_turns(input real speed_pu);
  return speed_pu / (TWO_PI * TIME_BASE);
endfunction

function automatic real slt_speed_pu(input logic [31:0] raw);
  return sl_speed_of(raw) * TWO_PI * TIME_BASE;
endfunction

function automatic real slt_mech_turns(input real speed_pu);
  return slt_turns(speed_pu) / real'(SLT_POLES);
endfunction

// plant access by axis
task automatic slt_plant(input int axis, input bit fixed, input real mech_speed,
                        input real load_torque);
  plant_settle();
  case (axis)
    0: begin
      g_axis[0].u_plant.flux = SLT_PSI * VOLTAGE_BASE * TIME_BASE;
      g_axis[0].u_plant.fixed_speed = fixed;
      g_axis[0].u_plant.speed = mech_speed;
      g_axis[0].u_plant.inertia = SLT_INERTIA;
      g_axis[0].u_plant.friction = SLT_FRICTION;
      g_axis[0].u_plant.load_torque = load_torque;
    end
    1: begin
      g_axis[1].u_plant.flux = SLT_PSI * VOLTAGE_BASE * TIME_BASE;
      g_axis[1].u_plant.fixed_speed = fixed;
      g_axis[1].u_plant.speed = mech_speed;
      g_axis[1].u_plant.inertia = SLT_INERTIA;
      g_axis[1].u_plant.friction = SLT_FRICTION;
      g_axis[1].u_plant.load_torque = load_torque;
    end
    2: begin
      g_axis[2].u_plant.flux = SLT_PSI * VOLTAGE_BASE * TIME_BASE;
      g_axis[2].u_plant.fixed_speed = fixed;
      g_axis[2].u_plant.speed = mech_speed;
      g_axis[2].u_plant.inertia = SLT_INERTIA;
      g_axis[2].u_plant.friction = SLT_FRICTION;
      g_axis[2].u_plant.load_torque = load_torque;
    end
    default: begin
      g_axis[3].u_plant.flux = SLT_PSI * VOLTAGE_BASE * TIME_BASE;
      g_axis[3].u_plant.fixed_speed = fixed;
      g_axis[3].u_plant.speed = mech_speed;
      g_axis[3].u_plant.inertia = SLT_INERTIA;
      g_axis[3].u_plant.friction = SLT_FRICTION;
      g_axis[3].u_plant.load_torque = load_torque;
    end
  endcase
  plant_machine(axis, SLT_LD * VOLTAGE_BASE * TIME_BASE / CURRENT_BASE,
                SLT_LQ * VOLTAGE_BASE * TIME_BASE / CURRENT_BASE);
endtask

function automatic real slt_plant_speed_pu(input int axis);
  real mech;
  case (axis)
    0: mech = g_axis[0].u_plant.speed;
    1: mech = g_axis[1].u_plant.speed;
    2: mech = g_axis[2].u_plant.speed;
    default: mech = g_axis[3].u_plant.speed;
  endcase
  return mech * real'(SLT_POLES) * TWO_PI * TIME_BASE;
endfunction

function automatic real slt_phase_peak(input int axis);
  real a;
  real b;
  real c;
  case (axis)
    0: begin
      a = g_axis[0].u_plant.i_a;
      b = g_axis[0].u_plant.i_b;
      c = g_axis[0].u_plant.i_c;
    end
    1: begin
      a = g_axis[1].u_plant.i_a;
      b = g_axis[1].u_plant.i_b;
      c = g_axis[1].u_plant.i_c;
    end
    2: begin
      a = g_axis[2].u_plant.i_a;
      b = g_axis[2].u_plant.i_b;
      c = g_axis[2].u_plant.i_c;
    end
    default: begin
      a = g_axis[3].u_plant.i_a;
      b = g_axis[3].u_plant.i_b;
      c = g_axis[3].u_plant.i_c;
    end
  endcase
  a = magnitude_of(a);
  if (magnitude_of(b) > a) a = magnitude_of(b);
  if (magnitude_of(c) > a) a = magnitude_of(c);
  return a / CURRENT_BASE;
endfunction

// a plant speed ramp over a number of sample intervals, on the setup's speed profile
task automatic slt_ramp_speed(input int axis, input real to_pu, input int samples);
  real rate;
  rate = magnitude_of(slt_turns(to_pu) - slt_turns(slt_plant_speed_pu(axis)))
      / (real'(samples * SLT_INTERVAL) * CYCLE_TIME);
  sl_profile(axis, slt_turns(to_pu), rate);
  sl_profile_wait(axis, (samples + 10) * SLT_INTERVAL);
  sl_profile_on[axis] = 1'b0;
endtask

// the settings of the catch and tracking tests: a handover just below the lowest tracked EMF,
// an EMF floor in the slot, and a 5 degree offset step
function automatic sl_settings_t slt_default();
  sl_settings_t sl;
  sl = sl_default_settings();
  sl.align_samples = 20;
  sl.target = 0.0;
  sl.accel = 0.0;
  sl.handover = slt_turns(0.9 * slt_speed_of_emf(SLT_EMF_HANDOVER));
  sl.low = slt_turns(0.6 * slt_speed_of_emf(SLT_EMF_HANDOVER));
  sl.step = 5.0 / SLT_TURN_DEGREES;
  sl.timeout = 0;
  sl.mag_min = int'(SLT_EMF_FLOOR * 2048.0);
  sl.speed_max = slt_turns(3.0 * slt_speed_of_emf(SLT_EMF_CATCH));
  return sl;
endfunction

// the PI set matched to the plant, short compensated dead times, three missed events to trip
function automatic axis_setup_t slt_axis_default(input int axis);
  axis_setup_t setup;
  int dead;
  dead = 4;
  setup = sl_axis_setup(axis);
  setup.dt_high = dead;
  setup.dt_low = dead;
  setup.min_pulse = 2 * dead + 2;
  setup.dead_comp = dead / 2;
  setup.missed_limit = 3;
  return setup;
endfunction

function automatic axis_setup_t slt_axis_deadbeat(input int axis);
  axis_setup_t setup;
  setup = slt_axis_default(axis);
  setup.law = LAW_DEADBEAT;
  setup.filter_share = sinc3_share_field(setup.osr, SDM_DIVIDER, setup.period);
  return setup;
endfunction

// the axis configured as sensorless, with the PI law's feedforward on, enabled and re-armed;
// the re-arm clears the reset cause and starts FORCED
task automatic slt_bring_up(input int axis, input axis_setup_t setup, input sl_settings_t sl);
  sid_prm_mode_t mode;
  loop_prologue(0);
  vertex_delay[axis] = setup.event_delay;
  sl_configure(axis, setup, sl);
  if (setup.law == LAW_PI) begin
    mode = '0;
    mode.law = setup.law;
    mode.sample_mode = setup.sample_mode;
    mode.load_mode = setup.load_mode;
    mode.ff_enable = 1'b1;
    bus_write(shadow_addr(axis, PRM_MODE), 32'(mode));
    bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_COMMIT);
    wait_commit_bus(axis);
  end
  slt_enable(axis);
endtask

task automatic slt_enable(input int axis);
  slt_enabled_sample[axis] = slt_samples[axis];
  slt_enabled_vertex[axis] = vertex_q[axis].size();
  sl_start(1 << axis);
endtask

task automatic slt_disable(input int axis);
  bus_write(axis_addr(axis, AX_CTRL), sl_ctrl(1'b0));
endtask

// ---------------------------------------------------------------------------------------------
// monitors: mode and events, the Park angle of every job against the rotor at its carrier
// point, the tracked speed of every update, the vertex angle's moves and the phase current peak


logic [1:0] slt_mode_q[NUM_AXES];
int slt_mode_changes[NUM_AXES];
int slt_mode_events[NUM_AXES];
int slt_lost_events[NUM_AXES];
int slt_lost_entries[NUM_AXES];
int slt_encoder_pulses[NUM_AXES];
int slt_handovers[NUM_AXES];
int slt_handover_sample[NUM_AXES];
string slt_mode_log[NUM_AXES];
int slt_trips[NUM_AXES];
logic [NUM_AXES-1:0] slt_tripped_q = '0;

bit slt_speed_measure[NUM_AXES];
int slt_speed_count[NUM_AXES];
real slt_speed_sum[NUM_AXES];
real slt_speed_worst[NUM_AXES];
real slt_speed_true[NUM_AXES];

// the EMF angle of every observer entry against the rotor's EMF at the entry's stamp
int slt_emf_count[NUM_AXES];
real slt_emf_sum[NUM_AXES];
real slt_emf_worst[NUM_AXES];

bit slt_peak_on[NUM_AXES];
real slt_peak[NUM_AXES];

// vertex angles at each sample event, with the speed in use there
bit slt_move_on[NUM_AXES];
logic [31:0] slt_vertex_q[NUM_AXES];
longint slt_vertex_cycle_q[NUM_AXES];
logic [31:0] slt_omega_q[NUM_AXES];
bit slt_vertex_seen[NUM_AXES];
real slt_move_dev[NUM_AXES][$];
int slt_move_sample[NUM_AXES][$];
logic [1:0] slt_move_mode[NUM_AXES][$];

initial begin
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    slt_samples[axis] = 0;
    slt_enabled_sample[axis] = 0;
    slt_mode_q[axis] = 2'd0;
    slt_mode_changes[axis] = 0;
    slt_mode_events[axis] = 0;
    slt_lost_events[axis] = 0;
    slt_lost_entries[axis] = 0;
    slt_encoder_pulses[axis] = 0;
    slt_handovers[axis] = 0;
    slt_handover_sample[axis] = -1;
    slt_mode_log[axis] = "";
    slt_trips[axis] = 0;
    slt_speed_measure[axis] = 1'b0;
    slt_peak_on[axis] = 1'b0;
    slt_peak[axis] = 0.0;
    slt_move_on[axis] = 1'b0;
    slt_vertex_seen[axis] = 1'b0;
  end
end

function automatic string slt_mode_name(input logic [1:0] mode);
  case (mode)
    2'd0: return "OFF";
    2'd1: return "FORCED";
    2'd2: return "OBSERVER";
    default: return "LOST";
  endcase
endfunction

always @(negedge clk) begin
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    logic [1:0] mode;
    if (rst_n !== 1'b1) continue;

    // mode changes and their events
    mode = u_dut.cfg.sl_status[axis][SL_ST_STATE][1:0];
    if (mode !== slt_mode_q[axis]) begin
      slt_mode_changes[axis]++;
      slt_mode_log[axis] = {
        slt_mode_log[axis],
        $sformatf(" %s>%s@%0d", slt_mode_name(slt_mode_q[axis]), slt_mode_name(mode), slt_samples[axis])
      };
      if (mode == 2'd2 && slt_mode_q[axis] == 2'd1) begin
        slt_handovers[axis]++;
        if (slt_handover_sample[axis] < 0) slt_handover_sample[axis] = slt_samples[axis];
      end
      if (mode == 2'd3) begin
        slt_lost_entries[axis]++;
        slt_mode_log[axis] = {
          slt_mode_log[axis],
          $sformatf("(slot flags %04h, speed %.4f pu)", u_dut.cfg.obs_status[axis][5][15:0],
                    slt_speed_pu(u_dut.cfg.sl_status[axis][SL_ST_OBS_SPEED]))
        };
      end
    end
    slt_mode_q[axis] = mode;
    if (u_dut.cfg.evt_sl_mode[axis] === 1'b1) slt_mode_events[axis]++;
    if (u_dut.cfg.evt_sl_lost[axis] === 1'b1) slt_lost_events[axis]++;
    if (u_dut.fault.encoder[axis] === 1'b1) slt_encoder_pulses[axis]++;
    if (u_dut.trip.tripped[axis] === 1'b1 && slt_tripped_q[axis] !== 1'b1) slt_trips[axis]++;

    if (slt_peak_on[axis] && slt_phase_peak(axis) > slt_peak[axis]) slt_peak[axis] = slt_phase_peak(axis);

    if (u_dut.events.sample_event[axis] === 1'b1) begin
      slt_samples[axis]++;
    end

    // the entry's EMF leads the rotor's d axis by a quarter turn in the direction of rotation
    if (u_dut.obs.valid === 1'b1 && int'(u_dut.obs.axis) == axis && slt_speed_measure[axis]) begin
      longint stamp;
      real sign;
      real lead;
      stamp = cycle - longint'(u_dut.obs.age);
      sign  = slt_plant_speed_pu(axis) >= 0.0 ? 1.0 : -1.0;
      if (stamp > 0 && cycle - stamp < SL_ROTOR_HISTORY - 4) begin
        lead = sign * SLT_TURN_DEGREES * sl_wrap(
            res_turns_of(real'(u_dut.obs.e_alpha), real'(u_dut.obs.e_beta))
            - sl_rotor_history[axis][stamp%SL_ROTOR_HISTORY] - 0.25 * sign);
        slt_emf_count[axis]++;
        slt_emf_sum[axis] += lead;
        if (magnitude_of(lead) > slt_emf_worst[axis]) slt_emf_worst[axis] = magnitude_of(lead);
      end
    end

    // every update of the slot against the rotor's electrical speed
    if (u_dut.res.update_valid === 1'b1 && u_dut.res.update_obs === 1'b1
        && int'(u_dut.res.update_res[AXIS_W-1:0]) == axis && slt_speed_measure[axis]) begin
      real seen;
      real truth;
      real share;
      seen = slt_speed_pu(u_dut.res.update_speed);
      truth = slt_plant_speed_pu(axis);
      share = (seen - truth) / magnitude_of(truth);
      slt_speed_true[axis] = truth;
      slt_speed_count[axis]++;
      slt_speed_sum[axis] += seen;
      if (magnitude_of(share) > slt_speed_worst[axis]) slt_speed_worst[axis] = magnitude_of(share);
    end

    // the vertex angle of each sample against the one before, advanced by the speed in use
    if (u_dut.angle.req_valid === 1'b1 && u_dut.angle.req_ready === 1'b1
        && u_dut.angle.req_pair == PAIR_PARK && int'(u_dut.angle.req_axis) == axis) begin
      if (slt_move_on[axis] && slt_vertex_seen[axis]) begin
        longint advance;
        longint moved;
        advance = (longint'($signed(slt_omega_q[axis])) * (cycle - slt_vertex_cycle_q[axis])
                   - (longint'($signed(u_dut.angle.omega[axis])) - longint'($signed(slt_omega_q[axis])))
                   * longint'(vertex_delay[axis])) >>> 8;
        moved = longint'(u_dut.angle.req_angle) - longint'(slt_vertex_q[axis]) - advance;
        moved = moved & 64'hffff_ffff;
        if (moved >= 64'h8000_0000) moved -= 64'h1_0000_0000;
        slt_move_dev[axis].push_back(SLT_TURN_DEGREES * real'(moved) / 4294967296.0);
        slt_move_sample[axis].push_back(slt_samples[axis]);
        slt_move_mode[axis].push_back(slt_mode_q[axis]);
      end
      slt_vertex_q[axis] = u_dut.angle.req_angle;
      slt_vertex_cycle_q[axis] = cycle;
      slt_omega_q[axis] = u_dut.angle.omega[axis];
      slt_vertex_seen[axis] = 1'b1;
    end
  end
  slt_tripped_q = u_dut.trip.tripped;
end

// the angle error of the jobs in OBSERVER, on the setup's monitor, and the slot's speed
task automatic slt_measure_open(input int axis);
  slt_emf_count[axis] = 0;
  slt_emf_sum[axis] = 0.0;
  slt_emf_worst[axis] = 0.0;
  slt_speed_count[axis] = 0;
  slt_speed_sum[axis] = 0.0;
  slt_speed_worst[axis] = 0.0;
  slt_speed_measure[axis] = 1'b1;
  sl_frame_open(axis);
endtask

task automatic slt_measure_close(input int axis, input real limit, input bit check_speed,
                                 input string label);
  real mean;
  real rms;
  real worst;
  real speed_mean;
  real speed_share;
  slt_speed_measure[axis] = 1'b0;
  sl_frame_close(axis, limit, label, mean, rms, worst);
  note($sformatf(
       "%s: %0d observer entries, EMF angle ahead of the rotor's EMF at the stamp by %.3f degrees mean, %.3f worst (half the turn of one interval %.3f)",
       label,
       slt_emf_count[axis],
       slt_emf_count[axis] > 0 ? slt_emf_sum[axis] / real'(slt_emf_count[axis]) : 0.0,
       slt_emf_worst[axis],
       magnitude_of(slt_speed_true[axis]) * real'(SLT_INTERVAL) * CYCLE_TIME / TIME_BASE / 2.0
       * SLT_TURN_DEGREES / TWO_PI
       ));
  if (!check_speed) return;
  speed_mean = slt_speed_count[axis] > 0 ? slt_speed_sum[axis] / real'(slt_speed_count[axis]) : 0.0;
  speed_share = (speed_mean - slt_speed_true[axis]) / magnitude_of(slt_speed_true[axis]);
  note($sformatf(
       "%s: %0d slot updates, speed mean %.5f pu against the rotor's %.5f, off by %.3f%% (target %.0f%%), worst single update %.2f%%",
       label,
       slt_speed_count[axis],
       speed_mean,
       slt_speed_true[axis],
       100.0 * speed_share,
       100.0 * SLT_SPEED_TARGET,
       100.0 * slt_speed_worst[axis]
       ));
  check(slt_speed_count[axis] >= 20, $sformatf(
        "%s: %0d slot updates measured", label, slt_speed_count[axis]));
  check(magnitude_of(speed_share) <= SLT_SPEED_TARGET, $sformatf(
        "%s: tracked speed off by %.3f%%", label, 100.0 * speed_share));
endtask

function automatic logic [1:0] slt_mode(input int axis);
  return u_dut.cfg.sl_status[axis][SL_ST_STATE][1:0];
endfunction

task automatic slt_wait_mode(input int axis, input logic [1:0] mode, input int limit,
                            input string label);
  longint start;
  start = cycle;
  while (slt_mode(axis) !== mode && cycle - start < limit) wait_cycles(20);
  check(slt_mode(axis) === mode, $sformatf(
        "%s: axis %0d in %s, not %s after %0d cycles (modes%s)",
        label,
        axis,
        slt_mode_name(slt_mode(axis)),
        slt_mode_name(mode),
        limit,
        slt_mode_log[axis]
        ));
endtask

task automatic slt_wait_samples(input int axis, input int samples);
  int last_sample;
  last_sample = slt_samples[axis] + samples;
  while (slt_samples[axis] < last_sample) wait_cycles(50);
endtask

// worst current magnitude at the carrier points of the last samples of a window
function automatic real slt_current_worst(input int axis, input int first, input int last);
  real worst;
  worst = 0.0;
  for (int k = first; k <= last && k < vertex_q[axis].size(); k++) begin
    real size;
    size = $sqrt(vertex_d[axis][k] * vertex_d[axis][k] + vertex_q[axis][k] * vertex_q[axis][k]);
    if (size > worst) worst = size;
  end
  return worst;
endfunction

task automatic slt_check_health(input int axis, input string label);
  logic [31:0] data;
  bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
  check(data == 0 && slt_trips[axis] == 0, $sformatf(
        "%s: axis %0d latched causes %05h, %0d trips", label, axis, data, slt_trips[axis]));
  check(slt_lost_entries[axis] == 0, $sformatf(
        "%s: axis %0d entered LOST %0d times (modes%s)", label, axis, slt_lost_entries[axis],
        slt_mode_log[axis]));
endtask

task automatic slt_check_events(input int axis, input string label);
  logic [31:0] data;
  note($sformatf(
       "%s: axis %0d: %0d mode changes, %0d SL_MODE events, %0d entries into LOST, %0d SL_LOST events, %0d encoder pulses; modes%s",
       label,
       axis,
       slt_mode_changes[axis],
       slt_mode_events[axis],
       slt_lost_entries[axis],
       slt_lost_events[axis],
       slt_encoder_pulses[axis],
       slt_mode_log[axis]
       ));
  check(slt_mode_changes[axis] == slt_mode_events[axis], $sformatf(
        "%s: %0d mode changes gave %0d SL_MODE events", label, slt_mode_changes[axis],
        slt_mode_events[axis]));
  check(slt_lost_entries[axis] == slt_lost_events[axis], $sformatf(
        "%s: %0d entries into LOST gave %0d SL_LOST events", label, slt_lost_entries[axis],
        slt_lost_events[axis]));
  check(slt_lost_entries[axis] == slt_encoder_pulses[axis], $sformatf(
        "%s: %0d entries into LOST gave %0d encoder pulses", label, slt_lost_entries[axis],
        slt_encoder_pulses[axis]));
  bus_read(axis_addr(axis, AX_IRQ_STATUS), data);
  check(data[AX_IRQ_SL_MODE] == (slt_mode_changes[axis] > 0) && data[AX_IRQ_SL_LOST] == (slt_lost_entries[axis] > 0),
        $sformatf("%s: AX_IRQ_STATUS %02h", label, data));
endtask

// ---------------------------------------------------------------------------------------------
// drive software of the start tests: the forced current along the forced d axis, and a speed
// loop on the speed in use once the observer has the axis

bit slt_drive_on = 1'b0;
int slt_drive_axis = 0;
real slt_drive_speed = 0.0;
real slt_drive_gain = 5.0;
real slt_drive_limit = SLT_RUN_CURRENT;
event slt_drive_kick;

// The references move by at most this much per half sample. A current ramp shows in the
// extended EMF as (Lq - Ld) di/dt, 0.015 per unit at this rate, which stays below the slot's EMF
// floor, so a blocked rotor gives the slot no valid angle while the start current rises.
localparam real SLT_DRIVE_SLEW = 0.005;

function automatic real slt_toward(input real from, input real to, input real step);
  if (to > from + step) return from + step;
  if (to < from - step) return from - step;
  return to;
endfunction

// the plant's own friction and load as current, per unit
function automatic real slt_drive_feedforward(input real speed_pu);
  real torque_per_pu;
  real friction;
  torque_per_pu = 1.5 * real'(SLT_POLES) * SLT_PSI * VOLTAGE_BASE * TIME_BASE * CURRENT_BASE;
  friction = SLT_FRICTION * speed_pu / (TIME_BASE * real'(SLT_POLES));
  return (friction + SLT_LOAD) / torque_per_pu;
endfunction

initial begin
  forever begin
    logic [31:0] state;
    logic [31:0] speed;
    real id_ref;
    real iq_ref;
    while (!slt_drive_on) @(slt_drive_kick);
    bus_read_background(sl_addr(slt_drive_axis, 8 + SL_ST_STATE), state);
    bus_read_background(sl_addr(slt_drive_axis, 8 + SL_ST_SPEED), speed);
    id_ref = 0.0;
    iq_ref = 0.0;
    if (state[1:0] == 2'd1) begin
      id_ref = SLT_START_CURRENT;
    end else if (state[1:0] == 2'd2) begin
      real w;
      w = slt_speed_pu(speed);
      iq_ref = slt_drive_feedforward(w) + slt_drive_gain * (slt_drive_speed - w);
      if (iq_ref > slt_drive_limit) iq_ref = slt_drive_limit;
      if (iq_ref < -slt_drive_limit) iq_ref = -slt_drive_limit;
    end
    id_ref = slt_toward(from_q15(sb_ref[slt_drive_axis][15:0]), id_ref, SLT_DRIVE_SLEW);
    iq_ref = slt_toward(from_q15(sb_ref[slt_drive_axis][31:16]), iq_ref, SLT_DRIVE_SLEW);
    if ({q15(iq_ref), q15(id_ref)} != sb_ref[slt_drive_axis]) begin
      bus_background_turn();
      set_reference(slt_drive_axis, id_ref, iq_ref);
    end
    wait_cycles(SLT_INTERVAL / 2);
  end
end

task automatic slt_drive_start(input int axis, input real speed_pu);
  slt_drive_axis  = axis;
  slt_drive_speed = speed_pu;
  slt_drive_on    = 1'b1;
  ->slt_drive_kick;
endtask

// ---------------------------------------------------------------------------------------------

// a rotor spinning at a fixed speed, caught by an enable with zero references and TARGET 0
task automatic slt_catch_at(input int axis, input axis_setup_t setup, input sl_settings_t sl,
                           input real speed_pu, input bit first, input string label);
  int enable_sample;
  int samples;
  plant_set_speed(axis, slt_mech_turns(speed_pu));
  slt_handover_sample[axis] = -1;
  if (first) slt_bring_up(axis, setup, sl);
  else slt_enable(axis);
  enable_sample = slt_enabled_sample[axis];
  slt_wait_mode(axis, 2'd2, (SLT_CATCH_SAMPLES + 50) * SLT_INTERVAL, label);
  samples = slt_handover_sample[axis] - enable_sample;
  note($sformatf(
       "%s: handover %0d samples after the enable (target %0d)", label, samples, SLT_CATCH_SAMPLES));
  check(slt_handover_sample[axis] >= 0 && samples <= SLT_CATCH_SAMPLES, $sformatf(
        "%s: handover %0d samples after the enable", label, samples));
endtask

// tracking over the speed range of one direction, the handover speed first
task automatic slt_track_direction(input int axis, input axis_setup_t setup, input sl_settings_t sl,
                                  input real sign, input bit first, input real limit_low,
                                  input real limit_high, input bit check_speed,
                                  input string label);
  real load;
  slt_catch_at(axis, setup, sl, sign * slt_speed_of_emf(SLT_EMF_HANDOVER), first,
              $sformatf("%s catch", label));
  load = 0.15 * sign;
  set_reference(axis, 0.0, load);
  slt_wait_samples(axis, 40);

  slt_measure_open(axis);
  slt_wait_samples(axis, 80);
  slt_measure_close(axis, limit_low, check_speed, $sformatf("%s at EMF %.2f (handover speed)", label,
                                                   SLT_EMF_HANDOVER));

  slt_ramp_speed(axis, sign * slt_speed_of_emf(SLT_EMF_TRACK), 50);
  slt_wait_samples(axis, 30);
  slt_measure_open(axis);
  slt_wait_samples(axis, 80);
  slt_measure_close(axis, limit_high, check_speed, $sformatf("%s at EMF %.2f", label, SLT_EMF_TRACK));

  slt_ramp_speed(axis, sign * slt_speed_of_emf(SLT_EMF_TOP), 60);
  slt_wait_samples(axis, 30);
  slt_measure_open(axis);
  slt_wait_samples(axis, 80);
  slt_measure_close(axis, limit_high, check_speed, $sformatf("%s at EMF %.2f", label, SLT_EMF_TOP));

  set_reference(axis, 0.0, 0.0);
  slt_disable(axis);
  slt_wait_mode(axis, 2'd0, 4 * SLT_INTERVAL, $sformatf("%s disable", label));
endtask

task automatic slt_track(input bit mismatch, input real limit_low, input real limit_high,
                         input string label);
  axis_setup_t setup;
  sl_settings_t sl;
  sl = slt_default();
  watchdog_limit = 4_000_000;
  slt_plant(0, 1'b1, 0.0, 0.0);
  plant_set_angle(0, 0.3);
  setup = slt_axis_default(0);
  if (mismatch) begin
    setup.r = 1.2 * setup.r;
    setup.ld = 0.9 * setup.ld;
    setup.lq = 0.9 * setup.lq;
  end
  slt_track_direction(0, setup, sl, 1.0, 1'b1, limit_low, limit_high, !mismatch,
                      {label, " forward"});
  slt_track_direction(0, setup, sl, -1.0, 1'b0, limit_low, limit_high, !mismatch,
                      {label, " reverse"});
  slt_check_health(0, label);
  slt_check_events(0, label);
endtask

task automatic test_sl_track();
  slt_track(1'b0, SLT_HANDOVER_TARGET, SLT_TRACK_TARGET, "matched");
endtask

// R 20% high, Ld and Lq 10% low in the parameter set
task automatic test_sl_mismatch();
  slt_track(1'b1, SLT_MISMATCH_TARGET, SLT_MISMATCH_TARGET, "mismatched");
endtask

// deadbeat iq step at an EMF of 0.3, scored in the plant's frame
task automatic test_sl_deadbeat_step();
  axis_setup_t setup;
  sl_settings_t sl;
  int step_index;
  watchdog_limit = 1_500_000;
  slt_plant(0, 1'b1, 0.0, 0.0);
  setup = slt_axis_deadbeat(0);
  sl = slt_default();
  plant_set_angle(0, 0.1);
  slt_catch_at(0, setup, sl, slt_speed_of_emf(SLT_EMF_STEP), 1'b1, "deadbeat catch");
  set_reference(0, 0.0, 0.05);
  slt_wait_samples(0, 80);
  slt_measure_open(0);
  step_after_compares(0, 0.0, -0.1, step_index);
  check_deadbeat_step(0, step_index, 0.0, 0.05, 0.0, -0.1, "sensorless iq step at EMF 0.3");
  slt_measure_close(0, SLT_TRACK_TARGET, 1'b0, "deadbeat step, angle in use");
  slt_check_health(0, "deadbeat step");
  slt_check_events(0, "deadbeat step");
endtask

// PI steps at an EMF of 0.3: the plant's current at the carrier points from the encoder
// test's settling sample count on, against its band
task automatic slt_pi_settle(input int axis, input int step_index, input real d_to, input real q_to,
                            input real d_from, input real q_from, input string label);
  real worst;
  int settled;
  string line;
  logic [31:0] reported_d;
  logic [31:0] reported_q;
  logic [31:0] voltage_d;
  logic [31:0] voltage_q;
  wait_vertices(axis, step_index + PI_SETTLE_SAMPLES + 10);
  worst = 0.0;
  settled = -1;
  line = "";
  for (int k = 0; k < PI_SETTLE_SAMPLES + 10; k++) begin
    real error;
    error = magnitude_of(vertex_d[axis][step_index+k] - d_to);
    if (magnitude_of(vertex_q[axis][step_index+k] - q_to) > error)
      error = magnitude_of(vertex_q[axis][step_index+k] - q_to);
    if (k % 5 == 0)
      line = {line, $sformatf(" %.4f/%.4f", vertex_d[axis][step_index+k], vertex_q[axis][step_index+k])};
    if (error > PI_SETTLE_BAND) settled = -1;
    else if (settled < 0) settled = k;
    if (k >= PI_SETTLE_SAMPLES && error > worst) worst = error;
  end
  note($sformatf("%s: plant id/iq every fifth carrier point from the step on:%s", label, line));
  bus_read(status_addr(axis, ST_DP_FIRST + 0), reported_d);
  bus_read(status_addr(axis, ST_DP_FIRST + 1), reported_q);
  bus_read(status_addr(axis, ST_DP_FIRST + 2), voltage_d);
  bus_read(status_addr(axis, ST_DP_FIRST + 3), voltage_q);
  note($sformatf(
       "%s: last job reports id %.4f iq %.4f, vd %.4f vq %.4f; plant at its carrier point %.4f %.4f",
       label,
       from_q15(reported_d[15:0]),
       from_q15(reported_q[15:0]),
       from_q15(voltage_d[15:0]),
       from_q15(voltage_q[15:0]),
       vertex_d[axis][vertex_d[axis].size()-1],
       vertex_q[axis][vertex_q[axis].size()-1]
       ));
  note($sformatf(
       "%s: within %.4f of the reference from sample %0d on, worst %.4f from sample %0d (encoder axis: %0d samples, band %.4f)",
       label,
       PI_SETTLE_BAND,
       settled,
       worst,
       PI_SETTLE_SAMPLES,
       PI_SETTLE_SAMPLES,
       PI_SETTLE_BAND
       ));
  check(worst <= PI_SETTLE_BAND, $sformatf(
        "%s: plant current off the reference by %.4f after %0d samples", label, worst,
        PI_SETTLE_SAMPLES));
endtask

task automatic test_sl_pi_step();
  axis_setup_t setup;
  sl_settings_t sl;
  int step_index;
  watchdog_limit = 1_500_000;
  slt_plant(0, 1'b1, 0.0, 0.0);
  plant_set_angle(0, 0.2);
  setup = slt_axis_default(0);
  sl = slt_default();
  slt_catch_at(0, setup, sl, slt_speed_of_emf(SLT_EMF_STEP), 1'b1, "PI catch");

  // the integrators took part of the EMF while the forced angle stood, and they give it back
  // with the time constant Kp / Ki of 130 samples
  slt_wait_samples(0, 300);
  note($sformatf("PI step: plant id/iq %.4f/%.4f before the step",
                 vertex_d[0][vertex_d[0].size()-1], vertex_q[0][vertex_q[0].size()-1]));
  slt_measure_open(0);
  step_after_compares(0, 0.0, 0.25, step_index);
  slt_pi_settle(0, step_index, 0.0, 0.25, 0.0, 0.0, "sensorless PI step 0 to 0.25 at EMF 0.3");
  step_after_compares(0, 0.1, -0.2, step_index);
  slt_pi_settle(0, step_index, 0.1, -0.2, 0.0, 0.25, "sensorless PI step to 0.1/-0.2 at EMF 0.3");
  slt_measure_close(0, SLT_TRACK_TARGET, 1'b1, "PI steps, angle in use");
  slt_check_health(0, "PI step");
  slt_check_events(0, "PI step");
endtask

// the start parameters: alignment, a ramp of the forced speed to 1.25 times the handover speed
// in 150 samples, a 1 degree offset step. The slot's loop is faster than for the fixed-speed
// tests, because the light rotor changes speed by up to 0.005 per unit in a sample and a type-II
// loop's speed lags by about (2 KP - KI) / (2 KI) times that; LOW lies well above the EMF floor
// for the same reason, so that a stop reaches FORCED before the slot's magnitude check fails.
function automatic sl_settings_t slt_start_setup(input real sign);
  sl_settings_t sl;
  sl = slt_default();
  sl.align_samples = 60;
  sl.target = sign * slt_turns(1.25 * slt_speed_of_emf(SLT_EMF_HANDOVER));
  sl.accel = slt_turns(1.25 * slt_speed_of_emf(SLT_EMF_HANDOVER) / 150.0);
  sl.handover = slt_turns(slt_speed_of_emf(SLT_EMF_HANDOVER));
  sl.low = slt_turns(0.75 * slt_speed_of_emf(SLT_EMF_HANDOVER));
  sl.step = 1.0 / SLT_TURN_DEGREES;
  sl.timeout = 600;
  sl.track_updates = 4.0;
  return sl;
endfunction

// Moves of the vertex angle beyond the speed advance: in FORCED, at the handover (the two
// vertices after it) and in OBSERVER after it, where every update of the slot corrects its
// angle. The vertices about the handover may move by no more than the offset step.
task automatic slt_move_report(input int axis, input real step_degrees, input string label);
  real forced;
  real handover;
  real observer;
  int hand;
  forced = 0.0;
  handover = 0.0;
  observer = 0.0;
  hand = slt_handover_sample[axis];
  for (int k = 0; k < slt_move_dev[axis].size(); k++) begin
    real size;
    size = magnitude_of(slt_move_dev[axis][k]);
    if (hand >= 0 && slt_move_sample[axis][k] >= hand && slt_move_sample[axis][k] <= hand + 1) begin
      if (size > handover) handover = size;
    end else if (slt_move_mode[axis][k] == 2'd1 && (hand < 0 || slt_move_sample[axis][k] < hand)) begin
      if (size > forced) forced = size;
    end else if (slt_move_mode[axis][k] == 2'd2 && hand >= 0 && slt_move_sample[axis][k] <= hand + 21) begin
      if (size > observer) observer = size;
    end
  end
  note($sformatf(
       "%s: vertex angle beyond its speed advance: up to %.4f degrees in FORCED before the handover, %.4f at the handover, %.4f in the 20 samples of OBSERVER after it (offset step %.3f)",
       label,
       forced,
       handover,
       observer,
       step_degrees
       ));
  check(hand >= 0 && slt_move_dev[axis].size() > 0, $sformatf("%s: no handover seen", label));
  check(forced <= 0.01, $sformatf("%s: the forced angle moved %.4f degrees off its speed", label,
                                  forced));
  check(handover <= step_degrees + 0.05, $sformatf(
        "%s: the angle in use moved %.4f degrees beyond its speed advance at the handover", label,
        handover));
endtask

// from standstill under load through the handover to speed
task automatic test_sl_start();
  sl_settings_t sl;
  int limit;
  real speed;
  real start_peak;
  watchdog_limit = 2_000_000;
  sl = slt_start_setup(1.0);
  slt_plant(0, 1'b0, 0.0, SLT_LOAD);
  plant_set_angle(0, 20.0 / SLT_TURN_DEGREES / real'(SLT_POLES));
  slt_peak[0] = 0.0;
  slt_peak_on[0] = 1'b1;
  slt_move_on[0] = 1'b1;
  slt_handover_sample[0] = -1;
  slt_bring_up(0, slt_axis_default(0), sl);
  slt_drive_start(0, slt_speed_of_emf(SLT_EMF_STEP));
  slt_wait_mode(0, 2'd2, 600 * SLT_INTERVAL, "start");
  plant_settle();
  note($sformatf(
       "start: handover %0d samples after the enable at %.4f pu, rotor %.4f pu",
       slt_handover_sample[0] - slt_enabled_sample[0],
       slt_speed_pu(u_dut.cfg.sl_status[0][SL_ST_OBS_SPEED]),
       slt_plant_speed_pu(0)
       ));
  start_peak = slt_peak[0];
  slt_wait_samples(0, 20);
  slt_move_on[0] = 1'b0;

  // to speed on the speed loop
  limit = 400;
  plant_settle();
  while (magnitude_of(slt_plant_speed_pu(0) - slt_speed_of_emf(SLT_EMF_STEP)) > 0.01 && limit > 0) begin
    slt_wait_samples(0, 10);
    plant_settle();
    limit -= 10;
  end
  speed = slt_plant_speed_pu(0);
  slt_measure_open(0);
  slt_wait_samples(0, 60);
  slt_peak_on[0] = 1'b0;
  slt_measure_close(0, SLT_TRACK_TARGET, 1'b0, "start, at speed");
  slt_drive_on = 1'b0;
  note($sformatf(
       "start: rotor at %.4f pu (target %.4f) %0d samples after the enable; phase current peak %.4f pu up to the handover, %.4f pu through the run (limit %.2f x %.2f = %.3f)",
       speed,
       slt_speed_of_emf(SLT_EMF_STEP),
       slt_samples[0] - slt_enabled_sample[0],
       start_peak,
       slt_peak[0],
       SLT_PEAK_SHARE,
       SLT_START_CURRENT,
       SLT_PEAK_SHARE * SLT_START_CURRENT
       ));
  slt_move_report(0, SLT_TURN_DEGREES * sl.step, "start");
  check(slt_peak[0] <= SLT_PEAK_SHARE * SLT_START_CURRENT, $sformatf(
        "start: phase current peak %.4f pu", slt_peak[0]));
  slt_check_health(0, "start");
  slt_check_events(0, "start");
endtask

// a spinning rotor caught in both directions
task automatic test_sl_catch();
  axis_setup_t setup;
  sl_settings_t sl;
  watchdog_limit = 2_000_000;
  slt_plant(0, 1'b1, 0.0, 0.0);
  setup = slt_axis_default(0);
  sl = slt_default();
  plant_set_angle(0, 0.17);
  for (int direction = 0; direction < 2; direction++) begin
    real sign;
    string label;
    real early;
    real after;
    int handover;
    sign = direction == 0 ? 1.0 : -1.0;
    label = direction == 0 ? "catch forward" : "catch reverse";
    slt_catch_at(0, setup, sl, sign * slt_speed_of_emf(SLT_EMF_CATCH), direction == 0, label);
    handover = vertex_q[0].size();
    slt_wait_samples(0, 100);
    early = slt_current_worst(0, slt_enabled_vertex[0], handover);
    after = slt_current_worst(0, handover + 50, vertex_q[0].size() - 1);
    note($sformatf(
         "%s: current magnitude at the carrier points up to %.4f pu before the handover, up to %.4f pu from 50 samples after it (target %.2f)",
         label,
         early,
         after,
         SLT_CATCH_CURRENT
         ));
    check(after < SLT_CATCH_CURRENT, $sformatf("%s: current %.4f pu after the handover", label, after
          ));
    slt_measure_open(0);
    slt_wait_samples(0, 40);
    slt_measure_close(0, SLT_TRACK_TARGET, 1'b0, $sformatf("%s, caught", label));
    slt_disable(0);
    slt_wait_mode(0, 2'd0, 4 * SLT_INTERVAL, label);
  end
  slt_check_health(0, "catch");
  slt_check_events(0, "catch");
endtask

// run, stop and reverse through FORCED
task automatic test_sl_reverse();
  sl_settings_t sl;
  real reverse_speed;
  watchdog_limit = 3_000_000;
  sl = slt_start_setup(1.0);
  reverse_speed = -0.25;
  slt_plant(0, 1'b0, 0.0, SLT_LOAD);
  plant_set_angle(0, 10.0 / SLT_TURN_DEGREES / real'(SLT_POLES));
  slt_bring_up(0, slt_axis_default(0), sl);
  slt_drive_start(0, 0.25);
  slt_wait_mode(0, 2'd2, 600 * SLT_INTERVAL, "reverse: start");
  slt_wait_samples(0, 120);
  plant_settle();
  note($sformatf("reverse: running at %.4f pu", slt_plant_speed_pu(0)));

  // the forced target turns negative before the speed loop brakes
  // and the braking current is held to 0.1, so that the slot's loop follows the deceleration
  bus_write(sl_addr(0, SL_CFG_TARGET), sl_speed_word(slt_turns(-1.25 * slt_speed_of_emf(SLT_EMF_HANDOVER))));
  slt_drive_limit = 0.1;
  slt_drive_speed = reverse_speed;
  slt_wait_mode(0, 2'd1, 200 * SLT_INTERVAL, "reverse: stop");
  plant_settle();
  note($sformatf("reverse: FORCED at %.4f pu", slt_plant_speed_pu(0)));
  slt_drive_limit = SLT_RUN_CURRENT;
  slt_wait_mode(0, 2'd2, 600 * SLT_INTERVAL, "reverse: handover backward");
  plant_settle();
  note($sformatf("reverse: OBSERVER again at %.4f pu", slt_plant_speed_pu(0)));
  slt_wait_samples(0, 120);
  slt_drive_on = 1'b0;
  plant_settle();
  note($sformatf("reverse: running at %.4f pu", slt_plant_speed_pu(0)));
  check(slt_plant_speed_pu(0) < -0.15, $sformatf(
        "reverse: rotor at %.4f pu after the reversal", slt_plant_speed_pu(0)));
  check(slt_handovers[0] >= 2 && slt_mode(0) == 2'd2, $sformatf(
        "reverse: %0d handovers, in %s at the end (modes%s)", slt_handovers[0],
        slt_mode_name(slt_mode(0)), slt_mode_log[0]));
  note($sformatf("reverse: %0d mode changes, %0d handovers (OFF>FORCED>OBSERVER>FORCED>OBSERVER is the least)",
                 slt_mode_changes[0], slt_handovers[0]));
  slt_check_health(0, "reverse");
  slt_check_events(0, "reverse");
endtask

// one entry into LOST: one encoder cause, one trip, no missed-deadline cause, all-off, and the
// restart in FORCED with alignment after a re-arm
task automatic slt_check_lost(input int axis, input logic [1:0] cause, input logic [31:0] trips_before,
                             input logic [31:0] gate_skips_before, input string label);
  logic [31:0] data;
  slt_wait_samples(axis, 20);
  bus_read(sl_addr(axis, 8 + SL_ST_STATE), data);
  check(data[1:0] == 2'd3 && data[5:4] == cause, $sformatf(
        "%s: SL_STATE %08h, LOST with cause %0d expected", label, data, cause));
  bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
  note($sformatf("%s: latched causes %05h", label, data));
  check(data[CAUSE_ENCODER] && !data[CAUSE_MISSED] && (data & ~(32'h1 << CAUSE_ENCODER)) == 0,
        $sformatf("%s: latched causes %05h, the encoder cause alone expected", label, data));
  bus_read(status_addr(axis, ST_PROT_FIRST + 4), data);
  check(data[15:0] - trips_before[15:0] == 16'd1, $sformatf(
        "%s: %0d trips", label, data[15:0] - trips_before[15:0]));
  check(slt_encoder_pulses[axis] == 1 && slt_lost_events[axis] == 1, $sformatf(
        "%s: %0d encoder pulses, %0d SL_LOST events", label, slt_encoder_pulses[axis],
        slt_lost_events[axis]));
  bus_read(status_addr(axis, ST_SCHED_FIRST + 6), data);
  note($sformatf("%s: %0d gate skips in LOST", label, data[15:0] - gate_skips_before[15:0]));
  check(data[15:0] - gate_skips_before[15:0] >= 10, $sformatf(
        "%s: %0d gate skips counted in LOST", label, data[15:0] - gate_skips_before[15:0]));
  check(gate[GATES_PER_AXIS*axis+:GATES_PER_AXIS] == '0, $sformatf("%s: gates on in LOST", label));

  bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(8);
  bus_read(sl_addr(axis, 8 + SL_ST_STATE), data);
  note($sformatf("%s: SL_STATE %08h after the re-arm", label, data));
  check(data[1:0] == 2'd1 && data[2] && data[5:4] == 2'd0 && data[31:16] == 16'd0, $sformatf(
        "%s: SL_STATE %08h after a re-arm, FORCED and aligning with no cause expected", label,
        data));
  bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
  check(data == 0 && u_dut.trip.tripped[axis] !== 1'b1, $sformatf(
        "%s: latched causes %05h after the re-arm", label, data));
  wait_running(axis, 10 * SLT_INTERVAL);
endtask

// a blocked rotor: the start time-out
task automatic test_sl_blocked();
  sl_settings_t sl;
  logic [31:0] trips;
  logic [31:0] skips;
  logic [31:0] data;
  watchdog_limit = 1_500_000;
  sl = slt_start_setup(1.0);
  sl.timeout = 100;
  slt_plant(0, 1'b1, 0.0, 0.0);
  plant_set_angle(0, 0.05);
  slt_bring_up(0, slt_axis_default(0), sl);
  slt_drive_start(0, slt_speed_of_emf(SLT_EMF_STEP));
  bus_read(status_addr(0, ST_PROT_FIRST + 4), trips);
  bus_read(status_addr(0, ST_SCHED_FIRST + 6), skips);
  slt_wait_mode(0, 2'd3, 500 * SLT_INTERVAL, "blocked");
  note($sformatf("blocked: LOST %0d samples after the enable (alignment %0d, ramp to the handover speed %0d, time-out %0d)",
                 slt_samples[0] - slt_enabled_sample[0], sl.align_samples,
                 int'($ceil(sl.handover / sl.accel)), sl.timeout));
  check(slt_handovers[0] == 0, $sformatf("blocked: %0d handovers on a blocked rotor (modes%s)",
                                         slt_handovers[0], slt_mode_log[0]));
  slt_check_lost(0, SL_LOST_TIMEOUT, trips, skips, "blocked");
  slt_drive_on = 1'b0;
  bus_read(sl_addr(0, 8 + SL_ST_STATE), data);
  check(data[1:0] == 2'd1, $sformatf("blocked: SL_STATE %08h while restarted", data));
  slt_check_events(0, "blocked");
endtask

// an observer loss at speed: the rotor angle jumps half an electrical turn
task automatic test_sl_loss();
  axis_setup_t setup;
  sl_settings_t sl;
  logic [31:0] trips;
  logic [31:0] skips;
  real angle;
  int jump_sample;
  watchdog_limit = 1_500_000;
  slt_plant(0, 1'b1, 0.0, 0.0);
  setup = slt_axis_default(0);
  sl = slt_default();
  plant_set_angle(0, 0.4);
  slt_catch_at(0, setup, sl, slt_speed_of_emf(SLT_EMF_STEP), 1'b1, "loss catch");
  set_reference(0, 0.0, 0.1);
  slt_wait_samples(0, 60);
  bus_read(status_addr(0, ST_PROT_FIRST + 4), trips);
  bus_read(status_addr(0, ST_SCHED_FIRST + 6), skips);
  plant_settle();
  angle = g_axis[0].u_plant.angle + 0.5 / real'(SLT_POLES);
  plant_set_angle(0, angle);
  jump_sample = slt_samples[0];
  slt_wait_mode(0, 2'd3, 100 * SLT_INTERVAL, "loss");
  note($sformatf("loss: LOST %0d samples after the jump", slt_samples[0] - jump_sample));
  set_reference(0, 0.0, 0.0);
  slt_check_lost(0, SL_LOST_LOSS, trips, skips, "loss");

  // the rotor still spins, so the restart catches it again
  slt_wait_mode(0, 2'd2, (SLT_CATCH_SAMPLES + 50) * SLT_INTERVAL, "loss: caught after the re-arm");
  check(slt_handovers[0] == 2, $sformatf("loss: %0d handovers", slt_handovers[0]));
  slt_check_events(0, "loss");
endtask

`SID_TEST("sl_track", test_sl_track())
`SID_TEST("sl_mismatch", test_sl_mismatch())
`SID_TEST("sl_deadbeat_step", test_sl_deadbeat_step())
`SID_TEST("sl_pi_step", test_sl_pi_step())
`SID_TEST("sl_start", test_sl_start())
`SID_TEST("sl_catch", test_sl_catch())
`SID_TEST("sl_reverse", test_sl_reverse())
`SID_TEST("sl_blocked", test_sl_blocked())
`SID_TEST("sl_loss", test_sl_loss())
