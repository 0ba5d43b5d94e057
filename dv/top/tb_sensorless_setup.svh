// sensorless bench settings: the plant's machine, one sample per two carrier periods
localparam real SL_PI = 3.14159265358979323846;
localparam real SL_CYCLE = 2.5e-9;
localparam real SL_OMEGA_UNIT = 1099511627776.0;
localparam real SL_TURN = 4294967296.0;
localparam int SL_ROTOR_HISTORY = 8192;

// electrical angle error of every control job: the job's Park angle against the plant's
// rotor at the job's carrier point (its sample event less the event delay), in degrees
int sl_event_delay[NUM_AXES];
bit sl_frame_on[NUM_AXES];
bit sl_frame_observer_only[NUM_AXES];
real sl_rotor_history[NUM_AXES][SL_ROTOR_HISTORY];
longint sl_last_event[NUM_AXES];
int sl_frame_count[NUM_AXES];
real sl_frame_sum[NUM_AXES];
real sl_frame_square[NUM_AXES];
real sl_frame_worst[NUM_AXES];
real sl_frame_last[NUM_AXES];

// settings of the sensorless source and the observer, in engineering units: speeds in
// electrical turns per second, angles in electrical turns
typedef struct {
  real align_angle;
  int  align_samples;
  real target;
  real accel;
  real handover;
  real low;
  real step;
  int  timeout;
  real pole;
  real track_updates;
  int  valid_count;
  real err_limit;
  real speed_max;
  int  mag_min;
  int  mag_max;
} sl_settings_t;

function automatic sl_settings_t sl_default_settings();
  sl_settings_t sl;
  sl.align_angle = 0.0;
  sl.align_samples = 20;
  sl.target = 400.0;
  sl.accel = 10.0;
  sl.handover = 250.0;
  sl.low = 120.0;
  sl.step = 1.0 / 64.0;
  sl.timeout = 0;
  sl.pole = 0.5;
  sl.track_updates = 8.0;
  sl.valid_count = 8;
  sl.err_limit = 0.05;
  sl.speed_max = 0.0;
  sl.mag_min = 0;
  sl.mag_max = 0;
  return sl;
endfunction

// electrical turns per second in the angle unit's speed format
function automatic logic [31:0] sl_speed_word(input real turns_per_second);
  return 32'(sid_ref_pkg::omega_encode(turns_per_second * SL_CYCLE));
endfunction

function automatic real sl_speed_of(input logic [31:0] word);
  return real'($signed(word)) / SL_OMEGA_UNIT / SL_CYCLE;
endfunction

function automatic real sl_turns_of(input logic [31:0] angle);
  return real'(angle) / SL_TURN;
endfunction

function automatic real sl_wrap(input real turns);
  return turns - $floor(turns + 0.5);
endfunction

function automatic logic [PADDR_W-1:0] sl_addr(input int axis, input int word);
  return axis_addr(axis, AX_SL_BASE + 10'(4 * word));
endfunction

function automatic logic [PADDR_W-1:0] obs_addr(input int slot, input int word);
  return REG_OBS_BASE + PADDR_W'(slot * RES_STRIDE) + PADDR_W'(4 * word);
endfunction

function automatic logic [31:0] sl_ctrl(input bit enable);
  return (32'(enable) << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB)
      | (32'h1 << AX_CTRL_SENSORLESS);
endfunction

// sample interval in cycles of a synchronous setup
function automatic int sl_interval(input axis_setup_t setup);
  case (setup.sample_mode)
    SMP_BOTH: return setup.period;
    SMP_QUAD: return setup.period / 2;
    default:  return 2 * setup.period;
  endcase
endfunction

// the parameter set of a plant's machine in per unit, with the speed scale the observer needs
function automatic axis_setup_t sl_axis_setup(input int axis);
  axis_setup_t setup;
  real ld;
  real lq;
  setup = default_setup();
  case (axis)
    0: begin
      ld = g_axis[0].u_plant.inductance_d;
      lq = g_axis[0].u_plant.inductance_q;
    end
    1: begin
      ld = g_axis[1].u_plant.inductance_d;
      lq = g_axis[1].u_plant.inductance_q;
    end
    2: begin
      ld = g_axis[2].u_plant.inductance_d;
      lq = g_axis[2].u_plant.inductance_q;
    end
    default: begin
      ld = g_axis[3].u_plant.inductance_d;
      lq = g_axis[3].u_plant.inductance_q;
    end
  endcase
  setup = match_machine(setup, ld, lq);
  setup.ts = real'(sl_interval(setup)) * CYCLE_TIME / TIME_BASE;
  return setup;
endfunction

// observer gains of a set: a double error pole
function automatic logic [31:0] sl_g1_word(input axis_setup_t setup, input real pole);
  return coef_word(
      sid_obs_ref_pkg::obs_gain_g1(pole, setup.ts / setup.ld, setup.r * setup.ts / setup.ld));
endfunction

function automatic logic [31:0] sl_g2_word(input axis_setup_t setup, input real pole);
  return coef_word(sid_obs_ref_pkg::obs_gain_g2(pole, setup.ts / setup.ld));
endfunction

// sensorless configuration words
task automatic sl_write_words(input int axis, input sl_settings_t sl);
  logic [31:0] align;
  align = 32'(longint'($floor((sl.align_angle - $floor(sl.align_angle)) * 65536.0)) & 16'hffff) |
      (32'(sl.align_samples) << SL_ALIGN_SAMPLES_LSB);
  bus_write(sl_addr(axis, SL_CFG_ALIGN), align);
  bus_write(sl_addr(axis, SL_CFG_TARGET), sl_speed_word(sl.target));
  bus_write(sl_addr(axis, SL_CFG_ACCEL), sl_speed_word(sl.accel));

  // LOW is cleared first, so that no order of the two writes is refused
  bus_write(sl_addr(axis, SL_CFG_LOW), 32'h0);
  bus_write(sl_addr(axis, SL_CFG_HANDOVER), sl_speed_word(sl.handover));
  bus_write(sl_addr(axis, SL_CFG_LOW), sl_speed_word(sl.low));
  bus_write(sl_addr(axis, SL_CFG_STEP), 32'(longint'($floor(sl.step * SL_TURN + 0.5))));
  bus_write(sl_addr(axis, SL_CFG_TIMEOUT), 32'(sl.timeout));
endtask

// MAG_MIN of the EMF at a speed, in units of 2^-11 per unit; a slot whose EMF lies below it
// restarts at every update, so its loop does not wind up on the noise of a rotor that barely turns
function automatic int sl_mag_at(input axis_setup_t setup, input real turns_per_second);
  return int'($floor(2.0 * SL_PI * turns_per_second * TIME_BASE * setup.psi * 2048.0));
endfunction

// tracking loop and checks of the observer slot, one update per sample interval
task automatic sl_write_slot(input int slot, input sl_settings_t sl, input axis_setup_t setup);
  int interval;
  interval = sl_interval(setup);
  bus_write(obs_addr(slot, RES_CFG_KP), sid_obs_ref_pkg::obs_track_kp(sl.track_updates));
  bus_write(obs_addr(slot, RES_CFG_KI), sid_obs_ref_pkg::obs_track_ki(
            sl.track_updates, real'(interval)));
  bus_write(obs_addr(slot, RES_CFG_MAG), 32'(sl.mag_min) | (32'(sl.mag_max) << 16));
  bus_write(obs_addr(slot, RES_CFG_DC), 32'h0);
  bus_write(obs_addr(slot, RES_CFG_TRACK),
            32'(int'(sl.err_limit * 65536.0)) | (32'(sl.valid_count) << 16));
  bus_write(obs_addr(slot, RES_CFG_ACQ), 32'h0);
  bus_write(obs_addr(slot, RES_CFG_SPEED), sl.speed_max > 0.0 ? sl_speed_word(sl.speed_max
            ) : 32'h0);
endtask

// an axis made sensorless and left disabled: G1 and G2 join the set that setup_axis commits,
// the encoder cause carries the loss of the angle
task automatic sl_configure(input int axis, input axis_setup_t setup, input sl_settings_t sl);
  logic [31:0] prot;
  bus_write(shadow_addr(axis, PRM_OBS_G1), sl_g1_word(setup, sl.pole));
  bus_write(shadow_addr(axis, PRM_OBS_G2), sl_g2_word(setup, sl.pole));
  setup_axis(axis, setup);
  prot = 32'h0000_00ff | (32'h7 << CAUSE_DRV_FAULT0) | (32'h1 << CAUSE_CLK_MISSING)
      | (32'h1 << CAUSE_MISSED) | (32'h1 << CAUSE_GATE_CONFLICT) | (32'h1 << CAUSE_ENCODER);
  bus_write(cfg_addr(axis, CFG_PROT_FIRST + 0), prot);
  sl_write_words(axis, sl);
  sl_write_slot(axis, sl, setup);
  bus_write(axis_addr(axis, AX_CTRL), sl_ctrl(1'b0));
  sl_event_delay[axis] = setup.event_delay;
endtask

// G1 and G2 changed through a commit of the shadow set
task automatic sl_write_gains(input int axis, input axis_setup_t setup, input real pole);
  bus_write(shadow_addr(axis, PRM_OBS_G1), sl_g1_word(setup, pole));
  bus_write(shadow_addr(axis, PRM_OBS_G2), sl_g2_word(setup, pole));
  bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(axis);
endtask

// enable the configured axes and re-arm their protection; the re-arm restarts FORCED
task automatic sl_start(input int axis_mask);
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_RESTART);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) bus_write(axis_addr(axis, AX_CTRL), sl_ctrl(1'b1));
  end
  wait_cycles(16);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_REARM);
  end
endtask

task automatic sl_rearm(input int axis);
  bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_REARM);
endtask

// status reads
task automatic sl_read_status(input int axis, output logic [31:0] words[SL_STATUS_WORDS]);
  for (int word = 0; word < SL_STATUS_WORDS; word++) begin
    bus_read(sl_addr(axis, SL_CFG_WORDS + word), words[word]);
  end
endtask

task automatic sl_read_state(input int axis, output sid_sl_mode_e mode, output logic [31:0] state);
  bus_read(sl_addr(axis, SL_CFG_WORDS + SL_ST_STATE), state);
  mode = sid_sl_mode_e'(state[SL_STATE_MODE_LSB+:2]);
endtask

// words 8 to 14 of an observer slot: the resolver status words, then OBS_EMF
task automatic obs_read_status(input int slot, output logic [31:0] words[RES_STATUS_WORDS]);
  for (int word = 0; word < RES_STATUS_WORDS; word++) begin
    bus_read(obs_addr(slot, RES_STATUS_FIRST + word), words[word]);
  end
endtask

// e_alpha and e_beta of the slot's last entry, per unit
task automatic obs_read_emf(input int slot, output real e_alpha, output real e_beta);
  logic [31:0] word;
  bus_read(obs_addr(slot, RES_STATUS_FIRST + 6), word);
  e_alpha = from_q15(word[15:0]);
  e_beta  = from_q15(word[31:16]);
endtask

// poll SL_STATE until the mode is reached; returns the cycles waited, -1 when it is not
task automatic sl_wait_mode(input int axis, input sid_sl_mode_e mode, input int limit,
                            output int waited, input bit expect_reached = 1'b1);
  sid_sl_mode_e seen;
  logic [31:0] state;
  longint start;
  start = cycle;
  forever begin
    sl_read_state(axis, seen, state);
    if (seen == mode) begin
      waited = int'(cycle - start);
      return;
    end
    if (cycle - start > limit) break;
    wait_cycles(200);
  end
  waited = -1;
  if (expect_reached) begin
    check(1'b0, $sformatf(
          "axis %0d: mode %s not reached in %0d cycles (mode %s, state %08h)",
          axis,
          mode.name(),
          limit,
          seen.name(),
          state
          ));
  end
endtask

initial begin
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    sl_event_delay[axis] = 1500;
    sl_frame_on[axis] = 1'b0;
    sl_frame_observer_only[axis] = 1'b1;
    sl_last_event[axis] = -1;
    sl_frame_last[axis] = 0.0;
  end
end

function automatic real sl_rotor_electrical(input int axis);
  real turns;
  case (axis)
    0: turns = g_axis[0].angle * real'(g_axis[0].u_plant.pole_pairs);
    1: turns = g_axis[1].angle * real'(g_axis[1].u_plant.pole_pairs);
    2: turns = g_axis[2].angle * real'(g_axis[2].u_plant.pole_pairs);
    default: turns = g_axis[3].angle * real'(g_axis[3].u_plant.pole_pairs);
  endcase
  return turns - $floor(turns);
endfunction

// the electrical angle of the rotor at the carrier point of the last sample event
function automatic real sl_rotor_at_vertex(input int axis);
  longint at;
  at = sl_last_event[axis] - longint'(sl_event_delay[axis]);
  if (sl_last_event[axis] < 0 || at < 0 || cycle - at >= SL_ROTOR_HISTORY - 4) return -1.0;
  return sl_rotor_history[axis][at%SL_ROTOR_HISTORY];
endfunction

task automatic sl_frame_open(input int axis, input bit observer_only = 1'b1);
  sl_frame_count[axis] = 0;
  sl_frame_sum[axis] = 0.0;
  sl_frame_square[axis] = 0.0;
  sl_frame_worst[axis] = 0.0;
  sl_frame_observer_only[axis] = observer_only;
  sl_frame_on[axis] = 1'b1;
endtask

// mean, rms and worst error of the jobs since sl_frame_open, checked against a worst limit
task automatic sl_frame_close(input int axis, input real limit, input string label,
                              output real mean, output real rms, output real worst);
  sl_frame_on[axis] = 1'b0;
  mean = sl_frame_count[axis] > 0 ? sl_frame_sum[axis] / real'(sl_frame_count[axis]) : 0.0;
  rms = sl_frame_count[axis] > 0 ? $sqrt(sl_frame_square[axis] / real'(sl_frame_count[axis])) : 0.0;
  worst = sl_frame_worst[axis];
  note($sformatf(
       "%s: axis %0d: %0d jobs, electrical angle error mean %.3f rms %.3f worst %.3f degrees (limit %.2f)",
       label,
       axis,
       sl_frame_count[axis],
       mean,
       rms,
       worst,
       limit
       ));
  check(sl_frame_count[axis] >= 8, $sformatf(
        "%s: axis %0d: %0d jobs measured", label, axis, sl_frame_count[axis]));
  check(worst <= limit, $sformatf(
        "%s: axis %0d: angle error %.3f degrees, limit %.2f", label, axis, worst, limit));
endtask

always @(negedge clk) begin
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    sl_rotor_history[axis][cycle%SL_ROTOR_HISTORY] = sl_rotor_electrical(axis);
    if (u_dut.events.sample_event[axis] === 1'b1) sl_last_event[axis] = cycle;
  end
  if (u_dut.job.issue === 1'b1 && u_dut.job.kind == JOB_CONTROL) begin
    int  axis;
    real park;
    real rotor;
    real error;
    axis  = int'(u_dut.job.axis);
    rotor = sl_rotor_at_vertex(axis);
    if (sl_frame_on[axis] && rotor >= 0.0 && (!sl_frame_observer_only[axis]
        || u_dut.cfg.sl_status[axis][SL_ST_STATE][SL_STATE_MODE_LSB+:2] == SL_OBSERVER)) begin
      park = $atan2(real'(u_dut.job.sin_park), real'(u_dut.job.cos_park)) / (2.0 * SL_PI);
      error = 360.0 * sl_wrap(park - rotor);
      sl_frame_last[axis] = error;
      sl_frame_count[axis]++;
      sl_frame_sum[axis] += error;
      sl_frame_square[axis] += error * error;
      if (magnitude_of(error) > sl_frame_worst[axis]) sl_frame_worst[axis] = magnitude_of(error);
    end
  end
end

// the plant's speed moved toward a target at a rate, in electrical turns per second (and per
// second squared); the plant turns at a fixed speed meanwhile
bit sl_profile_on[NUM_AXES];
real sl_profile_target[NUM_AXES];
real sl_profile_rate[NUM_AXES];

initial begin
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    sl_profile_on[axis] = 1'b0;
    sl_profile_target[axis] = 0.0;
    sl_profile_rate[axis] = 0.0;
  end
end

function automatic real sl_profile_next(input real speed, input int axis, input int pole_pairs);
  real target;
  real step;
  target = sl_profile_target[axis] / real'(pole_pairs);
  step   = sl_profile_rate[axis] / real'(pole_pairs) * SL_CYCLE;
  if (speed < target) return (target - speed <= step) ? target : speed + step;
  if (speed > target) return (speed - target <= step) ? target : speed - step;
  return speed;
endfunction

// The profile steps 1 ps past the falling edge, because the monitors read the plant's speed at
// that edge.
always @(negedge clk) begin
  #(1ps);
  if (sl_profile_on[0])
    g_axis[0].u_plant.speed = sl_profile_next(
      g_axis[0].u_plant.speed, 0, g_axis[0].u_plant.pole_pairs
    );
  if (sl_profile_on[1])
    g_axis[1].u_plant.speed = sl_profile_next(
      g_axis[1].u_plant.speed, 1, g_axis[1].u_plant.pole_pairs
    );
  if (sl_profile_on[2])
    g_axis[2].u_plant.speed = sl_profile_next(
      g_axis[2].u_plant.speed, 2, g_axis[2].u_plant.pole_pairs
    );
  if (sl_profile_on[3])
    g_axis[3].u_plant.speed = sl_profile_next(
      g_axis[3].u_plant.speed, 3, g_axis[3].u_plant.pole_pairs
    );
end

task automatic sl_profile(input int axis, input real target, input real rate);
  sl_profile_target[axis] = target;
  sl_profile_rate[axis] = rate;
  sl_profile_on[axis] = 1'b1;
endtask

// the plant's electrical speed in turns per second
function automatic real sl_rotor_speed(input int axis);
  case (axis)
    0: return g_axis[0].u_plant.speed * real'(g_axis[0].u_plant.pole_pairs);
    1: return g_axis[1].u_plant.speed * real'(g_axis[1].u_plant.pole_pairs);
    2: return g_axis[2].u_plant.speed * real'(g_axis[2].u_plant.pole_pairs);
    default: return g_axis[3].u_plant.speed * real'(g_axis[3].u_plant.pole_pairs);
  endcase
endfunction

// wait until the plant's electrical speed has reached the profile's target
task automatic sl_profile_wait(input int axis, input int limit);
  longint start;
  real speed;
  start = cycle;
  forever begin
    plant_settle();
    speed = sl_rotor_speed(axis);
    if (magnitude_of(speed - sl_profile_target[axis]) < 1.0e-6 || cycle - start > limit) break;
    wait_cycles(100);
  end
  check(cycle - start <= limit, $sformatf(
        "axis %0d: plant speed %.1f, not at %.1f turns/s after %0d cycles",
        axis,
        speed,
        sl_profile_target[axis],
        limit
        ));
endtask
