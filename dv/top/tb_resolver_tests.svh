// resolver bench settings: 20 kHz excitation at the reset divider
localparam int RES_DIVIDER = 20;
localparam int RES_PERIOD_FAST = 20000;
localparam int RES_PERIOD_SLOW = 40000;
localparam int RES_OSR_FAST = 100;
localparam int RES_OSR_SLOW = 125;
localparam real RES_CYCLE = 2.5e-9;
localparam real RES_PI = 3.14159265358979323846;
localparam int RES_AMPL_FULL = 16'h7fff;
localparam real RES_AMPL_CLAMP = real'(16'h6666) / 32768.0;

// tracking loop of the bench: an alpha-beta filter, critically damped
localparam real RES_ALPHA = 0.5;
localparam real RES_BETA = 0.0858;

// targets
localparam real RES_TRACK_TARGET = 0.1;
localparam real RES_ACCEL_TARGET = 0.5;
localparam real RES_ACCEL = 10000.0;
localparam real RES_TOP_SPEED = 400.0;
localparam int RES_LONE_SERVICE = 44;
localparam int RES_COINCIDENT_SERVICE = 196;
localparam int RES_COINCIDENT_TARGET = 200;
localparam real RES_FRAME_TOLERANCE = 1.0;

// The front-end modulator passes its input two bit periods late (z^-2), so the windings seen
// in the bit stream at a stamp belong to the rotor two bit periods earlier. The excitation
// path is taken as one bit period of modulator delay plus half a bit of hold.
localparam int RES_FRONT_DELAY = 2 * RES_DIVIDER;
localparam int RES_EXC_DELAY = 3 * RES_DIVIDER / 2 + 1;

// lender words: capture delay 8, missing clock after 8 ticks, lock fault after 3 losses,
// stuck bit after 64 equal bits
localparam logic [31:0] RES_LENDER_LIMIT = 32'd8 | (32'd3 << 8) | (32'd64 << 16);

localparam int RES_HISTORY = 16384;

function automatic logic [PADDR_W-1:0] res_addr(input int r, input int word);
  return REG_RES_BASE + PADDR_W'(r * RES_STRIDE) + PADDR_W'(4 * word);
endfunction

function automatic real res_wrap(input real turns);
  return turns - $floor(turns + 0.5);
endfunction

function automatic real res_turns_of(input real x, input real y);
  real turns;
  turns = $atan2(y, x) / (2.0 * RES_PI);
  return turns - $floor(turns);
endfunction

// model access by resolver; generate scopes need constant indices
`define RES_MODEL(R, ACTION) \
  case (R) \
    0: g_resolver[0].u_model.ACTION; \
    1: g_resolver[1].u_model.ACTION; \
    2: g_resolver[2].u_model.ACTION; \
    3: g_resolver[3].u_model.ACTION; \
    4: g_resolver[4].u_model.ACTION; \
    5: g_resolver[5].u_model.ACTION; \
    6: g_resolver[6].u_model.ACTION; \
    default: g_resolver[7].u_model.ACTION; \
  endcase

function automatic real res_model_turns(input int r);
  case (r)
    0: return g_resolver[0].u_model.turns();
    1: return g_resolver[1].u_model.turns();
    2: return g_resolver[2].u_model.turns();
    3: return g_resolver[3].u_model.turns();
    4: return g_resolver[4].u_model.turns();
    5: return g_resolver[5].u_model.turns();
    6: return g_resolver[6].u_model.turns();
    default: return g_resolver[7].u_model.turns();
  endcase
endfunction

// resolver settings as the tests keep them
int res_pole_pairs[NUM_RES];
int res_phase[NUM_RES];
real res_ratio[NUM_RES];

initial begin
  for (int r = 0; r < NUM_RES; r++) begin
    res_pole_pairs[r] = 1;
    res_phase[r] = 0;
    res_ratio[r] = 0.5;
  end
end

// a resolver on the rotor of a plant, with its winding phase in cycles
task automatic res_model_on(input int r, input int rotor, input int pairs, input real angle_offset,
                            input int phase);
  plant_settle();
  resolver_rotor[r] = rotor;
  res_pole_pairs[r] = pairs;
  res_phase[r] = phase;
  `RES_MODEL(r, pole_pairs = pairs)
  `RES_MODEL(r, offset = angle_offset)
  `RES_MODEL(r, phase_cycles = phase)
  `RES_MODEL(r, ratio = res_ratio[r])
  `RES_MODEL(r, design_filter())
  `RES_MODEL(r, clear())
  `RES_MODEL(r, active = 1'b1)
endtask

task automatic res_open(input int r, input int winding, input bit state, input real level = 0.9);
  plant_settle();
  `RES_MODEL(r, open_level = level)
  `RES_MODEL(r, open(winding, state))
endtask

task automatic res_stick(input int r, input int winding, input int value);
  plant_settle();
  `RES_MODEL(r, stick(winding, value))
endtask

task automatic res_lose_excitation(input int r, input bit state);
  plant_settle();
  `RES_MODEL(r, exc_lost = state)
endtask

// sinc3 gain on the carrier, the window centred on its peak
function automatic real res_window(input int osr, input int divider, input int period);
  real taps[];
  real once[];
  real sum;
  real weighted;
  real centre;
  int length;
  once = new[2 * osr - 1];
  foreach (once[k]) once[k] = 0.0;
  for (int i = 0; i < osr; i++) for (int j = 0; j < osr; j++) once[i+j] += 1.0;
  length = 3 * osr - 2;
  taps   = new[length];
  foreach (taps[k]) taps[k] = 0.0;
  for (int i = 0; i < 2 * osr - 1; i++) for (int j = 0; j < osr; j++) taps[i+j] += once[i];
  centre = real'(length - 1) / 2.0;
  sum = 0.0;
  weighted = 0.0;
  for (int k = 0; k < length; k++) begin
    sum += taps[k];
    weighted += taps[k] * $cos(2.0 * RES_PI * (real'(k) - centre) * real'(divider) / real'(period));
  end
  return weighted / sum;
endfunction

// phase delay D of a resolver: excitation path, reconstruction filter, winding phase and the
// front-end modulator
task automatic res_delay(input int r, input int period, output int delay, output real gain);
  real lag;
  real frequency;
  frequency = 1.0 / (real'(period) * RES_CYCLE);
  `RES_MODEL(r, filter_response(frequency, gain, lag))
  delay = int'($floor(lag + 0.5)) + res_phase[r] + RES_EXC_DELAY + RES_FRONT_DELAY;
endtask

// magnitude M that a healthy resolver gives, from the bench's own figures
task automatic res_expected_mag(input int r, input int period, input int osr, input real ampl,
                                output real magnitude);
  int  delay;
  real gain;
  res_delay(r, period, delay, gain);
  magnitude = res_ratio[r] * ampl * gain * res_window(osr, RES_DIVIDER, period) *
      $pow(real'(osr), 3.0) / 2.0;
endtask

// the excitation set: one period, one OSR for every resolver, each resolver's own D
task automatic res_write_set(input int period, input int osr, input int ampl, input bit wait_apply);
  logic [31:0] data;
  int waited;
  bus_write(REG_RES_PERIOD, 32'(period));
  for (int r = 0; r < NUM_RES; r++) begin
    int  delay;
    real gain;
    res_delay(r, period, delay, gain);
    bus_write(REG_RES_SET_BASE + PADDR_W'(4 * r), 32'(osr) | (32'(delay) << RES_SET_DELAY_LSB));
  end
  bus_write(REG_RES_AMPL, 32'(ampl));
  bus_write(REG_RES_CMD, 32'h1 << RES_CMD_COMMIT);
  if (!wait_apply) return;
  waited = 0;
  forever begin
    bus_read(REG_RES_CMD, data);
    if (!data[RES_CMD_COMMIT]) break;
    wait_cycles(50);
    waited += 52;
    if (waited > 2 * RES_PERIOD_SLOW + 1000) begin
      check(1'b0, "excitation commit still pending after two periods");
      break;
    end
  end
endtask

// tracking gains for one update every half period, and the checks
int res_mag_high = 2;

// The DC check also sees the rotation between the two peaks, about A pi f_rotor / f_exc at
// the top speed, so its limit is set well above that (23 units at 400 turns/s and 20 kHz,
// 66 at 300 turns/s and 10 kHz with OSR 125).
task automatic res_write_block(input int r, input int period, input int mag_nominal);
  int kp_shift;
  int ki_shift;
  real ki;
  longint ki_mant;
  kp_shift = 0;
  ki = RES_BETA / (real'(period) / 2.0) * $pow(2.0, 24.0);
  ki_shift = 0;
  while (ki * $pow(2.0, real'(ki_shift + 1)) < 32768.0 && ki_shift < 31) ki_shift++;
  ki_mant = longint'($floor(ki * $pow(2.0, real'(ki_shift)) + 0.5));
  bus_write(res_addr(r, RES_CFG_KP), 32'(int'(RES_ALPHA * 65536.0)) | (32'(kp_shift) << 16));
  bus_write(res_addr(r, RES_CFG_KI), 32'(ki_mant) | (32'(ki_shift) << 16));
  bus_write(res_addr(r, RES_CFG_MAG),
            32'(mag_nominal / 3) | (32'(res_mag_high * mag_nominal) << 16));
  bus_write(res_addr(r, RES_CFG_DC), 32'd160 | (32'h1 << RES_DC_RAIL_CHECK));
  bus_write(res_addr(r, RES_CFG_TRACK), 32'd1311 | (32'd8 << 16));
  bus_write(res_addr(r, RES_CFG_ACQ), 32'd0);
  // 2000 turns per second in 2^-40 turn per cycle
  bus_write(res_addr(r, RES_CFG_SPEED), 32'(longint'(2000.0 * RES_CYCLE * $pow(2.0, 40.0))));
endtask

// a lending axis with the channels of the given pairs enabled
task automatic res_lend(input int lender, input logic [1:0] pairs);
  logic [3:0] channels;
  channels = {{2{pairs[1]}}, {2{pairs[0]}}};
  plant_settle();
  lent_pins[lender] = 1'b1;
  bus_write(cfg_addr(lender, CFG_SDM_FIRST + 1), {4{8'd8}});
  bus_write(cfg_addr(lender, CFG_SDM_FIRST + 2), RES_LENDER_LIMIT);
  bus_write(axis_addr(lender, AX_CTRL),
            (32'h1 << AX_CTRL_LEND) | (32'(channels) << AX_CTRL_CH_EN_LSB));
endtask

function automatic logic [31:0] res_ctrl(input int r, input bit enable);
  return (32'(enable) << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB)
      | (32'h1 << AX_CTRL_RES_SOURCE) | (32'(r / 2) << AX_CTRL_LENDER_LSB)
      | (32'(r % 2) << AX_CTRL_PAIR);
endfunction

// angle words of a motor axis on a resolver: motor to resolver pole pairs, and the
// electrical angle at resolver angle 0; the plants have four pole pairs
task automatic res_axis_angle(input int axis, input int r, input real resolver_offset);
  int  ratio;
  real offset;
  ratio  = 4 / res_pole_pairs[r];
  offset = -real'(ratio) * resolver_offset;
  offset = offset - $floor(offset);
  bus_write(cfg_addr(axis, CFG_ENC_FIRST + 1), 32'(ratio));
  bus_write(cfg_addr(axis, CFG_ENC_FIRST + 2), 32'(longint'($floor(offset * 4294967296.0))));
endtask

task automatic res_wait_valid(input logic [NUM_RES-1:0] mask, input int limit, input string label);
  int waited;
  waited = 0;
  while ((u_dut.res.angle_valid & mask) !== mask && waited <= limit) begin
    wait_cycles(100);
    waited += 100;
  end
  check((u_dut.res.angle_valid & mask) === mask, $sformatf(
        "%s: resolvers %02h not valid after %0d cycles (valid %02h)",
        label,
        mask,
        limit,
        u_dut.res.angle_valid
        ));
endtask

// the excitation pins: 0 from the cycle after a reset edge or after every resolver is off
bit res_pins_on = 1'b0;
int res_pin_errors = 0;
logic res_rst_q = 1'b0;
logic [NUM_RES-1:0] res_on_q = '0;

always @(negedge clk) begin
  if (res_pins_on && (res_rst_q !== 1'b1 || res_on_q == '0)
      && (res_exc !== 1'b0 || res_exc_en !== 1'b0)) begin
    res_pin_errors++;
    if (res_pin_errors <= 5) begin
      check(1'b0, $sformatf(
            "excitation pins %b%b with reset %b and resolvers on %02h before",
            res_exc_en,
            res_exc,
            res_rst_q,
            res_on_q
            ));
    end
  end
  res_rst_q = rst_n;
  res_on_q  = u_dut.cfg.res_on;
end

// fundamental of the excitation bit stream, against the phase counter the specification
// gives: X = 0 in the first running cycle, X = floor(P/4) in the cycle after an apply
bit res_exc_measure = 1'b0;
real res_exc_ss;
real res_exc_cc;
longint res_exc_count;
longint res_exc_origin = 0;
int res_exc_period = RES_PERIOD_RESET;
logic res_exc_en_q = 1'b0;
bit res_apply_q = 1'b0;
int res_applies = 0;

always @(negedge clk) begin
  if (res_apply_q) begin
    res_exc_period = int'(u_dut.cfg.res_period);
    res_exc_origin = cycle - longint'(res_exc_period / 4);
  end
  if (res_exc_en === 1'b1 && res_exc_en_q !== 1'b1) begin
    res_exc_origin = cycle;
    res_exc_period = int'(u_dut.cfg.res_period);
  end
  if (res_exc_measure && res_exc_en === 1'b1) begin
    real phase;
    real bit_value;
    phase = 2.0 * RES_PI * real'((cycle - res_exc_origin) % res_exc_period) / real'(res_exc_period);
    bit_value = res_exc === 1'b1 ? 1.0 : -1.0;
    res_exc_ss += bit_value * $sin(phase);
    res_exc_cc += bit_value * $cos(phase);
    res_exc_count++;
  end
  res_exc_en_q = res_exc_en;
  res_apply_q  = rst_n === 1'b1 && u_dut.cfg.res_apply === 1'b1;
  if (res_apply_q) res_applies++;
end

task automatic res_exc_open();
  res_exc_ss = 0.0;
  res_exc_cc = 0.0;
  res_exc_count = 0;
  res_exc_measure = 1'b1;
endtask

task automatic res_exc_close(input real ampl, input string label);
  real amplitude;
  real lag;
  res_exc_measure = 1'b0;
  amplitude = 2.0 * $sqrt(res_exc_ss * res_exc_ss + res_exc_cc * res_exc_cc) / real'(res_exc_count);
  lag = -$atan2(res_exc_cc, res_exc_ss) * real'(res_exc_period) / (2.0 * RES_PI);
  note($sformatf(
       "%s: excitation fundamental %.4f of full scale (AMPL %.4f), %.1f cycles behind sin(2 pi X / P) over %0d cycles",
       label,
       amplitude,
       ampl,
       lag,
       res_exc_count
       ));
  check(amplitude > ampl - 0.01 && amplitude < ampl + 0.01, $sformatf(
        "%s: excitation amplitude %.4f, AMPL %.4f", label, amplitude, ampl));
  check(lag > -1.0 && lag < real'(4 * RES_DIVIDER), $sformatf(
        "%s: excitation %.1f cycles off the phase counter", label, lag));
endtask

// tracking: the rotor angle per cycle, and every update's angle against it at its stamp
real res_history[NUM_RES][RES_HISTORY];
bit res_watch[NUM_RES];
longint res_watch_from[NUM_RES];
bit res_measure[NUM_RES];
int res_measured[NUM_RES];
real res_worst[NUM_RES];
real res_square[NUM_RES];
real res_last_error[NUM_RES];
int res_updates[NUM_RES];
int res_wraps[NUM_RES];
logic [31:0] res_last_angle[NUM_RES];
bit res_angle_seen[NUM_RES];
int res_valid_drops[NUM_RES];
int res_fault_events[NUM_RES];
logic [RES_FAULT_W-1:0] res_fault_bits[NUM_RES];
logic [NUM_RES-1:0] res_valid_q = '0;

// service of every res.valid: queued per resolver, an update takes the oldest settled one
longint res_valid_at[NUM_RES][$];
bit res_valid_settled[NUM_RES][$];
int res_service_worst;
int res_service_bound = RES_COINCIDENT_SERVICE;
int res_service_late;
int res_skips;
int res_orphans;
int res_coincident_marks;

initial begin
  for (int r = 0; r < NUM_RES; r++) begin
    res_watch[r] = 1'b0;
    res_measure[r] = 1'b0;
    res_watch_from[r] = 0;
    res_angle_seen[r] = 1'b0;
    res_last_angle[r] = '0;
  end
end

task automatic res_track_clear();
  for (int r = 0; r < NUM_RES; r++) begin
    res_measured[r] = 0;
    res_worst[r] = 0.0;
    res_square[r] = 0.0;
    res_updates[r] = 0;
    res_wraps[r] = 0;
    res_angle_seen[r] = 1'b0;
    res_valid_drops[r] = 0;
    res_fault_events[r] = 0;
    res_fault_bits[r] = '0;
    res_valid_at[r].delete();
    res_valid_settled[r].delete();
  end
  res_service_worst = 0;
  res_service_late = 0;
  res_skips = 0;
  res_orphans = 0;
  res_coincident_marks = 0;
endtask

task automatic res_watch_on(input int r);
  res_watch_from[r] = cycle + 2;
  res_watch[r] = 1'b1;
endtask

always @(negedge clk) begin
  for (int r = 0; r < NUM_RES; r++) begin
    if (res_watch[r]) res_history[r][cycle%RES_HISTORY] = res_model_turns(r);
  end

  if (rst_n !== 1'b1) begin
    for (int r = 0; r < NUM_RES; r++) begin
      res_valid_at[r].delete();
      res_valid_settled[r].delete();
    end
  end else begin
    for (int r = 0; r < NUM_RES; r++) begin
      if (u_dut.res.valid[r] === 1'b1 && u_dut.cfg.res_on[r] === 1'b1) begin
        res_valid_at[r].push_back(cycle);
        res_valid_settled[r].push_back(u_dut.res.settled[r] === 1'b1);
      end
      if (u_dut.cfg.res_on[r] !== 1'b1) begin
        res_valid_at[r].delete();
        res_valid_settled[r].delete();
      end
      if (u_dut.cfg.evt_res_fault[r] !== '0) begin
        res_fault_events[r]++;
        res_fault_bits[r] |= u_dut.cfg.evt_res_fault[r];
      end
      if (res_valid_q[r] && u_dut.res.angle_valid[r] !== 1'b1 && res_measure[r]) begin
        res_valid_drops[r]++;
      end
    end

    if ($countones(u_dut.res.valid) >= 4) res_coincident_marks++;

    if (u_dut.res.update_valid === 1'b1 && u_dut.res.update_obs !== 1'b1) begin
      int r;
      longint stamp;
      real error;
      bit served;
      r = int'(u_dut.res.update_res);
      res_updates[r]++;

      // the oldest waiting sample that is settled; the unsettled ones before it were skips
      served = 1'b0;
      while (res_valid_at[r].size() > 0 && !served) begin
        longint at;
        bit settled;
        at = res_valid_at[r].pop_front();
        settled = res_valid_settled[r].pop_front();
        if (!settled) begin
          res_skips++;
          continue;
        end
        served = 1'b1;
        if (int'(cycle - at) > res_service_worst) res_service_worst = int'(cycle - at);
        if (int'(cycle - at) > res_service_bound) begin
          res_service_late++;
          if (res_service_late <= 5) begin
            check(1'b0, $sformatf(
                  "resolver %0d: update %0d cycles after its res.valid (bound %0d)",
                  r,
                  cycle - at,
                  res_service_bound
                  ));
          end
        end
      end
      if (!served) begin
        res_orphans++;
        if (res_orphans <= 5)
          check(1'b0, $sformatf("resolver %0d: update without a settled res.valid", r));
      end

      if (res_watch[r] && res_angle_seen[r]) begin
        if (res_last_angle[r][31:30] == 2'b11 && u_dut.res.update_angle[31:30] == 2'b00)
          res_wraps[r]++;
        if (res_last_angle[r][31:30] == 2'b00 && u_dut.res.update_angle[31:30] == 2'b11)
          res_wraps[r]++;
      end
      res_last_angle[r] = u_dut.res.update_angle;
      res_angle_seen[r] = 1'b1;

      stamp = cycle - longint'(u_dut.res.update_age) - RES_FRONT_DELAY;
      if (res_watch[r] && stamp >= res_watch_from[r] && cycle - stamp < RES_HISTORY - 4) begin
        error = 360.0 * res_wrap(
            real'(u_dut.res.update_angle) / 4294967296.0 - res_history[r][stamp%RES_HISTORY]);
        res_last_error[r] = error;
        if (res_measure[r]) begin
          res_measured[r]++;
          res_square[r] += error * error;
          if (magnitude_of(error) > res_worst[r]) res_worst[r] = magnitude_of(error);
        end
        if (jsb_verbose) begin
          $display("%t resolver %0d: angle %.5f rotor %.5f error %.4f deg age %0d", $realtime, r,
                   real'(u_dut.res.update_angle) / 4294967296.0, res_wrap(
                   res_history[r][stamp%RES_HISTORY]), error, u_dut.res.update_age);
        end
      end
    end
  end
  res_valid_q = u_dut.res.angle_valid;
end

task automatic res_report(input int r, input real limit, input string label);
  real rms;
  rms = res_measured[r] > 0 ? $sqrt(res_square[r] / real'(res_measured[r])) : 0.0;
  note($sformatf(
       "%s: resolver %0d: %0d updates measured, angle error worst %.4f rms %.4f degrees (target %.2f), %0d wraps",
       label,
       r,
       res_measured[r],
       res_worst[r],
       rms,
       limit,
       res_wraps[r]
       ));
  check(res_measured[r] >= 8, $sformatf(
        "%s: resolver %0d: %0d updates measured", label, r, res_measured[r]));
  check(res_worst[r] <= limit, $sformatf(
        "%s: resolver %0d: angle error %.4f degrees", label, r, res_worst[r]));
  check(res_valid_drops[r] == 0, $sformatf(
        "%s: resolver %0d lost VALID %0d times", label, r, res_valid_drops[r]));
endtask

task automatic res_measure_window(input logic [NUM_RES-1:0] mask, input int cycles);
  for (int r = 0; r < NUM_RES; r++) begin
    if (!mask[r]) continue;
    res_measured[r] = 0;
    res_worst[r] = 0.0;
    res_square[r] = 0.0;
    res_valid_drops[r] = 0;
    res_wraps[r] = 0;
    res_measure[r] = 1'b1;
  end
  wait_cycles(cycles);
  for (int r = 0; r < NUM_RES; r++) if (mask[r]) res_measure[r] = 1'b0;
endtask

// plant speed ramp, written at the falling edge where the plant does not step
bit  res_ramp_on = 1'b0;
int  res_ramp_axis = 0;
real res_ramp_rate = 0.0;

always @(negedge clk) begin
  if (res_ramp_on) begin
    case (res_ramp_axis)
      0: g_axis[0].u_plant.speed += res_ramp_rate * RES_CYCLE;
      1: g_axis[1].u_plant.speed += res_ramp_rate * RES_CYCLE;
      2: g_axis[2].u_plant.speed += res_ramp_rate * RES_CYCLE;
      default: g_axis[3].u_plant.speed += res_ramp_rate * RES_CYCLE;
    endcase
  end
end

// An axis waiting for its angle: evt_skipped pulses and moves of the run of events without a
// job, counted from a start until the first control job of the axis issues.
localparam int RES_SCHED_SKIPPED = 2;
localparam int RES_SCHED_GATE_SKIPS = 6;

bit res_gate_watch[NUM_AXES];
int res_gate_pulses[NUM_AXES];
int res_gate_run_moves[NUM_AXES];
logic [15:0] res_gate_run[NUM_AXES];
logic [31:0] res_gate_end_skipped[NUM_AXES];
logic [31:0] res_gate_end_gate[NUM_AXES];

initial begin
  for (int axis = 0; axis < NUM_AXES; axis++) res_gate_watch[axis] = 1'b0;
end

task automatic res_gate_watch_start(input int axis);
  res_gate_pulses[axis] = 0;
  res_gate_run_moves[axis] = 0;
  res_gate_run[axis] = u_dut.cfg.sched_status[axis][RES_SCHED_SKIPPED][31:16];
  res_gate_watch[axis] = 1'b1;
endtask

always @(negedge clk) begin
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!res_gate_watch[axis]) continue;
    if (rst_n !== 1'b1 || (u_dut.job.issue === 1'b1 && u_dut.job.kind == JOB_CONTROL
        && int'(u_dut.job.axis) == axis)) begin
      res_gate_end_skipped[axis] = u_dut.cfg.sched_status[axis][RES_SCHED_SKIPPED];
      res_gate_end_gate[axis] = u_dut.cfg.sched_status[axis][RES_SCHED_GATE_SKIPS];
      res_gate_watch[axis] = 1'b0;
    end else begin
      if (u_dut.cfg.evt_skipped[axis] === 1'b1) res_gate_pulses[axis]++;
      if (u_dut.cfg.sched_status[axis][RES_SCHED_SKIPPED][31:16] !== res_gate_run[axis]) begin
        res_gate_run_moves[axis]++;
        res_gate_run[axis] = u_dut.cfg.sched_status[axis][RES_SCHED_SKIPPED][31:16];
      end
    end
  end
end

// falls of each resolver's fault level while it stays on
int res_level_falls[NUM_RES];
logic [NUM_RES-1:0] res_level_q = '0;

initial begin
  for (int r = 0; r < NUM_RES; r++) res_level_falls[r] = 0;
end

always @(negedge clk) begin
  for (int r = 0; r < NUM_RES; r++) begin
    if (res_level_q[r] && u_dut.res.fault[r] !== 1'b1 && u_dut.cfg.res_on[r] === 1'b1) begin
      res_level_falls[r]++;
    end
  end
  res_level_q = rst_n === 1'b1 ? u_dut.res.fault : '0;
end

// motor axes on resolvers: gates held all-off until the first job after VALID, jobs only
// while VALID, and the Park angle of every job against the rotor
bit res_hold_on[NUM_AXES];
bit res_frame_on[NUM_AXES];
int res_hold_gates[NUM_AXES];
int res_invalid_jobs[NUM_AXES];
longint res_valid_since[NUM_AXES];
longint res_invalid_since[NUM_AXES];
longint res_first_job[NUM_AXES];
longint res_last_event[NUM_AXES];
int res_frame_checks[NUM_AXES];
real res_frame_worst[NUM_AXES];
int res_event_delay[NUM_AXES];
real res_rotor_history[NUM_AXES][8192];
longint res_trip_at[NUM_AXES];
int res_trips[NUM_AXES];
logic [NUM_AXES-1:0] res_tripped_q = '0;

initial begin
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    res_hold_on[axis] = 1'b0;
    res_frame_on[axis] = 1'b0;
    res_event_delay[axis] = 1500;
    res_valid_since[axis] = -1;
    res_invalid_since[axis] = -1;
    res_trip_at[axis] = -1;
    res_trips[axis] = 0;
    res_hold_gates[axis] = 0;
    res_invalid_jobs[axis] = 0;
    res_frame_checks[axis] = 0;
    res_frame_worst[axis] = 0.0;
    res_first_job[axis] = -1;
    res_last_event[axis] = -1;
  end
end

task automatic res_hold(input int axis);
  res_first_job[axis] = -1;
  res_hold_on[axis]   = 1'b1;
endtask

always @(negedge clk) begin
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    res_rotor_history[axis][cycle%8192] = rotor_turns(axis);
    if (u_dut.angle.valid[axis] === 1'b1) begin
      if (res_valid_since[axis] < 0) res_valid_since[axis] = cycle;
      res_invalid_since[axis] = -1;
    end else begin
      if (res_invalid_since[axis] < 0) res_invalid_since[axis] = cycle;
      res_valid_since[axis] = -1;
    end
    if (u_dut.events.sample_event[axis] === 1'b1) res_last_event[axis] = cycle;
    if (u_dut.trip.tripped[axis] === 1'b1 && res_tripped_q[axis] !== 1'b1) begin
      res_trip_at[axis] = cycle;
      res_trips[axis]++;
    end

    if (res_hold_on[axis] && gate[GATES_PER_AXIS*axis+:GATES_PER_AXIS] !== '0) begin
      res_hold_gates[axis]++;
      if (res_hold_gates[axis] == 1) begin
        check(1'b0, $sformatf(
              "axis %0d: gates %06b before the first job on a valid resolver",
              axis,
              gate[GATES_PER_AXIS*axis+:GATES_PER_AXIS]
              ));
      end
    end

    if (u_dut.job.issue === 1'b1 && u_dut.job.kind == JOB_CONTROL && int'(u_dut.job.axis) == axis
        && (res_hold_on[axis] || res_frame_on[axis])) begin
      // the slot was checked at least two cycles before its issue
      if (res_invalid_since[axis] >= 0 && cycle - res_invalid_since[axis] > 3) begin
        res_invalid_jobs[axis]++;
        check(1'b0, $sformatf(
              "axis %0d: job issued with the resolver angle invalid since cycle %0d",
              axis,
              res_invalid_since[axis]
              ));
      end else begin
        // a hold job drives no gate, so the hold ends with the first job that can
        if (res_hold_on[axis] && u_dut.job.hold !== 1'b1) begin
          res_first_job[axis] = cycle;
          res_hold_on[axis]   = 1'b0;
        end
        if (res_last_event[axis] >= 0 && cycle - res_last_event[axis] + res_event_delay[axis] < 8000)
        begin
          real park;
          real rotor;
          real error;
          park  = res_turns_of(real'(u_dut.job.cos_park), real'(u_dut.job.sin_park));
          rotor = 4.0 * res_rotor_history[axis][(res_last_event[axis]-res_event_delay[axis])%8192];
          rotor = rotor - $floor(rotor);
          error = 360.0 * magnitude_of(res_wrap(park - rotor));
          res_frame_checks[axis]++;
          if (error > res_frame_worst[axis]) res_frame_worst[axis] = error;
          if (error > RES_FRAME_TOLERANCE) begin
            check(1'b0, $sformatf(
                  "axis %0d: job Park angle %.5f, rotor %.5f electrical turns at its carrier point (%.3f degrees)",
                  axis,
                  park,
                  rotor,
                  error
                  ));
          end
        end
      end
    end
  end
  res_tripped_q = u_dut.trip.tripped;
end

// event trace of axis 0 for +res_trace
bit res_trace = $test$plusargs("res_trace");
logic [5:0] res_trace_gates = '0;
logic res_trace_valid = 1'b0;
logic res_trace_tripped = 1'b0;
logic res_trace_level = 1'b0;
int res_trace_after = 0;

always @(negedge clk) begin
  if (res_trace) begin
    if (u_dut.job.issue === 1'b1 && u_dut.job.axis == 0)
      $display(
          "%0d trace: job kind %0d hold %0b init %0b restart %0b",
          cycle,
          u_dut.job.kind,
          u_dut.job.hold,
          u_dut.job.init,
          u_dut.job.restart
      );
    if (u_dut.events.compares_ready[0] === 1'b1) $display("%0d trace: compares ready", cycle);
    if (u_dut.angle.valid[0] !== res_trace_valid)
      $display("%0d trace: angle valid %b", cycle, u_dut.angle.valid[0]);
    if (u_dut.trip.tripped[0] !== res_trace_tripped)
      $display("%0d trace: tripped %b", cycle, u_dut.trip.tripped[0]);
    if (u_dut.trip.released[0] === 1'b1) $display("%0d trace: released", cycle);
    if (u_dut.cfg.rearm[0] === 1'b1) $display("%0d trace: rearm", cycle);
    if (gate[5:0] !== res_trace_gates) $display("%0d trace: gates %06b", cycle, gate[5:0]);
    if (u_dut.res.update_valid === 1'b1 && u_dut.res.update_obs !== 1'b1
        && u_dut.res.update_res == 6)
      $display(
          "%0d trace: update angle %08h age %0d",
          cycle,
          u_dut.res.update_angle,
          u_dut.res.update_age
      );
    if (u_dut.cfg.evt_res_fault[6] !== '0)
      $display("%0d trace: fault event %02h", cycle, u_dut.cfg.evt_res_fault[6]);
    if (u_dut.res.fault[6] !== res_trace_level)
      $display("%0d trace: fault level %b", cycle, u_dut.res.fault[6]);
    res_trace_level = u_dut.res.fault[6];
    if (rst_n !== 1'b1 || res_trace_after > 0) begin
      $display(
          "%0d trace: rst %b res_on %02h res_state %08h exc %b%b en_res %b psel %b penable %b paddr %04h",
          cycle, rst_n, u_dut.cfg.res_on, u_dut.cfg.res_state, res_exc_en, res_exc,
          u_dut.pm.en_res, psel, penable, paddr);
      res_trace_after = rst_n !== 1'b1 ? 4 : res_trace_after - 1;
    end
    res_trace_gates   = gate[5:0];
    res_trace_valid   = u_dut.angle.valid[0];
    res_trace_tripped = u_dut.trip.tripped[0];
  end
end

// bring-up of motor axes on their resolvers: parameter sets, angle words, the encoder cause
// of protection, then enable and re-arm once the resolvers are valid
task automatic res_axes_setup(input int axis_mask, input axis_setup_t setups[NUM_AXES],
                              input int resolver_of[NUM_AXES], input bit score);
  logic [31:0] prot;
  loop_prologue(score ? axis_mask : 0);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!axis_mask[axis]) continue;
    setup_axis(axis, setups[axis]);
    res_axis_angle(axis, resolver_of[axis], 0.0);
    prot = 32'h0000_00ff | (32'h7 << CAUSE_DRV_FAULT0) | (32'h1 << CAUSE_CLK_MISSING)
        | (32'h1 << CAUSE_MISSED) | (32'h1 << CAUSE_GATE_CONFLICT) | (32'h1 << CAUSE_ENCODER);
    bus_write(cfg_addr(axis, CFG_PROT_FIRST + 0), prot);
    res_event_delay[axis] = setups[axis].event_delay;
  end
endtask

task automatic res_axes_start(input int axis_mask, input int resolver_of[NUM_AXES],
                              input bit wait_gates);
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_RESTART);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!axis_mask[axis]) continue;
    bus_write(axis_addr(axis, AX_CTRL), res_ctrl(resolver_of[axis], 1'b0));
    bus_write(axis_addr(axis, AX_CTRL), res_ctrl(resolver_of[axis], 1'b1));
  end
  wait_cycles(16);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) begin
      res_hold(axis);
      res_frame_on[axis] = 1'b1;
      bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_REARM);
    end
  end
  ->monitor_go;
  if (!wait_gates) return;
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) wait_running(axis, 60000);
  end
endtask

// resolvers of a lender mask turned on at the fast excitation, each on the plant of the same
// index modulo four, with its block written
task automatic res_resolvers_on(input logic [NUM_AXES-1:0] lenders, input logic [1:0] pairs,
                                input int period, input int osr);
  real magnitude;
  res_pins_on = 1'b1;
  res_track_clear();
  bus_write(REG_SDM_DIV, 32'(RES_DIVIDER));
  for (int lender = 0; lender < NUM_AXES; lender++) begin
    if (!lenders[lender]) continue;
    for (int pair = 0; pair < PAIRS_PER_AXIS; pair++) begin
      int r;
      r = PAIRS_PER_AXIS * lender + pair;
      if (!pairs[pair]) continue;
      if (res_model_active(r)) continue;
      res_model_on(r, r % NUM_AXES, res_pole_pairs[r], 0.0, res_phase[r]);
    end
  end
  res_write_set(period, osr, RES_AMPL_FULL, 1'b1);
  for (int r = 0; r < NUM_RES; r++) begin
    res_expected_mag(r, period, osr, RES_AMPL_CLAMP, magnitude);
    res_write_block(r, period, int'(magnitude / 256.0));
  end
  for (int lender = 0; lender < NUM_AXES; lender++) begin
    if (lenders[lender]) res_lend(lender, pairs);
  end
endtask

function automatic bit res_model_active(input int r);
  case (r)
    0: return g_resolver[0].u_model.active;
    1: return g_resolver[1].u_model.active;
    2: return g_resolver[2].u_model.active;
    3: return g_resolver[3].u_model.active;
    4: return g_resolver[4].u_model.active;
    5: return g_resolver[5].u_model.active;
    6: return g_resolver[6].u_model.active;
    default: return g_resolver[7].u_model.active;
  endcase
endfunction

// the magnitude read back against the bench's own figure
task automatic res_check_magnitude(input int r, input int period, input int osr,
                                   input string label);
  logic [31:0] data;
  real expected;
  res_expected_mag(r, period, osr, RES_AMPL_CLAMP, expected);
  bus_read(res_addr(r, RES_STATUS_FIRST + RES_ST_MAG), data);
  note($sformatf(
       "%s: resolver %0d magnitude %0d, bench expects %.0f (%.2f%%)",
       label,
       r,
       data[24:0],
       expected,
       100.0 * (real'(data[24:0]) - expected) / expected
       ));
  check(magnitude_of(real'(data[24:0]) - expected) <= 0.03 * expected, $sformatf(
        "%s: resolver %0d magnitude %0d, expected %.0f within 3%%", label, r, data[24:0], expected
        ));
endtask

task automatic res_check_no_faults(input logic [NUM_RES-1:0] mask, input string label);
  logic [31:0] data;
  for (int r = 0; r < NUM_RES; r++) begin
    if (!mask[r]) continue;
    bus_read(res_addr(r, RES_FAULT_WORD), data);
    check(data == 32'h0 && res_fault_events[r] == 0, $sformatf(
          "%s: resolver %0d RES_FAULT %02h, %0d fault events (bits %02h)",
          label,
          r,
          data,
          res_fault_events[r],
          res_fault_bits[r]
          ));
  end
endtask

// ---------------------------------------------------------------------------------------------

// tracking at constant speeds on four resolvers at once, then a deceleration of 10,000
// turns/s^2 on one of them from the top speed, through a wrap of its angle
task automatic test_res_track();
  localparam int SETTLE = 300000;
  localparam int MEASURE = 160000;
  localparam int RAMP = 200000;
  localparam int WRAP_AT = SETTLE + MEASURE + 40000;
  real speeds[4];
  real mech;
  longint start;
  logic [31:0] data;
  watchdog_limit = 1_200_000;
  speeds = '{0.0, 100.0, -RES_TOP_SPEED, RES_TOP_SPEED};

  // resolvers 4 to 7 on lenders 2 and 3, turned by plants 0 to 3; resolver 7 has two pole
  // pairs, so its plant turns at half its speed, and each has its own winding phase
  res_pole_pairs[7] = 2;
  res_phase[4] = 0;
  res_phase[5] = 111;
  res_phase[6] = 222;
  res_phase[7] = 333;
  for (int r = 4; r < 8; r++) res_model_on(r, r - 4, res_pole_pairs[r], 0.0, res_phase[r]);
  plant_set_angle(0, 0.123);
  plant_set_angle(1, 0.6);
  plant_set_angle(2, 0.9);
  mech = -RES_TOP_SPEED / 2.0 * real'(WRAP_AT) * RES_CYCLE;
  plant_set_angle(3, mech - $floor(mech));
  start = cycle;
  for (int k = 0; k < 4; k++) plant_set_speed(k, speeds[k] / real'(res_pole_pairs[k+4]));
  for (int r = 4; r < 8; r++) res_watch_on(r);

  res_resolvers_on(4'b1100, 2'b11, RES_PERIOD_FAST, RES_OSR_FAST);
  res_wait_valid(8'hf0, SETTLE - 20000, "acquisition");
  bus_read(REG_RES_STATE, data);
  check(data[RES_STATE_RUNNING] && data[7:0] == 8'hf0 && data[15:8] == 8'hf0, $sformatf(
        "RES_STATE %08h with resolvers 4 to 7 valid", data));
  while (cycle - start < SETTLE) wait_cycles(100);

  // constant speeds
  res_exc_open();
  res_measure_window(8'hf0, MEASURE);
  res_exc_close(RES_AMPL_CLAMP, "constant speeds");
  for (int r = 4; r < 8; r++) begin
    res_report(r, RES_TRACK_TARGET, $sformatf("%.0f turns/s", speeds[r-4]));
    res_check_magnitude(r, RES_PERIOD_FAST, RES_OSR_FAST, "constant speeds");
  end

  // deceleration from the top speed on resolver 7, its angle wrapping early in the ramp
  res_ramp_axis = 3;
  res_ramp_rate = -RES_ACCEL / real'(res_pole_pairs[7]);
  plant_settle();
  res_ramp_on = 1'b1;
  res_measure_window(8'h80, RAMP);
  res_ramp_on = 1'b0;
  note($sformatf(
       "resolver 7 at %.1f turns/s after the ramp",
       g_axis[3].u_plant.speed * real'(res_pole_pairs[7])
       ));
  res_report(7, RES_ACCEL_TARGET, "10000 turns/s^2");
  check(res_wraps[7] == 1, $sformatf("resolver 7 angle wrapped %0d times in the ramp", res_wraps[7]
        ));
  res_check_no_faults(8'hf0, "tracking");
  note($sformatf(
       "service: worst %0d cycles from res.valid to the update, %0d skips",
       res_service_worst,
       res_skips
       ));
  check(res_pin_errors == 0, "excitation pins");
endtask

// a motor axis enabled on a resolver that is still acquiring: gates all-off until it is
// valid, every event meanwhile a gate skip, then the first job in the rotor's frame; then a
// core reset alone in mid-run
task automatic test_res_rs1();
  axis_setup_t setups[NUM_AXES];
  int resolver_of[NUM_AXES];
  logic [31:0] data;
  logic [31:0] skipped_before;
  logic [31:0] skipped_settled;
  logic [31:0] skipped_after;
  logic [31:0] gate_before;
  logic [31:0] gate_settled;
  logic [31:0] gate_after;
  logic slverr;
  longint settled_at;
  longint valid_at;
  longint first_after;
  foreach (setups[i]) setups[i] = default_setup();
  resolver_of = '{6, 7, 4, 5};
  watchdog_limit = 900_000;
  jsb_start();

  res_phase[6] = 150;
  res_model_on(6, 0, 1, 0.0, res_phase[6]);
  res_watch_on(6);
  plant_set_angle(0, 0.37);
  plant_set_speed(0, 2.0);
  res_axes_setup(4'b0001, setups, resolver_of, 1'b0);
  res_service_bound = RES_LONE_SERVICE;

  // the axis is enabled in the cycles after its resolver turns on
  res_resolvers_on(4'b1000, 2'b01, RES_PERIOD_FAST, RES_OSR_FAST);
  bus_read(status_addr(0, ST_SCHED_FIRST + RES_SCHED_SKIPPED), skipped_before);
  bus_read(status_addr(0, ST_SCHED_FIRST + RES_SCHED_GATE_SKIPS), gate_before);
  res_axes_start(4'b0001, resolver_of, 1'b0);
  check(u_dut.res.angle_valid[6] !== 1'b1,
        "stimulus: resolver 6 valid before the axis was enabled");

  // once the channels have settled, every event waits for the angle alone
  settled_at = cycle;
  do begin
    wait_cycles(200);
    bus_read(status_addr(0, ST_SDM_FIRST + 0), data);
  end while (data[3:0] != 4'hf && cycle - settled_at < 40000);
  check(data[3:0] == 4'hf, $sformatf("axis 0: SDM_STATE %08h, channels not settled", data));
  bus_read(status_addr(0, ST_SCHED_FIRST + RES_SCHED_SKIPPED), skipped_settled);
  bus_read(status_addr(0, ST_SCHED_FIRST + RES_SCHED_GATE_SKIPS), gate_settled);
  bus_write(axis_addr(0, AX_IRQ_STATUS), 32'h1 << AX_IRQ_SKIPPED);
  res_gate_watch_start(0);
  note($sformatf(
       "axis 0: channels settled %0d cycles after the enable, %0d skips and %0d gate skips by then",
       cycle - settled_at,
       skipped_settled[15:0] - skipped_before[15:0],
       gate_settled[15:0] - gate_before[15:0]
       ));
  check(u_dut.angle.valid[0] !== 1'b1 && res_first_job[0] < 0,
        "stimulus: axis 0 angle valid before the channels settled");

  while (res_first_job[0] < 0 && cycle < 600000) wait_cycles(100);
  valid_at = cycle;
  bus_read(status_addr(0, ST_SCHED_FIRST + RES_SCHED_SKIPPED), skipped_after);
  bus_read(status_addr(0, ST_SCHED_FIRST + RES_SCHED_GATE_SKIPS), gate_after);
  note($sformatf(
       "axis 0: first job at cycle %0d, %0d gate skips and %0d skips while the resolver acquired (%0d evt_skipped pulses, %0d moves of the run)",
       res_first_job[0],
       res_gate_end_gate[0][15:0] - gate_settled[15:0],
       res_gate_end_skipped[0][15:0] - skipped_settled[15:0],
       res_gate_pulses[0],
       res_gate_run_moves[0]
       ));
  check(res_first_job[0] >= 0, "axis 0: no job after the resolver became valid");
  check(!res_gate_watch[0] && res_gate_end_gate[0][15:0] != gate_settled[15:0],
        "axis 0: no gate skip while acquiring");
  check(gate_after[15:0] >= res_gate_end_gate[0][15:0] && gate_after[31:16] == 16'h0, $sformatf(
        "axis 0: SCHED_GATE_SKIPS %08h after the first job, %04h at its issue", gate_after,
        res_gate_end_gate[0][15:0]));
  check(res_gate_end_skipped[0][15:0] == skipped_settled[15:0]
        && skipped_after[15:0] == skipped_settled[15:0], $sformatf(
        "axis 0: SCHED_SKIPPED %04h at the first job, %04h after it, %04h once settled",
        res_gate_end_skipped[0][15:0], skipped_after[15:0], skipped_settled[15:0]));
  check(res_gate_pulses[0] == 0 && res_gate_run_moves[0] == 0 && res_gate_end_skipped[0][31:16]
        == skipped_settled[31:16], $sformatf(
        "axis 0: %0d evt_skipped pulses, run moved %0d times (%0d to %0d) while acquiring",
        res_gate_pulses[0], res_gate_run_moves[0], skipped_settled[31:16],
        res_gate_end_skipped[0][31:16]));
  bus_read(axis_addr(0, AX_IRQ_STATUS), data);
  check(!data[AX_IRQ_SKIPPED] && !data[AX_IRQ_SL_MODE] && !data[AX_IRQ_SL_LOST], $sformatf(
        "axis 0: AX_IRQ_STATUS %02h after gate skips alone", data));
  check(res_hold_gates[0] == 0 && res_invalid_jobs[0] == 0, "axis 0: switched before VALID");
  bus_read(status_addr(0, ST_ENC_FIRST + 4), data);
  check(data[0] && !data[1], $sformatf("axis 0: ENC_FLAGS %08h on a valid resolver", data));
  wait_running(0, 40000);
  set_reference(0, 0.0, 0.1);
  wait_cycles(40000);

  // core reset alone; the lending and the angle source are host registers and stay
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (8) @(posedge clk);
  rst_n <= 1'b1;
  first_after = cycle + 1;
  res_exc_open();
  bus_read_raw(REG_RES_STATE, data, slverr);
  check(!slverr && !data[RES_STATE_RUNNING] && data[7:0] == 8'h40 && data[15:8] == 8'h00, $sformatf(
        "RES_STATE %08h (PSLVERR %0b) in the first cycle after a core reset, ON 40 without RUNNING expected",
        data,
        slverr
        ));
  note($sformatf(
       "excitation running again %0d cycles after the first cycle after the core reset",
       res_exc_origin - first_after
       ));
  check(res_exc_origin == first_after + 1, $sformatf(
        "excitation started %0d cycles after the first cycle after a core reset, 1 expected",
        res_exc_origin - first_after
        ));
  bus_read(res_addr(6, RES_STATUS_FIRST + RES_ST_FLAGS), data);
  check(data[RES_FLAG_VALID] == 1'b0 && data[31:16] <= 16'd1, $sformatf(
        "RES_FLAGS %08h after a core reset", data));
  bus_read(axis_addr(0, AX_CTRL), data);
  check(data == res_ctrl(6, 1'b0), $sformatf("AX_CTRL %08h after a core reset", data));
  bus_read(axis_addr(3, AX_CTRL), data);
  check(data[AX_CTRL_LEND], $sformatf("lender AX_CTRL %08h after a core reset", data));

  // enabled again at once, before the resolver is valid
  res_axes_start(4'b0001, resolver_of, 1'b0);
  wait_cycles(4 * RES_PERIOD_FAST);
  res_exc_close(RES_AMPL_CLAMP, "after the core reset");
  while (res_first_job[0] < 0 && cycle < valid_at + 400000) wait_cycles(100);
  check(res_first_job[0] >= 0, "axis 0: no job after the core reset");
  check(res_hold_gates[0] == 0 && res_invalid_jobs[0] == 0,
        "axis 0: switched before VALID after the core reset");
  wait_running(0, 40000);
  wait_cycles(20000);
  note($sformatf(
       "axis 0: %0d jobs checked in the rotor frame, worst %.3f electrical degrees (limit %.1f)",
       res_frame_checks[0],
       res_frame_worst[0],
       RES_FRAME_TOLERANCE
       ));
  check(res_frame_checks[0] > 10, "axis 0: too few jobs checked in the rotor frame");
  note($sformatf(
       "service: worst %0d cycles from res.valid to the update (lone bound %0d)",
       res_service_worst,
       RES_LONE_SERVICE
       ));
  check(res_pin_errors == 0, "excitation pins");
  jsb_report(4'b0001, "resolver axis");
endtask

// rotor angle of the step tests in mechanical turns, that of the encoder's step tests after
// their positioning; +res_angle=X moves it
real res_step_angle = 0.02;

initial void'($value$plusargs("res_angle=%f", res_step_angle));

// bring-up of one motor axis on resolver 6 for the step tests
task automatic res_step_bring_up(input axis_setup_t setups[NUM_AXES], input bit score);
  int resolver_of[NUM_AXES];
  resolver_of = '{6, 7, 4, 5};
  res_model_on(6, 0, 1, 0.0, 150);
  res_watch_on(6);
  plant_set_angle(0, res_step_angle);
  res_resolvers_on(4'b1000, 2'b01, RES_PERIOD_FAST, RES_OSR_FAST);
  res_axes_setup(4'b0001, setups, resolver_of, score);
  res_wait_valid(8'h40, 300000, "step bring-up");
  res_axes_start(4'b0001, resolver_of, 1'b1);
endtask

// deadbeat iq step with a matched plant on a resolver axis
task automatic test_res_deadbeat_step();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] skipped;
  int step_index;
  foreach (setups[i]) setups[i] = deadbeat_setup();
  watchdog_limit = 700_000;
  jsb_start();
  plant_machine(0, DB_LD, DB_LQ);
  vertex_delay[0] = setups[0].event_delay;
  u_driver.dead_high[0] = setups[0].dt_high;
  u_driver.dead_low[0] = setups[0].dt_low;
  res_step_bring_up(setups, 1'b0);
  wait_cycles(20000);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);
  step_after_compares(0, 0.0, 0.15, step_index);
  check_deadbeat_step(0, step_index, 0.0, 0.0, 0.0, 0.15, "iq step on a resolver");
  check_axis_health(0, skipped);
  check(res_invalid_jobs[0] == 0 && res_hold_gates[0] == 0, "axis 0 switched before VALID");
  jsb_report(4'b0001, "deadbeat step on a resolver");
endtask

// PI steps on a resolver axis, scored by the job monitor
task automatic test_res_pi_step();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] skipped;
  foreach (setups[i]) setups[i] = default_setup();
  watchdog_limit = 700_000;
  res_step_bring_up(setups, 1'b1);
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

// one fault on a resolver under its motor axis: the trip within two excitation periods, one
// trip, the fault bits, then recovery: re-arm, reacquisition and the first job only when valid
task automatic res_fault_case(input string label, input int axis, input int r, input int kind,
                              input real level = 0.9);
  logic [31:0] trips_before;
  logic [31:0] trips_after;
  logic [31:0] data;
  longint injected;
  longint limit;
  int trips_seen;
  int falls_before;
  res_wait_valid(NUM_RES'(1) << r, 400000, label);
  wait_running(axis, 60000);
  bus_write(res_addr(r, RES_FAULT_WORD), 32'hff);
  bus_write(REG_GLB_IRQ_STATUS, 32'hf);
  bus_read(status_addr(axis, ST_PROT_FIRST + 4), trips_before);
  res_fault_events[r] = 0;
  res_fault_bits[r]   = '0;

  plant_settle();
  injected = cycle;
  falls_before = res_level_falls[r];
  case (kind)
    0: res_open(r, 0, 1'b1, level);
    1: res_open(r, 1, 1'b1, level);
    2: res_lose_excitation(r, 1'b1);
    default: res_stick(r, 0, 1);
  endcase
  limit = injected + 2 * RES_PERIOD_FAST;
  while (res_trip_at[axis] < injected && cycle < limit + 100) wait_cycles(20);

  // from the trip on, the gates stay all-off until the first job after the recovery
  if (res_trip_at[axis] >= injected) res_hold(axis);
  bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
  note($sformatf(
       "%s: trip %0d cycles after the fault (limit %0d), fault bits %02h, causes %05h",
       label,
       res_trip_at[axis] - injected,
       2 * RES_PERIOD_FAST,
       res_fault_bits[r],
       data
       ));
  check(res_trip_at[axis] >= injected && res_trip_at[axis] - injected <= 2 * RES_PERIOD_FAST,
        $sformatf("%s: no trip within two excitation periods", label));
  check(data[CAUSE_ENCODER], $sformatf("%s: causes %05h without the encoder cause", label, data));
  if (kind == 3) begin
    bus_read(status_addr(r / 2, ST_PROT_FIRST + 1), data);
    check(data[CAUSE_STUCK] == 1'b0 && data[CAUSE_LOCK] == 1'b0 && data[CAUSE_CLK_MISSING] == 1'b0,
          $sformatf("%s: lender's live causes %05h", label, data));
  end
  wait_cycles(2 * RES_PERIOD_FAST);
  bus_read(status_addr(axis, ST_PROT_FIRST + 4), trips_after);
  check(trips_after[15:0] - trips_before[15:0] == 16'd1, $sformatf(
        "%s: %0d trips for one fault", label, trips_after[15:0] - trips_before[15:0]));
  bus_read(res_addr(r, RES_FAULT_WORD), data);
  check(data[7:0] != 8'h0 && data[7:0] == res_fault_bits[r], $sformatf(
        "%s: RES_FAULT %02h, events gave %02h", label, data, res_fault_bits[r]));
  bus_read(REG_GLB_IRQ_STATUS, data);
  check(data[GLB_IRQ_RES_FAULT], $sformatf("%s: GLB_IRQ_STATUS %08h", label, data));
  check(gate[GATES_PER_AXIS*axis+:GATES_PER_AXIS] == '0, $sformatf(
        "%s: gates on while tripped", label));

  // Re-arms with the fault present leave the axis tripped. The level of a DC fault, which only
  // negative peaks decide, holds until a negative peak passes, so re-arms spread over a period,
  // half of them after a positive peak, release nothing, and one open winding gives one trip.
  trips_seen = res_trips[axis];
  for (int k = 0; k < 8; k++) begin
    bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_REARM);
    wait_cycles(RES_PERIOD_FAST / 8);
  end
  wait_cycles(2 * RES_PERIOD_FAST);
  check(u_dut.trip.tripped[axis] === 1'b1, $sformatf("%s: re-armed with the fault present", label));
  bus_read(status_addr(axis, ST_PROT_FIRST + 4), data);
  note($sformatf(
       "%s: %0d trips from the fault to two periods after eight re-arms with the fault present, %0d falls of the fault level since the fault",
       label,
       data[15:0] - trips_before[15:0],
       res_level_falls[r] - falls_before
       ));
  if (kind <= 1) begin
    check(data[15:0] - trips_before[15:0] == 16'd1 && res_trips[axis] == trips_seen, $sformatf(
          "%s: %0d trips for one open winding", label, data[15:0] - trips_before[15:0]));
    check(res_level_falls[r] == falls_before, $sformatf(
          "%s: the fault level fell %0d times with the winding open", label,
          res_level_falls[r] - falls_before));
  end

  // healed: re-arm once the level is low, then no job before VALID
  case (kind)
    0: res_open(r, 0, 1'b0);
    1: res_open(r, 1, 1'b0);
    2: res_lose_excitation(r, 1'b0);
    default: res_stick(r, 0, -1);
  endcase
  // the DC check of the first negative peak still pairs it with an open positive peak, so
  // the level is watched for a period before the re-arm
  wait_cycles(2 * RES_PERIOD_FAST);
  while (u_dut.res.fault[r] === 1'b1 && cycle < limit + 11 * RES_PERIOD_FAST) wait_cycles(100);
  res_hold(axis);
  bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(4);
  check(u_dut.trip.tripped[axis] !== 1'b1, $sformatf("%s: re-arm with the level low refused", label
        ));
  while (res_first_job[axis] < 0 && cycle < limit + 41 * RES_PERIOD_FAST) wait_cycles(100);
  check(res_first_job[axis] >= 0, $sformatf("%s: no job after the recovery", label));
  check(res_hold_gates[axis] == 0 && res_invalid_jobs[axis] == 0, $sformatf(
        "%s: gates or jobs before VALID after the re-arm", label));
endtask

// axis 0 on resolver 6 with the rotor at angle 0, axis 1 on resolver 7 at 0.3 turn
task automatic test_res_faults();
  axis_setup_t setups[NUM_AXES];
  int resolver_of[NUM_AXES];
  foreach (setups[i]) setups[i] = default_setup();
  resolver_of = '{6, 7, 4, 5};
  watchdog_limit = 3_000_000;
  jsb_start();
  res_model_on(6, 0, 1, 0.0, 150);
  res_model_on(7, 1, 1, 0.0, 250);
  plant_set_angle(0, 0.0);
  plant_set_angle(1, 0.3);
  res_resolvers_on(4'b1000, 2'b11, RES_PERIOD_FAST, RES_OSR_FAST);
  res_axes_setup(4'b0011, setups, resolver_of, 1'b0);
  res_wait_valid(8'hc0, 300000, "fault bring-up");
  res_axes_start(4'b0011, resolver_of, 1'b1);

  res_fault_case("open sine at angle 0", 0, 6, 0);
  res_fault_case("open cosine at angle 0", 0, 6, 1);
  res_fault_case("open sine at angle 0, bias inside the magnitude window", 0, 6, 0, 0.25);
  res_fault_case("open sine at angle 0.3", 1, 7, 0);
  res_fault_case("open cosine at angle 0.3", 1, 7, 1);
  res_fault_case("lost excitation", 0, 6, 2);
  res_fault_case("stuck sine bit", 1, 7, 3);
  jsb_report(4'b0011, "resolver faults");
endtask

// RS2: the excitation set changed while the resolver turns at speed
task automatic test_res_set_change();
  axis_setup_t setups[NUM_AXES];
  int resolver_of[NUM_AXES];
  logic [31:0] data;
  int applies;
  int trips;
  foreach (setups[i]) setups[i] = default_setup();
  resolver_of = '{6, 7, 4, 5};
  watchdog_limit = 1_200_000;
  jsb_start();
  res_pole_pairs[6] = 4;
  res_mag_high = 3;
  res_model_on(6, 0, 4, 0.0, 150);
  res_watch_on(6);
  plant_set_speed(0, 75.0);
  res_axes_setup(4'b0001, setups, resolver_of, 1'b0);
  res_resolvers_on(4'b1000, 2'b01, RES_PERIOD_FAST, RES_OSR_FAST);
  res_wait_valid(8'h40, 300000, "set change");
  wait_cycles(200000);
  res_axes_start(4'b0001, resolver_of, 1'b1);
  wait_cycles(20000);
  trips = res_trips[0];

  // to 10 kHz at OSR 125 and back, each applied at a positive peak
  res_measure[6] = 1'b1;
  res_measured[6] = 0;
  res_worst[6] = 0.0;
  res_square[6] = 0.0;
  res_valid_drops[6] = 0;
  res_wraps[6] = 0;
  applies = res_applies;
  res_write_set(RES_PERIOD_SLOW, RES_OSR_SLOW, RES_AMPL_FULL, 1'b1);
  bus_read(REG_RES_PERIOD_ACTIVE, data);
  check(data == RES_PERIOD_SLOW, $sformatf("RES_PERIOD_ACTIVE %0d after the commit", data));
  wait_cycles(300000);
  res_write_set(RES_PERIOD_FAST, RES_OSR_FAST, RES_AMPL_FULL, 1'b1);
  wait_cycles(200000);
  res_measure[6] = 1'b0;
  check(res_applies - applies == 2, $sformatf("%0d applies for two commits", res_applies - applies
        ));
  res_report(6, RES_TRACK_TARGET, "300 turns/s across two set changes");
  res_check_no_faults(8'h40, "set change");
  check(res_trips[0] == trips && u_dut.trip.tripped[0] !== 1'b1, $sformatf(
        "axis 0 tripped %0d times across the set changes", res_trips[0] - trips));
  jsb_report(4'b0001, "set change");
endtask

// three motors, two of them on resolvers, beside one lender at the 200 kHz deadbeat load
// staggered a quarter period: latency and datapath duty
task automatic test_res_load();
  axis_setup_t setups[NUM_AXES];
  int resolver_of[NUM_AXES];
  logic [31:0] skipped[NUM_AXES];
  logic [31:0] total_before;
  logic [31:0] dp_before;
  foreach (setups[i]) begin
    setups[i] = deadbeat_setup();
    setups[i].phase = 500 * i;
  end
  resolver_of = '{6, 7, 4, 5};
  watchdog_limit = 900_000;
  jsb_start();
  latency_checked = 1'b1;
  res_model_on(6, 0, 1, 0.0, 150);
  res_model_on(7, 1, 1, 0.0, 250);
  for (int axis = 0; axis < 3; axis++) begin
    plant_machine(axis, DB_LD, DB_LQ);
    u_driver.dead_high[axis] = setups[axis].dt_high;
    u_driver.dead_low[axis]  = setups[axis].dt_low;
  end
  res_axes_setup(4'b0011, setups, resolver_of, 1'b0);
  setup_axis(2, setups[2]);
  res_resolvers_on(4'b1000, 2'b11, RES_PERIOD_FAST, RES_OSR_FAST);
  res_wait_valid(8'hc0, 300000, "load");
  res_axes_start(4'b0011, resolver_of, 1'b0);
  bus_write(axis_addr(2, AX_CTRL), (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB));
  wait_cycles(16);
  bus_write(axis_addr(2, AX_CMD), 32'h1 << AX_CMD_REARM);
  for (int axis = 0; axis < 3; axis++) wait_running(axis, 60000);
  for (int axis = 0; axis < 3; axis++) set_reference(axis, 0.0, 0.04 * real'(axis + 1));
  wait_cycles(8000);
  for (int axis = 0; axis < 3; axis++)
    bus_read(status_addr(axis, ST_SCHED_FIRST + 2), skipped[axis]);
  measure_open(total_before, dp_before);
  wait_cycles(80000);
  measure_close(4'b0111, 1'b1, total_before, dp_before, "three deadbeat axes, two on resolvers");
  for (int axis = 0; axis < 3; axis++) check_axis_health(axis, skipped[axis]);
  jsb_report(4'b0111, "resolver load");
endtask

// every refused lending, source and excitation-set write answers PSLVERR and changes nothing
task automatic res_expect_refused(input logic [PADDR_W-1:0] addr, input logic [31:0] value,
                                  input logic [3:0] strobe, input string label);
  logic [31:0] previous;
  logic [31:0] now;
  logic [31:0] unused;
  logic slverr;
  bus_read(addr, previous);
  bus_transfer(1'b1, addr, value, strobe, unused, slverr);
  bus_read(addr, now);
  check(slverr && now == previous, $sformatf(
        "%s: write %08h (strobe %b) to 0x%04h: PSLVERR %0b, %08h before, %08h after",
        label,
        value,
        strobe,
        addr,
        slverr,
        previous,
        now
        ));
endtask

task automatic res_expect_taken(input logic [PADDR_W-1:0] addr, input logic [31:0] value,
                                input string label);
  logic [31:0] unused;
  logic slverr;
  bus_transfer(1'b1, addr, value, 4'hf, unused, slverr);
  check(!slverr, $sformatf("%s: write %08h to 0x%04h refused", label, value, addr));
endtask

// every shadow RES_SET word, so that no other resolver's word decides the commit
task automatic res_shadow_sets(input logic [31:0] value);
  for (int r = 0; r < NUM_RES; r++) bus_write(REG_RES_SET_BASE + PADDR_W'(4 * r), value);
endtask

task automatic res_commit_refused(input int period, input int osr, input int delay,
                                  input int divider, input string label);
  logic [31:0] unused;
  logic [31:0] data;
  logic slverr;
  bus_write(REG_SDM_DIV, 32'(divider));
  bus_write(REG_RES_PERIOD, 32'(period));
  res_shadow_sets(32'(osr) | (32'(delay) << RES_SET_DELAY_LSB));
  bus_transfer(1'b1, REG_RES_CMD, 32'h1, 4'hf, unused, slverr);
  bus_read(REG_RES_PERIOD_ACTIVE, data);
  check(slverr && data == RES_PERIOD_RESET, $sformatf(
        "%s: commit of PERIOD %0d OSR %0d D %0d at divider %0d: PSLVERR %0b, active PERIOD %0d",
        label,
        period,
        osr,
        delay,
        divider,
        slverr,
        data
        ));
  bus_read(REG_RES_SET_ACTIVE_BASE + 4 * 3, data);
  check(data == RES_SET_RESET, $sformatf("%s: RES_SET_ACTIVE[3] %08h", label, data));
  bus_write(REG_RES_PERIOD, 32'(RES_PERIOD_RESET));
  res_shadow_sets(RES_SET_RESET);
endtask

task automatic test_res_refusals();
  logic [31:0] data;
  logic [31:0] unused;
  logic slverr;
  watchdog_limit = 400_000;
  res_pins_on = 1'b1;

  // excitation set out of its ranges, checked with no resolver on
  bus_read(REG_RES_PERIOD_ACTIVE, data);
  check(data == RES_PERIOD_RESET, $sformatf("RES_PERIOD_ACTIVE %0d after reset", data));
  res_commit_refused(20001, 100, 0, 20, "odd period");
  res_commit_refused(19998, 16, 0, 16, "period below 20000");
  res_commit_refused(80002, 16, 0, 16, "period above 80000");
  res_commit_refused(40000, 15, 0, 20, "OSR below 16");
  res_commit_refused(40000, 257, 0, 20, "OSR above 256");
  res_commit_refused(40000, 100, 10000, 20, "D at PERIOD / 4");
  res_commit_refused(20000, 170, 0, 40, "3 OSR DIV above PERIOD");
  res_commit_refused(20000, 170, 0, 63, "3 OSR DIV above PERIOD, divider clamped to 40");

  // a divider above 40 is checked as 40
  bus_write(REG_SDM_DIV, 32'd63);
  bus_write(REG_RES_PERIOD, 32'd20000);
  res_shadow_sets(32'd160);
  res_expect_taken(REG_RES_CMD, 32'h1, "3 OSR DIV at 19200 with the divider clamped to 40");
  wait_cycles(4);
  bus_read(REG_RES_PERIOD_ACTIVE, data);
  check(data == 32'd20000, $sformatf(
        "RES_PERIOD_ACTIVE %0d after a commit with no resolver on", data));
  bus_write(REG_SDM_DIV, 32'd20);

  // the boundary values are taken
  bus_write(REG_RES_PERIOD, 32'd80000);
  res_shadow_sets(32'd256 | (32'd19999 << RES_SET_DELAY_LSB));
  res_expect_taken(REG_RES_CMD, 32'h1, "largest period, OSR and D");
  wait_cycles(4);
  bus_read(REG_RES_SET_ACTIVE_BASE + 4 * 3, data);
  check(data == (32'd256 | (32'd19999 << RES_SET_DELAY_LSB)), $sformatf(
        "RES_SET_ACTIVE[3] %08h after a commit with no resolver on", data));

  // lending and source rules; axis 3 lends, axis 0 takes resolver 6
  res_model_on(6, 0, 1, 0.0, 150);
  res_write_set(RES_PERIOD_FAST, RES_OSR_FAST, RES_AMPL_FULL, 1'b1);
  begin
    real magnitude;
    res_expected_mag(6, RES_PERIOD_FAST, RES_OSR_FAST, RES_AMPL_CLAMP, magnitude);
    res_write_block(6, RES_PERIOD_FAST, int'(magnitude / 256.0));
  end
  res_expect_refused(axis_addr(0, AX_CTRL), res_ctrl(6, 1'b0), 4'hf,
                     "source on an axis that does not lend");
  res_lend(3, 2'b01);
  res_expect_refused(
      axis_addr(3, AX_CTRL),
      (32'h1 << AX_CTRL_LEND) | (32'h1 << AX_CTRL_ENABLE) | (32'h3 << AX_CTRL_CH_EN_LSB), 4'hf,
      "a lending axis enabled");
  res_expect_refused(axis_addr(3, AX_CTRL), res_ctrl(7, 1'b0) | (32'h1 << AX_CTRL_LEND), 4'hf,
                     "a lender on its own resolver");
  res_expect_taken(axis_addr(0, AX_CTRL), res_ctrl(6, 1'b0), "source on resolver 6");
  res_expect_refused(axis_addr(1, AX_CTRL), res_ctrl(6, 1'b0), 4'hf, "a second axis on resolver 6");
  res_expect_refused(axis_addr(3, AX_CTRL), 32'h3 << AX_CTRL_CH_EN_LSB, 4'hf,
                     "LEND cleared under a source");
  res_expect_taken(axis_addr(2, AX_CTRL), 32'h1 << AX_CTRL_LEND, "a second lender");
  res_expect_refused(axis_addr(1, AX_CTRL), 32'h1 << AX_CTRL_LEND, 4'hf, "a third lender");
  res_expect_refused(axis_addr(2, AX_CTRL),
                     (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB), 4'hf,
                     "a lender enabled by the write that clears LEND");
  res_expect_taken(axis_addr(2, AX_CTRL), 32'h0, "the second lender leaves");
  res_expect_taken(axis_addr(0, AX_CTRL), res_ctrl(6, 1'b1), "axis 0 enabled on resolver 6");
  res_expect_refused(axis_addr(0, AX_CTRL), res_ctrl(7, 1'b1), 4'hf, "PAIR changed while enabled");
  res_expect_refused(axis_addr(0, AX_CTRL), res_ctrl(6, 1'b1) & ~(32'h1 << AX_CTRL_RES_SOURCE),
                     4'hf, "RES_SOURCE cleared while enabled");
  res_expect_taken(axis_addr(0, AX_CTRL), res_ctrl(6, 1'b1) | (32'h1 << AX_CTRL_ANGLE_SRC),
                   "ANGLE_SRC changed while enabled");
  // byte 1 unstrobed: bits 15:8 keep their values and are checked with them
  bus_transfer(1'b1, axis_addr(0, AX_CTRL), 32'h0000_00f1, 4'b0001, unused, slverr);
  bus_read(axis_addr(0, AX_CTRL), data);
  check(!slverr && data[15:8] == 8'((res_ctrl(6, 1'b1
        ) | (32'h1 << AX_CTRL_ANGLE_SRC)) >> 8) && data[7:0] == 8'hf1, $sformatf(
        "byte 0 write on a resolver axis: PSLVERR %0b, AX_CTRL %08h", slverr, data));
  res_expect_refused(axis_addr(0, AX_CTRL), 32'h0000_0000, 4'b0010, "byte 1 cleared while enabled");
  // the rule reads ENABLE of the register, not the written value
  res_expect_refused(axis_addr(0, AX_CTRL), res_ctrl(7, 1'b0), 4'hf,
                     "PAIR changed by the write that clears ENABLE");
  res_expect_taken(axis_addr(0, AX_CTRL), res_ctrl(6, 1'b0), "axis 0 disabled");
  res_expect_taken(axis_addr(0, AX_CTRL), res_ctrl(7, 1'b1),
                   "PAIR changed by the write that sets ENABLE");
  bus_read(axis_addr(0, AX_CTRL), data);
  check(data == res_ctrl(7, 1'b1), $sformatf("AX_CTRL %08h after PAIR and ENABLE set at once", data
        ));
  res_expect_taken(axis_addr(0, AX_CTRL), res_ctrl(7, 1'b0), "axis 0 disabled on resolver 7");
  res_expect_taken(axis_addr(0, AX_CTRL), res_ctrl(6, 1'b0), "axis 0 back on resolver 6");
  res_expect_refused(
      axis_addr(3, AX_CTRL),
      (32'h1 << AX_CTRL_LEND) | (32'h3 << AX_CTRL_CH_EN_LSB) | (32'h1 << AX_CTRL_ENABLE), 4'b0001,
      "ENABLE on a lender, byte 0 only");

  // shadow writes while a commit waits for its positive peak
  res_wait_valid(8'h40, 300000, "refusals");
  bus_write(REG_RES_PERIOD, 32'(RES_PERIOD_SLOW));
  bus_write(REG_RES_CMD, 32'h1);
  bus_read(REG_RES_CMD, data);
  check(data[0], "RES_CMD.COMMIT not pending while the excitation runs");
  res_expect_refused(REG_RES_PERIOD, 32'd60000, 4'hf, "shadow PERIOD while pending");
  res_expect_refused(REG_RES_SET_BASE, 32'd50, 4'hf, "shadow RES_SET while pending");
  res_expect_taken(REG_RES_CMD, 32'h1, "a second commit while pending");
  while (u_dut.cfg.res_commit_pending === 1'b1) wait_cycles(10);
  bus_read(REG_RES_PERIOD_ACTIVE, data);
  check(data == RES_PERIOD_SLOW, $sformatf("RES_PERIOD_ACTIVE %0d after the commit", data));

  // read-only and unmapped resolver words
  res_expect_refused(REG_RES_PERIOD_ACTIVE, 32'd30000, 4'hf, "RES_PERIOD_ACTIVE");
  res_expect_refused(REG_RES_STATE, 32'hffff_ffff, 4'hf, "RES_STATE");
  res_expect_refused(REG_RES_SET_ACTIVE_BASE, 32'd20, 4'hf, "RES_SET_ACTIVE");
  res_expect_refused(res_addr(6, RES_STATUS_FIRST), 32'h1234, 4'hf, "RES_ANGLE");
  bus_read_raw(14'h0094, data, slverr);
  check(slverr && data == 0, "0x094 mapped");
  bus_read_raw(res_addr(0, 7), data, slverr);
  check(!slverr && data == 0, $sformatf("reserved word 7 reads %08h, PSLVERR %0b", data, slverr));
  bus_read_raw(REG_OBS_BASE, data, slverr);
  check(!slverr && data == 0, $sformatf("observer slot 0 KP reads %08h, PSLVERR %0b", data, slverr));
  bus_read_raw(REG_OBS_BASE + 14'h01c, data, slverr);
  check(!slverr && data == 0, $sformatf("observer slot 0 word 7 reads %08h, PSLVERR %0b", data,
                                        slverr));
  bus_read_raw(REG_OBS_BASE + 14'h0fc, data, slverr);
  check(!slverr && data == 0, $sformatf("observer slot 3 word 15 reads %08h, PSLVERR %0b", data,
                                        slverr));
  res_expect_refused(REG_OBS_BASE + 14'h060, 32'h1234, 4'hf, "observer slot 1 angle");
  bus_read_raw(14'h0b00, data, slverr);
  check(slverr && data == 0, "0xB00 mapped");
  bus_read_raw(14'h0ffc, data, slverr);
  check(slverr && data == 0, "0xFFC mapped");
  check(res_pin_errors == 0, "excitation pins");
endtask

// four resolvers on two lenders with the same set, so their marks coincide: the last of
// four is served within 196 cycles of its res.valid (target 200)
task automatic test_res_coincident();
  int valids_seen;
  watchdog_limit = 500_000;
  for (int r = 4; r < 8; r++) res_phase[r] = 150;
  for (int r = 4; r < 8; r++) begin
    res_model_on(r, r - 4, 1, 0.0, 150);
    res_watch_on(r);
  end
  res_resolvers_on(4'b1100, 2'b11, RES_PERIOD_FAST, RES_OSR_FAST);
  res_wait_valid(8'hf0, 300000, "coincident");
  res_service_worst = 0;
  res_coincident_marks = 0;
  wait_cycles(100000);
  note($sformatf(
       "coincident marks: %0d cycles with four res.valid, last update %0d cycles after its res.valid (bound %0d, target %0d), %0d skips",
       res_coincident_marks,
       res_service_worst,
       RES_COINCIDENT_SERVICE,
       RES_COINCIDENT_TARGET,
       res_skips
       ));
  check(res_service_worst <= RES_COINCIDENT_SERVICE, "coincident service");
  check(res_coincident_marks > 0, "stimulus: no four res.valid in one cycle");
  check(res_orphans == 0, "updates without a sample");
  res_check_no_faults(8'hf0, "coincident");
endtask

// park with a resolver axis: the resolver and lender filter domains stay on beside the
// always-on ones, tracking goes on, the counters match the bench's, and a trip in park
task automatic test_res_park();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  logic [31:0] counts_before[PM_COUNT_WORDS];
  logic [31:0] counts_after[PM_COUNT_WORDS];
  int updates_before;
  foreach (setups[i]) setups[i] = default_setup();
  watchdog_limit = 900_000;
  jsb_start();
  res_step_bring_up(setups, 1'b0);
  set_reference(0, 0.0, 0.1);

  // the speed step is a transient of the tracking loop, so the frame is checked once settled
  res_frame_on[0] = 1'b0;
  plant_set_speed(0, 20.0);
  wait_cycles(200000);
  res_frame_on[0] = 1'b1;
  wait_cycles(20000);
  bus_write(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK);
  wait_cycles(400);
  bus_read(REG_GLB_STATUS, data);
  note($sformatf("GLB_STATUS %08h in park", data));
  check(data[0] && data[3:2] == 2, $sformatf("GLB_STATUS %08h after a park request", data));
  check(data[5:4] == 2'b00 && data[10] == 1'b0 && data[15:12] == 4'b0000, $sformatf(
        "datapath, CORDIC, capture or modulator domain on in park: GLB_STATUS %08h", data));
  check(data[9:6] == 4'b1000 && data[16], $sformatf(
        "filter and resolver domains in park: GLB_STATUS %08h, lender filter and resolver expected",
        data
        ));
  check(gate[5:0] == 6'b0, "gates on while parked");

  // tracking goes on; the counters are the bench's
  for (int i = 0; i < PM_COUNT_WORDS; i++) begin
    bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * i), counts_before[i]);
    check(jsb_en_read_seen[i] && counts_before[i] == 32'(jsb_en_read[i]), $sformatf(
          "PM_COUNT[%0d] %0d, bench counted %0d", i, counts_before[i], jsb_en_read[i]));
  end
  updates_before = res_updates[6];
  res_measure_window(8'h40, 100000);
  res_report(6, RES_TRACK_TARGET, "in park at 20 turns/s");
  for (int i = 0; i < PM_COUNT_WORDS; i++) begin
    bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * i), counts_after[i]);
    check(jsb_en_read_seen[i] && counts_after[i] == 32'(jsb_en_read[i]), $sformatf(
          "PM_COUNT[%0d] %0d, bench counted %0d", i, counts_after[i], jsb_en_read[i]));
  end
  note($sformatf(
       "in park: %0d resolver updates, resolver domain %0d of %0d cycles, lender filter %0d",
       res_updates[6] - updates_before,
       counts_after[PM_COUNT_RES] - counts_before[PM_COUNT_RES],
       counts_after[PM_COUNT_TOTAL] - counts_before[PM_COUNT_TOTAL],
       counts_after[PM_COUNT_FILTER0+3] - counts_before[PM_COUNT_FILTER0+3]
       ));
  check(res_updates[6] - updates_before >= 8, "resolver stopped tracking in park");
  for (int i = 1; i < PM_COUNT_WORDS; i++) begin
    if (i == PM_COUNT_RES || i == PM_COUNT_FILTER0 + 3) begin
      // each word is read a few cycles after the one before, in both rounds alike
      check(magnitude_of(
            real'(counts_after[i] - counts_before[i]) - real'(counts_after[0] - counts_before[0])
            ) <= 16.0, $sformatf(
            "PM_COUNT[%0d] moved %0d of %0d cycles in park",
            i,
            counts_after[i] - counts_before[i],
            counts_after[0] - counts_before[0]
            ));
    end else begin
      check(counts_after[i] == counts_before[i], $sformatf(
            "PM_COUNT[%0d] moved by %0d in park", i, counts_after[i] - counts_before[i]));
    end
  end

  // a resolver fault in park trips the axis there
  res_open(6, 0, 1'b1);
  wait_cycles(2 * RES_PERIOD_FAST);
  check(u_dut.trip.tripped[0] === 1'b1, "no trip from a resolver fault in park");
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data[CAUSE_ENCODER], $sformatf("causes %05h after a resolver fault in park", data));
  res_open(6, 0, 1'b0);
  bus_write(REG_GLB_CTRL, 32'h0);
  wait_cycles(1000);
  check(gate[5:0] == 6'b0, "gates on after park with the trip latched");
  while (u_dut.res.fault[6] === 1'b1 && cycle < 800000) wait_cycles(100);
  res_hold(0);
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_running(0, 200000);
  check(res_hold_gates[0] == 0 && res_invalid_jobs[0] == 0, "switched before VALID after park");
  jsb_report(4'b0001, "resolver park");
endtask

// Reads in the background while a flag is set. The flag is a module variable: Verilator
// gives a forked process its own copy of the task's automatic variables, so a local flag
// never stopped the reader there.
bit res_reader_busy = 1'b0;

task automatic res_reader_start(input logic [PADDR_W-1:0] addr);
  res_reader_busy = 1'b1;
  fork
    begin
      while (res_reader_busy) begin
        logic [31:0] unused;
        logic error;
        bus_background_turn();
        bus_read_raw(addr, unused, error);
      end
    end
  join_none
endtask

// each reset alone in mid-traffic, and an access in the first cycle after it
task automatic test_res_resets();
  axis_setup_t setups[NUM_AXES];
  int resolver_of[NUM_AXES];
  logic [31:0] data;
  logic slverr;
  longint first_after;
  foreach (setups[i]) setups[i] = default_setup();
  resolver_of = '{6, 7, 4, 5};
  watchdog_limit = 900_000;
  jsb_start();
  res_step_bring_up(setups, 1'b0);
  set_reference(0, 0.0, 0.1);
  wait_cycles(20000);

  // core reset with reads of the resolver words going on
  res_reader_start(res_addr(6, RES_STATUS_FIRST + RES_ST_FLAGS));
  wait_cycles(1000);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (6) @(posedge clk);
  rst_n <= 1'b1;
  res_reader_busy = 1'b0;
  wait_cycles(1);
  for (int word = 0; word < RES_STATUS_WORDS; word++) begin
    bus_read(res_addr(6, RES_STATUS_FIRST + word), data);
    if (word != RES_ST_FLAGS)
      check(data == 32'h0, $sformatf(
            "resolver 6 status word %0d reads %08h after a core reset", word, data));
  end
  bus_read(REG_RES_PERIOD_ACTIVE, data);
  check(data == RES_PERIOD_FAST, $sformatf("RES_PERIOD_ACTIVE %0d kept over a core reset", data));
  res_wait_valid(8'h40, 300000, "after the core reset");
  res_axes_start(4'b0001, resolver_of, 1'b1);
  check(res_hold_gates[0] == 0 && res_invalid_jobs[0] == 0, "switched before VALID");

  // a core reset and a read of RES_STATE in the first cycle after it: ON, not yet RUNNING
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  first_after = cycle + 1;
  bus_read_raw(REG_RES_STATE, data, slverr);
  check(!slverr && data == (32'h40 << RES_STATE_ON_LSB), $sformatf(
        "RES_STATE %08h (PSLVERR %0b) in the first cycle after a core reset, 00000040 expected",
        data,
        slverr
        ));
  check(res_exc_origin == first_after + 1, $sformatf(
        "excitation started %0d cycles after the first cycle after a core reset, 1 expected",
        res_exc_origin - first_after
        ));
  bus_read(res_addr(6, RES_STATUS_FIRST + RES_ST_ANGLE), data);
  check(data == 32'h0, $sformatf("RES_ANGLE %08h after a core reset", data));

  // and in the second cycle after it: RUNNING
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  first_after = cycle + 1;
  @(posedge clk);
  bus_read_raw(REG_RES_STATE, data, slverr);
  check(!slverr && data == ((32'h40 << RES_STATE_ON_LSB) | (32'h1 << RES_STATE_RUNNING)), $sformatf(
        "RES_STATE %08h (PSLVERR %0b) in the second cycle after a core reset, 00010040 expected",
        data,
        slverr
        ));
  check(res_exc_origin == first_after + 1, $sformatf(
        "excitation started %0d cycles after the first cycle after a core reset, 1 expected",
        res_exc_origin - first_after
        ));

  // host reset with the excitation running and reads going on: every resolver register to
  // its reset value
  res_wait_valid(8'h40, 300000, "before the host reset");
  res_reader_start(REG_RES_SET_BASE + 4 * 6);
  wait_cycles(500);
  @(posedge clk);
  presetn <= 1'b0;
  repeat (6) @(posedge clk);
  presetn <= 1'b1;
  res_reader_busy = 1'b0;
  wait_cycles(20);
  check(res_exc === 1'b0 && res_exc_en === 1'b0, "excitation running after a host reset");

  // a second host reset, and a read in the first cycle after it
  @(posedge clk);
  presetn <= 1'b0;
  repeat (4) @(posedge clk);
  presetn <= 1'b1;
  bus_read_raw(REG_RES_PERIOD, data, slverr);
  check(!slverr && data == RES_PERIOD_RESET, $sformatf(
        "RES_PERIOD %0d (PSLVERR %0b) in the first cycle after a host reset", data, slverr));
  bus_read(REG_RES_PERIOD_ACTIVE, data);
  check(data == RES_PERIOD_RESET, $sformatf("RES_PERIOD_ACTIVE %0d after a host reset", data));
  bus_read(REG_RES_SET_BASE + 4 * 6, data);
  check(data == RES_SET_RESET, $sformatf("RES_SET[6] %08h after a host reset", data));
  bus_read(REG_RES_SET_ACTIVE_BASE + 4 * 6, data);
  check(data == RES_SET_RESET, $sformatf("RES_SET_ACTIVE[6] %08h after a host reset", data));
  bus_read(REG_RES_AMPL, data);
  check(data == 32'h0, $sformatf("RES_AMPL %08h after a host reset", data));
  bus_read(REG_RES_CMD, data);
  check(data == 32'h0, $sformatf("RES_CMD %08h after a host reset", data));
  for (int word = 0; word < RES_CFG_WORDS; word++) begin
    bus_read(res_addr(6, word), data);
    check(data == 32'h0, $sformatf("resolver 6 word %0d %08h after a host reset", word, data));
  end
  bus_read(res_addr(6, RES_FAULT_WORD), data);
  check(data == 32'h0, $sformatf("RES_FAULT %08h after a host reset", data));
  bus_read(axis_addr(3, AX_CTRL), data);
  check(data == 32'h0, $sformatf("lender AX_CTRL %08h after a host reset", data));
  bus_read(REG_RES_STATE, data);
  check(data == 32'h0, $sformatf("RES_STATE %08h after a host reset", data));
  check(res_exc === 1'b0 && res_exc_en === 1'b0, "excitation after a host reset");
  check(res_pin_errors == 0, "excitation pins");
endtask

`SID_TEST("res_track", test_res_track())
`SID_TEST("res_rs1", test_res_rs1())
`SID_TEST("res_deadbeat_step", test_res_deadbeat_step())
`SID_TEST("res_pi_step", test_res_pi_step())
`SID_TEST("res_faults", test_res_faults())
`SID_TEST("res_set_change", test_res_set_change())
`SID_TEST("res_load", test_res_load())
`SID_TEST("res_refusals", test_res_refusals())
`SID_TEST("res_coincident", test_res_coincident())
`SID_TEST("res_park", test_res_park())
`SID_TEST("res_resets", test_res_resets())

`undef RES_MODEL
