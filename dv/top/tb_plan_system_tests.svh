// trip causes, re-arm, safe states, scheduler faults, capture, park and resets at the top

localparam int SYS_PROT_LATCHED = ST_PROT_FIRST + 0;
localparam int SYS_PROT_LIVE = ST_PROT_FIRST + 1;
localparam int SYS_PROT_STATE = ST_PROT_FIRST + 2;
localparam int SYS_SCHED_OVERRUN = ST_SCHED_FIRST + 1;
localparam int SYS_SCHED_SKIPPED = ST_SCHED_FIRST + 2;
localparam int SYS_SCHED_JOBS = ST_SCHED_FIRST + 0;
localparam logic [5:0] SYS_LOW_SIDES = 6'b101010;
localparam logic [5:0] SYS_HIGH_SIDES = 6'b010101;

// bounds of the protection section: a comparator flag has the high sides off two cycles
// later, a driver-fault pin two synchronizer cycles after that
localparam int SYS_FLAG_BOUND = 2;
localparam int SYS_PIN_BOUND = 4;

// causes that setup_axis enables
localparam logic [31:0] SYS_PROT_DEFAULT = 32'h0000_00ff | (32'h7 << CAUSE_DRV_FAULT0)
    | (32'h1 << CAUSE_CLK_MISSING) | (32'h1 << CAUSE_MISSED) | (32'h1 << CAUSE_GATE_CONFLICT);

// comparator outputs come every CMP_OSR (16) modulator periods of SDM_DIV (20) cycles
localparam int SYS_COMPARATOR_INTERVAL = 16 * 20;

// park probe of the capture tests
bit sys_park_probe = 1'b0;
logic sys_parked_q = 1'b0;
logic [NUM_AXES-1:0] sys_en_axis_q = '0;

// access-phase cycles with PREADY low in the last transfer, counted at the rising edges
int sys_access_low = 0;

always @(posedge clk) begin
  if (psel === 1'b1 && penable === 1'b0) sys_access_low = 0;
  else if (psel === 1'b1 && penable === 1'b1 && pready !== 1'b1) sys_access_low++;
end

function automatic logic [5:0] sys_gates(input int axis);
  return gate[6*axis+:6];
endfunction

function automatic logic [31:0] sys_ctrl(input bit short_state);
  return (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB)
      | (32'(short_state) << AX_CTRL_SAFE);
endfunction

task automatic sys_status(input int axis, input int word, output logic [31:0] data);
  bus_read(status_addr(axis, word), data);
endtask

// the first cycle, seen at a falling edge, with the axis tripped
task automatic sys_wait_tripped(input int axis, input int limit, input string label,
                                output longint at);
  longint start;
  start = cycle;
  at = -1;
  while (cycle - start < limit) begin
    @(negedge clk);
    if (u_dut.trip.tripped[axis] === 1'b1) begin
      at = cycle;
      break;
    end
  end
  check(at >= 0, $sformatf("%s: axis %0d not tripped within %0d cycles", label, axis, limit));
endtask

// the first cycle from now, seen at a falling edge, with every high side of the axis off
task automatic sys_wait_high_off(input int axis, input int limit, output longint at);
  longint start;
  start = cycle;
  at = -1;
  while (cycle - start < limit) begin
    if ((sys_gates(axis) & SYS_HIGH_SIDES) == '0) begin
      at = cycle;
      break;
    end
    @(negedge clk);
  end
endtask

// gates of a tripped axis in its stored safe state, the low sides after their dead time
task automatic sys_check_safe(input int axis, input bit short_state, input int dt_low,
                              input string label);
  logic [31:0] data;
  wait_cycles(SYS_FLAG_BOUND + dt_low + 4);
  if (short_state) begin
    check(sys_gates(axis) == SYS_LOW_SIDES, $sformatf(
          "%s: axis %0d gates %b under the low-side short", label, axis, sys_gates(axis)));
  end else begin
    check(sys_gates(axis) == 6'b0, $sformatf("%s: axis %0d gates %b under all-off", label, axis,
                                             sys_gates(axis)));
  end
  sys_status(axis, SYS_PROT_STATE, data);
  check(data[0] && data[1] && data[2] == short_state, $sformatf(
        "%s: axis %0d PROT_STATE %08h, tripped with stored safe state %0b expected", label, axis,
        data, short_state));
endtask

task automatic sys_expect_latched(input int axis, input int cause, input string label);
  logic [31:0] data;
  sys_status(axis, SYS_PROT_LATCHED, data);
  check(data[cause], $sformatf("%s: latched causes %05h without cause %0d", label, data, cause));
endtask

// a re-arm while the condition of a level cause is present keeps the cause latched
task automatic sys_rearm_present(input int axis, input int cause, input string label);
  logic [31:0] data;
  sys_status(axis, SYS_PROT_LIVE, data);
  check(data[cause], $sformatf("%s: live conditions %05h without cause %0d before the re-arm",
                               label, data, cause));
  bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(6);
  sys_status(axis, SYS_PROT_LATCHED, data);
  check(data[cause], $sformatf(
        "%s: cause %0d cleared by a re-arm with its condition present (latched %05h)", label,
        cause, data));
  check(u_dut.trip.tripped[axis] === 1'b1, $sformatf(
        "%s: axis %0d released with its cause present", label, axis));
endtask

task automatic sys_wait_live_clear(input int axis, input int cause, input int limit,
                                   input string label);
  logic [31:0] data;
  int waited;
  waited = 0;
  forever begin
    sys_status(axis, SYS_PROT_LIVE, data);
    if (!data[cause]) break;
    wait_cycles(20);
    waited += 22;
    if (waited > limit) begin
      check(1'b0, $sformatf("%s: condition of cause %0d still live after %0d cycles", label,
                            cause, limit));
      break;
    end
  end
endtask

// once the condition is gone a re-arm clears every latched cause and the gates run again
task automatic sys_rearm_gone(input int axis, input string label);
  logic [31:0] data;
  bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(6);
  sys_status(axis, SYS_PROT_LATCHED, data);
  check(data == 32'h0, $sformatf("%s: latched causes %05h after a re-arm with the cause gone",
                                 label, data));
  check(u_dut.trip.tripped[axis] === 1'b0, $sformatf("%s: axis %0d still tripped after the re-arm",
                                                   label, axis));
  wait_running(axis, 40000);
endtask

// a threshold on the far side of the channel's value raises its flag at the next comparator
// output. A flag in cycle t latches its cause at the end of t, so the axis is tripped from t+1
// and its high sides are off from t+2.
task automatic sys_threshold_trip(input int axis, input int channel, input bit high,
                                  input bit short_state, input int dt_low, input string label);
  logic [31:0] saved;
  longint flag_at;
  longint off_at;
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
    end
  end
  check(flag_at >= 0, $sformatf("%s: no comparator flag", label));
  check(u_dut.trip.tripped[axis] === 1'b0, $sformatf("%s: axis %0d tripped in the cycle of the flag",
                                                   label, axis));
  @(negedge clk);
  check(u_dut.trip.tripped[axis] === 1'b1, $sformatf(
        "%s: axis %0d not tripped in the cycle after the flag", label, axis));
  sys_wait_high_off(axis, 20, off_at);
  check(off_at >= 0 && off_at - flag_at <= SYS_FLAG_BOUND, $sformatf(
        "%s: high sides off %0d cycles after the flag (bound %0d)", label, off_at - flag_at,
        SYS_FLAG_BOUND));
  sys_check_safe(axis, short_state, dt_low, label);
  sys_expect_latched(axis, cause, label);
  sys_rearm_present(axis, cause, label);
  sys_check_safe(axis, short_state, dt_low, {label, ", after the re-arm"});

  bus_write(cfg_addr(axis, CFG_SDM_FIRST + 4 + channel), saved);
  sys_wait_live_clear(axis, cause, 4 * SYS_COMPARATOR_INTERVAL, label);
  sys_rearm_gone(axis, label);
  wait_cycles(2000);
endtask

// comparator thresholds of the phases and the DC link, each cause under one safe state,
// with re-arms while the cause is present and after it is gone
task automatic test_sys_trip_thresholds();
  axis_setup_t setups[NUM_AXES];
  foreach (setups[i]) setups[i] = default_setup();
  watchdog_limit = 400_000;
  bring_up(4'b0011, setups, 1'b0);
  bus_write(axis_addr(1, AX_CTRL), sys_ctrl(1'b1));
  set_reference(0, 0.0, 0.1);
  set_reference(1, 0.0, 0.1);
  wait_cycles(4000);

  sys_threshold_trip(0, 0, 1'b1, 1'b0, setups[0].dt_low, "phase a over-current, all-off");
  sys_threshold_trip(0, 2, 1'b0, 1'b0, setups[0].dt_low, "phase c under-current, all-off");
  sys_threshold_trip(1, 3, 1'b1, 1'b1, setups[1].dt_low, "DC-link over-voltage, low-side short");
  sys_threshold_trip(1, 3, 1'b0, 1'b1, setups[1].dt_low, "DC-link under-voltage, low-side short");
  sys_threshold_trip(1, 1, 1'b1, 1'b1, setups[1].dt_low, "phase b over-current, low-side short");
  for (int axis = 0; axis < 2; axis++) begin
    check(u_driver.violations(axis) == 0, $sformatf("axis %0d gate driver violations", axis));
  end
endtask

// driver fault pin of one leg, and the same pin with its cause scoped to every axis
task automatic sys_pin_trip(input int axis, input int leg, input string label);
  longint pin;
  longint off_at;
  fault_pin(axis, leg, 1'b1, pin);
  sys_wait_high_off(axis, 20, off_at);
  check(off_at >= 0 && off_at - pin <= SYS_PIN_BOUND, $sformatf(
        "%s: high sides off %0d cycles after the pin (bound %0d)", label, off_at - pin,
        SYS_PIN_BOUND));
  sys_check_safe(axis, 1'b0, 0, label);
  sys_expect_latched(axis, CAUSE_DRV_FAULT0 + leg, label);
  sys_rearm_present(axis, CAUSE_DRV_FAULT0 + leg, label);
  fault_pin(axis, leg, 1'b0, pin);
  sys_wait_live_clear(axis, CAUSE_DRV_FAULT0 + leg, 200, label);
  sys_rearm_gone(axis, label);
endtask

task automatic sys_scope_trip();
  logic [31:0] data;
  longint pin;
  longint at;
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 1), 32'h1 << CAUSE_DRV_FAULT0);
  fault_pin(0, 0, 1'b1, pin);
  sys_wait_tripped(1, 20, "scope all", at);
  sys_check_safe(1, 1'b0, 0, "scope all, axis 1");
  sys_status(1, SYS_PROT_LATCHED, data);
  check(data == 32'h0, $sformatf("scope all: axis 1 latched %05h of its own", data));
  sys_status(1, SYS_PROT_STATE, data);
  check(data[7:4] == 4'b0001, $sformatf("scope all: axis 1 PROT_STATE %08h, axis 0 not named",
                                        data));

  // axis 1 stays tripped until axis 0 is re-armed with its pin released
  bus_write(axis_addr(1, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(6);
  check(u_dut.trip.tripped[1] === 1'b1, "scope all: axis 1 released by its own re-arm");
  fault_pin(0, 0, 1'b0, pin);
  sys_wait_live_clear(0, CAUSE_DRV_FAULT0, 200, "scope all");
  check(u_dut.trip.tripped[1] === 1'b1, "scope all: axis 1 released before axis 0 was re-armed");
  sys_rearm_gone(0, "scope all, axis 0");
  check(u_dut.trip.tripped[1] === 1'b0, "scope all: axis 1 tripped after axis 0 was re-armed");
  wait_running(1, 40000);
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 1), 32'h0);
endtask

// modulator outputs of axis 0, by channel; generate scopes need constant indices
task automatic sys_force_bits(input int channel, input int value);
  case (channel)
    0: g_axis[0].g_channel[0].u_mod.set_force(value);
    1: g_axis[0].g_channel[1].u_mod.set_force(value);
    2: g_axis[0].g_channel[2].u_mod.set_force(value);
    default: g_axis[0].g_channel[3].u_mod.set_force(value);
  endcase
endtask

task automatic sys_return_clock(input bit on);
  g_axis[0].g_channel[0].u_mod.set_return(on, 3.0);
  g_axis[0].g_channel[1].u_mod.set_return(on, 3.0);
  g_axis[0].g_channel[2].u_mod.set_return(on, 3.0);
  g_axis[0].g_channel[3].u_mod.set_return(on, 3.0);
endtask

// SDM_LIMIT: CLK_LIMIT, LOCK_LIMIT, STUCK_LIMIT
function automatic logic [31:0] sys_sdm_limit(input int clock, input int lock, input int stuck);
  return 32'(clock) | (32'(lock) << 8) | (32'(stuck) << 16);
endfunction

function automatic logic [31:0] sys_sdm_filter(input int osr);
  return 32'(osr) | (32'd3 << 16) | (32'd16 << 24);
endfunction

// a stuck bit stream of phase b; its comparator causes are disabled meanwhile, because the
// stream drives the comparator to full scale
task automatic sys_stuck_trip();
  localparam int CHANNEL = 1;
  logic [31:0] enable;
  longint at;
  enable = (SYS_PROT_DEFAULT | (32'h1 << CAUSE_STUCK))
      & ~(32'h1 << (CAUSE_CMP_HIGH0 + CHANNEL)) & ~(32'h1 << (CAUSE_CMP_LOW0 + CHANNEL));
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0), enable);
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 2), sys_sdm_limit(8, 0, 64));
  sys_force_bits(CHANNEL, 1);
  sys_wait_tripped(0, 5000, "stuck bit", at);
  sys_check_safe(0, 1'b0, 0, "stuck bit");
  sys_expect_latched(0, CAUSE_STUCK, "stuck bit");
  sys_rearm_present(0, CAUSE_STUCK, "stuck bit");
  sys_force_bits(CHANNEL, -1);
  sys_wait_live_clear(0, CAUSE_STUCK, 500, "stuck bit");

  // the comparator returns from full scale before its causes are enabled again
  wait_cycles(6 * SYS_COMPARATOR_INTERVAL);
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0), SYS_PROT_DEFAULT);
  sys_rearm_gone(0, "stuck bit");
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 2), sys_sdm_limit(8, 0, 0));
endtask

// no returned modulator clock on axis 0; CLK_LIMIT is 8 periods
task automatic sys_clock_trip();
  longint at;
  sys_return_clock(1'b0);
  sys_wait_tripped(0, 2000, "missing clock", at);
  sys_check_safe(0, 1'b0, 0, "missing clock");
  sys_expect_latched(0, CAUSE_CLK_MISSING, "missing clock");
  sys_rearm_present(0, CAUSE_CLK_MISSING, "missing clock");
  sys_return_clock(1'b1);
  sys_wait_live_clear(0, CAUSE_CLK_MISSING, 500, "missing clock");
  sys_rearm_gone(0, "missing clock");
endtask

// an OSR that does not divide the event interval (2000 cycles against 48 x 20) loses lock
// at every event; LOCK_LIMIT 2
task automatic sys_lock_trip(input int osr);
  longint at;
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0), SYS_PROT_DEFAULT | (32'h1 << CAUSE_LOCK));
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 2), sys_sdm_limit(8, 2, 0));
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 0), sys_sdm_filter(48));
  sys_wait_tripped(0, 20000, "lock", at);
  sys_check_safe(0, 1'b0, 0, "lock");
  sys_expect_latched(0, CAUSE_LOCK, "lock");
  sys_rearm_present(0, CAUSE_LOCK, "lock");
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 0), sys_sdm_filter(osr));
  sys_wait_live_clear(0, CAUSE_LOCK, 20000, "lock");
  sys_rearm_gone(0, "lock");
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0), SYS_PROT_DEFAULT);
endtask

// an illegal encoder transition (A and B together) with the illegal-transition check on;
// the flag holds until its enable is cleared
task automatic sys_encoder_trip();
  longint at;
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0), SYS_PROT_DEFAULT | (32'h1 << CAUSE_ENCODER));
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 4), 32'h1 << 26);
  wait_cycles(20);
  g_axis[0].u_enc.jump(2);
  sys_wait_tripped(0, 200, "encoder", at);
  sys_check_safe(0, 1'b0, 0, "encoder");
  sys_expect_latched(0, CAUSE_ENCODER, "encoder");
  sys_rearm_present(0, CAUSE_ENCODER, "encoder");
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 4), 32'h0);
  sys_wait_live_clear(0, CAUSE_ENCODER, 200, "encoder");
  sys_rearm_gone(0, "encoder");
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0), SYS_PROT_DEFAULT);
endtask

// driver fault, scope all, stuck bit, missing clock, lock and encoder on axes 0 and 1 (all-off)
task automatic test_sys_trip_sensors();
  axis_setup_t setups[NUM_AXES];
  foreach (setups[i]) setups[i] = default_setup();
  watchdog_limit = 600_000;
  bring_up(4'b0011, setups, 1'b0);
  set_reference(0, 0.0, 0.1);
  set_reference(1, 0.0, 0.1);
  wait_cycles(4000);

  sys_pin_trip(0, 1, "driver fault leg b");
  wait_cycles(2000);
  sys_scope_trip();
  wait_cycles(2000);
  sys_stuck_trip();
  wait_cycles(2000);
  sys_clock_trip();
  wait_cycles(2000);
  sys_lock_trip(setups[0].osr);
  wait_cycles(2000);
  sys_encoder_trip();
  wait_cycles(2000);
  for (int axis = 0; axis < 2; axis++) begin
    check(u_driver.violations(axis) == 0, $sformatf("axis %0d gate driver violations", axis));
  end
endtask

// scheduler causes: a loop timer of 16 cycles, the shortest, against a deadline of 16
// cycles makes every job late (overrun); skipped slots from a stuck channel whose causes
// are disabled make a run of events without a job (missed)
task automatic test_sys_trip_scheduler();
  axis_setup_t setups[NUM_AXES];
  sid_prm_mode_t mode;
  logic [31:0] data;
  logic [31:0] earlier;
  logic [31:0] enable;
  longint at;
  foreach (setups[i]) setups[i] = default_setup();
  watchdog_limit = 400_000;
  bring_up(4'b0001, setups, 1'b0);
  set_reference(0, 0.0, 0.1);
  wait_cycles(4000);

  // overrun: with a loop timer of 64 cycles a control job is issued before the next event
  // but its compares come after the deadline, so jobs are late; the cause is enabled once
  // that is seen
  sys_status(0, SYS_SCHED_OVERRUN, earlier);
  bus_read(active_addr(0, PRM_MODE), data);
  mode = sid_prm_mode_t'(data);
  mode.async_enable = 1'b1;
  bus_write(shadow_addr(0, PRM_TIMER), 32'd64);
  bus_write(shadow_addr(0, PRM_MODE), 32'(mode));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  wait_cycles(3000);
  sys_status(0, SYS_SCHED_OVERRUN, data);
  note($sformatf("overruns under a 64-cycle timer: refill %0d to %0d, late %0d to %0d",
                 earlier[15:0], data[15:0], earlier[31:16], data[31:16]));
  check(data[31:16] > earlier[31:16], "overrun: no late overrun counted with a deadline of 64 cycles");
  check(u_dut.trip.tripped[0] === 1'b0, "overrun: tripped with the overrun cause disabled");
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0), SYS_PROT_DEFAULT | (32'h1 << CAUSE_OVERRUN));
  sys_wait_tripped(0, 2000, "overrun", at);
  sys_check_safe(0, 1'b0, 0, "overrun");
  sys_expect_latched(0, CAUSE_OVERRUN, "overrun");

  // back to synchronous sampling; the commit applies without a job while tripped
  mode.async_enable = 1'b0;
  bus_write(shadow_addr(0, PRM_TIMER), 32'(setups[0].timer));
  bus_write(shadow_addr(0, PRM_MODE), 32'(mode));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  wait_cycles(4 * setups[0].period);
  sys_rearm_gone(0, "overrun");
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0), SYS_PROT_DEFAULT);
  wait_cycles(4000);

  // missed: MISSED_LIMIT 2, phase c stuck with its causes disabled, so its slots are skipped
  enable = SYS_PROT_DEFAULT & ~(32'h1 << (CAUSE_CMP_HIGH0 + 2)) & ~(32'h1 << (CAUSE_CMP_LOW0 + 2));
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0), enable);
  bus_write(cfg_addr(0, CFG_SCHED_FIRST + 0), 32'd2);
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 2), sys_sdm_limit(8, 0, 64));
  sys_status(0, SYS_SCHED_SKIPPED, earlier);
  sys_force_bits(2, 0);
  sys_wait_tripped(0, 20000, "missed", at);
  sys_check_safe(0, 1'b0, 0, "missed");
  sys_status(0, SYS_PROT_LATCHED, data);
  check(data == (32'h1 << CAUSE_MISSED), $sformatf("missed: latched causes %05h", data));
  sys_status(0, SYS_SCHED_SKIPPED, data);
  check(data[15:0] >= earlier[15:0] + 2, $sformatf("missed: skipped events %0d to %0d",
                                                  earlier[15:0], data[15:0]));
  sys_force_bits(2, -1);
  wait_cycles(6 * SYS_COMPARATOR_INTERVAL);
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 2), sys_sdm_limit(8, 0, 0));
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0), SYS_PROT_DEFAULT);
  sys_rearm_gone(0, "missed");
  check(u_driver.violations(0) == 0, "gate driver violations");
endtask

// a core reset alone and a host reset alone while two axes switch, each followed by APB
// transfers whose first cycle is the first cycle after the reset
task automatic sys_core_reset_pulse(input int cycles);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
endtask

task automatic test_sys_reset_first_access();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  logic slverr;
  foreach (setups[i]) setups[i] = default_setup();
  watchdog_limit = 300_000;
  corner_bring_up(4'b0011, setups);
  set_reference(0, 0.0, 0.1);
  set_reference(1, 0.0, 0.1);
  wait_cycles(3000);
  check(u_dut.cfg.pwm_status[0][0][17] === 1'b1 && u_dut.cfg.pwm_status[1][0][17] === 1'b1,
        "stimulus: gates not running before the core reset");

  // core reset: the reset cause is latched in the first cycle, and the read's setup cycle
  sys_core_reset_pulse(8);
  bus_read_raw(status_addr(0, SYS_PROT_LATCHED), data, slverr);
  check(!slverr, "PROT_LATCHED read in the first cycle after a core reset answered PSLVERR");
  check(data == (32'h1 << CAUSE_RESET), $sformatf(
        "PROT_LATCHED %05h in the first cycle after a core reset", data));
  bus_read(REG_CAP_STATUS, data);
  check(data == 32'h0, $sformatf("CAP_STATUS %08h after a core reset", data));
  bus_read(axis_addr(0, AX_CTRL), data);
  check(data == (32'hf << AX_CTRL_CH_EN_LSB), $sformatf("AX_CTRL %08h after a core reset", data));
  check(gate == '0, $sformatf("gates %06h after a core reset", gate));

  // an ARM write whose setup is in the first cycle is taken
  sys_core_reset_pulse(4);
  bus_write(REG_CAP_CTRL, 32'h1 << CAP_CTRL_ARM);
  wait_cycles(2);
  bus_read(REG_CAP_STATUS, data);
  check(data[1:0] == 2'(CAP_RUN), $sformatf("CAP_STATUS %08h after an ARM in the first cycle",
                                            data));

  // the axes again, then a host reset while they switch; a read that waits in its access
  // phase through the reset completes in the first cycle after it, against reset values
  start_axes(4'b0011);
  wait_running(0, 40000);
  wait_running(1, 40000);
  wait_cycles(2000);
  check(u_dut.cfg.pwm_status[0][0][17] === 1'b1 && u_dut.cfg.pwm_status[1][0][17] === 1'b1,
        "stimulus: gates not running before the host reset");
  @(posedge clk);
  presetn <= 1'b0;
  fork
    begin
      repeat (8) @(posedge clk);
      presetn <= 1'b1;
    end
  join_none
  bus_read_raw(axis_addr(0, AX_CTRL), data, slverr);
  check(!slverr && data == 32'h0, $sformatf(
        "AX_CTRL read across a host reset: %08h, PSLVERR %0b", data, slverr));
  wait_cycles(20);
  check(gate == '0, $sformatf("gates %06h after a host reset", gate));
  check(u_dut.trip.tripped[1:0] === 2'b00, "a host reset tripped the axes");

  // a read whose setup is the first cycle after a host reset
  bus_write(REG_GLB_IRQ_ENABLE, 32'h3);
  @(posedge clk);
  presetn <= 1'b0;
  repeat (6) @(posedge clk);
  presetn <= 1'b1;
  bus_read_raw(REG_GLB_IRQ_ENABLE, data, slverr);
  check(!slverr && data == 32'h0, $sformatf(
        "GLB_IRQ_ENABLE in the first cycle after a host reset: %08h, PSLVERR %0b", data, slverr));
  for (int axis = 0; axis < 2; axis++) begin
    check(u_driver.violations(axis) == 0, $sformatf("axis %0d gate driver violations", axis));
  end

  // the two core resets come before the axes run again, and the host reset may cross a job
  jsb_report(4'b0011, "jobs around the resets");
  for (int axis = 0; axis < 2; axis++) jsb_check_resets(axis, 1, 0, 1, "jobs around the resets");
endtask

// Jobs across resets: axes 0 and 1 run PI half a carrier period apart under the job scoreboard,
// and each reset is asserted in a chosen cycle of a control job of one axis, counted from its
// issue, or between jobs. Every job that no host reset crosses is scored, and the first job of
// each axis after a reset must carry restart.
localparam int RESET_JOBS_AXES = 4'b0011;

axis_setup_t reset_jobs_setups[NUM_AXES];
int reset_jobs_crossed[NUM_AXES];
int reset_jobs_resets;

task automatic reset_jobs_references();
  set_reference(0, 0.0, 0.1);
  set_reference(1, 0.05, -0.1);
  jsb_wait_records(0, 4);
  jsb_wait_records(1, 4);
endtask

task automatic reset_jobs_start();
  foreach (reset_jobs_setups[i]) reset_jobs_setups[i] = default_setup();
  reset_jobs_setups[1].phase = 1000;
  foreach (reset_jobs_crossed[i]) reset_jobs_crossed[i] = 0;
  reset_jobs_resets = 0;
  watchdog_limit = cycle + 400_000;
  corner_bring_up(RESET_JOBS_AXES, reset_jobs_setups);
  reset_jobs_references();
endtask

// hold jobs of the enabled axes under the reset cause, before the re-arm
task automatic reset_jobs_hold(input string label);
  int held[NUM_AXES];
  longint start;
  bit waiting;
  held = jsb_hold_jobs;
  start = cycle;
  do begin
    wait_cycles(100);
    waiting = 1'b0;
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      if (RESET_JOBS_AXES[axis] && jsb_hold_jobs[axis] < held[axis] + 2) waiting = 1'b1;
    end
  end while (waiting && cycle - start < 30000);
  check(!waiting, $sformatf("%s: stimulus: fewer than two hold jobs per axis before the re-arm",
                            label));
endtask

// One reset of the given length from cycle delay of the next control job of an axis. The job
// reads the active set from its cycle 2 to its end, at least 56 cycles after its issue, so a
// host reset from cycle 20 or 40 crosses it, and one from cycle 300 falls between the jobs of
// both axes.
task automatic reset_jobs_pulse(input bit host, input int axis, input int delay, input int cycles,
                                input string label);
  longint at;
  int crossed_before;
  bit crossing;
  crossed_before = jsb_host_crossed[axis];
  crossing = host && delay >= 2 && delay < 56;
  wait_issue(axis, at);

  // Driven on falling edges, the reset is low at the rising edges that end cycles delay to
  // delay + cycles - 1 of the job for the design and its checkers alike. A one-cycle pulse
  // driven at a rising edge reached the design but not the disable of its assertions.
  repeat (delay) @(negedge clk);
  if (host) presetn <= 1'b0;
  else rst_n <= 1'b0;
  repeat (cycles) @(negedge clk);
  if (host) presetn <= 1'b1;
  else rst_n <= 1'b1;
  reset_jobs_resets++;
  note($sformatf("%s: %0d-cycle %s reset from cycle %0d of the axis %0d job issued at %0d", label,
                 cycles, host ? "host" : "core", delay, axis, at));
  if (crossing) reset_jobs_crossed[axis]++;
  wait_cycles(100);
  check(gate[11:0] == '0, $sformatf("%s: gates %03h after the reset", label, gate[11:0]));

  // back to running: a host reset took the configuration, a core reset the enables and the
  // coefficients, and the reset cause holds the axes in hold jobs until the re-arm
  if (host) begin
    for (int index = 0; index < NUM_AXES; index++) begin
      if (RESET_JOBS_AXES[index]) setup_axis(index, reset_jobs_setups[index], 1'b0);
    end
    start_axes(RESET_JOBS_AXES);
  end else begin
    for (int index = 0; index < NUM_AXES; index++) begin
      if (!RESET_JOBS_AXES[index]) continue;
      bus_write(axis_addr(index, AX_CTRL), (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB));
      bus_write(axis_addr(index, AX_CMD), 32'h1 << AX_CMD_COMMIT);
      wait_commit_bus(index);
    end
    reset_jobs_hold(label);
    rearm_axes(RESET_JOBS_AXES);
  end
  for (int index = 0; index < NUM_AXES; index++) begin
    if (RESET_JOBS_AXES[index]) wait_running(index, 30000);
  end
  reset_jobs_references();
  check(jsb_host_crossed[axis] == crossed_before + int'(crossing), $sformatf(
        "%s: %0d jobs of axis %0d left unscored across the reset", label,
        jsb_host_crossed[axis] - crossed_before, axis));
endtask

task automatic reset_jobs_finish(input string label);
  jsb_report(RESET_JOBS_AXES, label);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!RESET_JOBS_AXES[axis]) continue;
    jsb_check_resets(axis, reset_jobs_resets, reset_jobs_crossed[axis], reset_jobs_crossed[axis],
                     label);
  end
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    check(u_driver.violations(axis) == 0, $sformatf("%s: axis %0d gate driver violations", label,
                                                   axis));
  end
endtask

// hysteresis limits that hold changes back: a dwell longer than the interval between
// decisions, then a rate of one token per period longer than it, under each form. The
// comparator outputs of axis 0 come every 320 cycles and its sample events every 500.
task automatic sys_hyst_phase(input sid_law_e law, input int dwell, input int rate_period,
                              input int burst, input int cycles, input string label);
  logic [31:0] mode;
  logic [31:0] held_before;
  logic [31:0] held_after;
  logic [31:0] state;
  bus_read(active_addr(0, PRM_MODE), mode);
  mode[1:0] = 2'(law);
  bus_write(shadow_addr(0, PRM_MODE), mode);
  bus_write(shadow_addr(0, PRM_HYST_DWELL), 32'(dwell));
  bus_write(shadow_addr(0, PRM_HYST_RATE), {8'h0, 8'(burst), 16'(rate_period)});
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  wait_cycles(4000);
  sys_status(0, ST_HYST_FIRST + 0, state);
  check(state[3] && state[4] == (law == LAW_HYST_LIM), $sformatf(
        "%s: HYST_STATE %08h, armed under the %s form expected", label, state,
        law == LAW_HYST_LIM ? "limited" : "variable"));
  hyst_dwell_limit = dwell;
  hyst_rate_period = rate_period;
  hyst_burst = burst == 0 ? 1 : burst;
  sys_status(0, ST_HYST_FIRST + 5, held_before);
  hyst_gate_clear();
  hyst_gate_check = 1'b1;
  wait_cycles(cycles);
  hyst_gate_check = 1'b0;
  sys_status(0, ST_HYST_FIRST + 5, held_after);
  note($sformatf("%s: %0d changes, shortest gap %0d cycles, most in one window %0d, %0d held",
                 label, hyst_changes, hyst_min_gap, hyst_max_window,
                 16'(held_after[31:16] - held_before[31:16])));
  check(hyst_changes > 1, $sformatf("%s: stimulus: %0d changes at the gates", label,
                                    hyst_changes));
  check(held_after[31:16] != held_before[31:16], $sformatf(
        "%s: stimulus: no change held back (HELD %0d)", label, held_after[31:16]));
  check(hyst_dwell_violations == 0, $sformatf("%s: %0d changes closer than the dwell of %0d",
                                              label, hyst_dwell_violations, dwell));
  check(hyst_rate_violations == 0, $sformatf("%s: %0d windows over the rate limit", label,
                                             hyst_rate_violations));
endtask

task automatic test_sys_hyst_holds();
  axis_setup_t setup;
  hyst_setup_t hs;
  watchdog_limit = 500_000;
  setup = hyst_axis_setup(LAW_HYST_LIM);
  setup.law = LAW_HYST_VAR;
  hs = hyst_default(LAW_HYST_VAR);
  hs.dwell = 0;
  hs.rate_period = 0;
  hyst_bring_up(setup, hs);
  hyst_set_reference(0, 0.0, 0.2);
  wait_cycles(10000);
  sys_hyst_phase(LAW_HYST_VAR, 700, 0, 1, 25000, "variable form, dwell 700");
  sys_hyst_phase(LAW_HYST_VAR, 0, 3000, 1, 25000, "variable form, one token per 3000 cycles");
  sys_hyst_phase(LAW_HYST_LIM, 1100, 0, 1, 25000, "limited form, dwell 1100");
  sys_hyst_phase(LAW_HYST_LIM, 0, 3000, 1, 25000, "limited form, one token per 3000 cycles");
  sys_threshold_trip(0, 0, 1'b1, 1'b0, setup.dt_low, "phase a over-current under hysteresis");
  check(u_driver.violations(0) == 0, "gate driver violations");
endtask

// ring model: every taken record by its slot, found from WPTR advancing past it
logic [CAP_RECORD_W-1:0] sys_ring[CAP_DEPTH];
bit sys_ring_written[CAP_DEPTH];
logic [CAP_RECORD_W-1:0] sys_last_record;
logic [7:0] sys_wptr_q = '0;
bit sys_ring_on = 1'b0;
int sys_ring_taken = 0;

always @(negedge clk) begin
  logic [7:0] wptr;
  wptr = u_dut.cfg.cap_status[CAP_ST_WPTR_LSB+:8];
  if (sys_ring_on && wptr != sys_wptr_q) begin
    check(wptr == sys_wptr_q + 8'd1, $sformatf("ring: WPTR moved from %0d to %0d", sys_wptr_q,
                                               wptr));
    sys_ring[sys_wptr_q] = sys_last_record;
    sys_ring_written[sys_wptr_q] = 1'b1;
    sys_ring_taken++;
  end
  sys_wptr_q = wptr;
  if (u_dut.rec.valid === 1'b1) sys_last_record = u_dut.rec.data;
end

function automatic void sys_ring_clear();
  foreach (sys_ring_written[slot]) sys_ring_written[slot] = 1'b0;
  sys_ring_taken = 0;
endfunction

// one window read of a slot against the model; returns the access-phase cycles with PREADY
// low, two, or three when the read waited for a record write
task automatic sys_window_read(input int slot, input int word, input string label,
                               output int waits);
  logic [31:0] data;
  logic slverr;
  bus_read_raw(CAP_WINDOW_BASE + PADDR_W'(16 * slot + 4 * word), data, slverr);
  waits = sys_access_low;
  check(!slverr, $sformatf("%s: window read of slot %0d word %0d answered PSLVERR", label, slot,
                           word));
  check(sys_ring_written[slot] && data == sys_ring[slot][32*word+:32], $sformatf(
        "%s: slot %0d word %0d read %08h, record written there %08h", label, slot, word, data,
        sys_ring[slot][32*word+:32]));
  check(waits == 2 || waits == 3, $sformatf("%s: window read with PREADY low in %0d access cycles",
                                            label, waits));
endtask

task automatic sys_wait_cap_state(input sid_cap_state_e state, input int limit, input string label);
  longint start;
  start = cycle;
  while (u_dut.cfg.cap_status[1:0] !== 2'(state) && cycle - start < limit) @(negedge clk);
  check(u_dut.cfg.cap_status[1:0] === 2'(state), $sformatf(
        "%s: capture state %0d, not %0d, after %0d cycles", label, u_dut.cfg.cap_status[1:0],
        state, limit));
endtask

// capture of four axes sampled at four points per period: the ring wraps, window reads meet
// record writes, a software trigger freezes it after POST_COUNT records, and a fault trigger
// with POST_COUNT 0 freezes it at once
task automatic test_sys_cap_ring(input bit with_park);
  localparam int POST = 16;
  axis_setup_t setups[NUM_AXES];
  logic [31:0] status;
  logic [31:0] data;
  logic slverr;
  longint start;
  longint pin;
  int waits;
  int waited_reads;
  int wptr;
  watchdog_limit = 600_000;
  sys_cap_bring_up(setups);

  // arm and let the ring wrap
  sys_ring_clear();
  sys_ring_on = 1'b1;
  bus_write(REG_CAP_CTRL, (32'h1 << CAP_CTRL_ARM) | (32'(POST) << CAP_CTRL_POST_LSB));
  sys_wait_cap_state(CAP_RUN, 10, "arm");
  start = cycle;
  while (u_dut.cfg.cap_status[CAP_ST_WRAPPED] !== 1'b1 && cycle - start < 80000) @(negedge clk);
  check(u_dut.cfg.cap_status[CAP_ST_WRAPPED] === 1'b1, "ring not wrapped in 80000 cycles");
  note($sformatf("ring wrapped after %0d cycles, %0d records", cycle - start, sys_ring_taken));

  // back-to-back reads of the newest slot while records arrive
  waited_reads = 0;
  for (int read = 0; read < 400; read++) begin
    wptr = int'(u_dut.cfg.cap_status[CAP_ST_WPTR_LSB+:8]);
    sys_window_read((wptr + CAP_DEPTH - 1) % CAP_DEPTH, read % 4, "running ring", waits);
    if (waits == 3) waited_reads++;
  end
  note($sformatf("400 window reads of a running ring, %0d waited for a record write",
                 waited_reads));
  check(waited_reads > 0, "stimulus: no window read met a record write");

  // software trigger, POST_COUNT records, frozen
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_CAP_TRIGGER);
  sys_wait_cap_state(CAP_FROZEN, 20000, "software trigger");
  wait_cycles(4);
  bus_read(REG_CAP_STATUS, status);
  check(status[CAP_ST_WRAPPED] && !status[CAP_ST_FAULT] && status[31:24] == 8'd0
        && 8'(status[15:8] - status[23:16]) == 8'(POST), $sformatf(
        "CAP_STATUS %08h after a software trigger with POST_COUNT %0d", status, POST));
  bus_read(REG_GLB_IRQ_STATUS, data);
  check(data[GLB_IRQ_CAP_TRIGGERED], "CAP_TRIGGERED not set when the ring froze");
  for (int age = 0; age < POST; age++) begin
    int slot;
    slot = (int'(status[23:16]) + age) % CAP_DEPTH;
    for (int word = 0; word < 4; word++) sys_window_read(slot, word, "frozen ring", waits);
  end

  // reads of the frozen ring while parked are refused
  if (with_park) begin
    sys_park_probe = 1'b1;
    bus_write(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK);
    start = cycle;
    while (u_dut.pm.parked !== 1'b1 && cycle - start < 5000) @(negedge clk);
    check(u_dut.pm.parked === 1'b1, "not parked within 5000 cycles");
    wait_cycles(4);
    for (int word = 0; word < 4; word++) begin
      bus_read_raw(CAP_WINDOW_BASE + PADDR_W'(16 * int'(status[23:16]) + 4 * word), data,
                   slverr);
      check(slverr && data == 32'h0, $sformatf("window read while parked: %08h, PSLVERR %0b",
                                               data, slverr));
    end
    bus_write(REG_GLB_CTRL, 32'h0);
    for (int axis = 0; axis < NUM_AXES; axis++) wait_running(axis, 40000);
    sys_park_probe = 1'b0;
  end

  // fault trigger with POST_COUNT 0: a driver fault of axis 2 freezes the ring at once
  sys_ring_on = 1'b0;
  bus_write(REG_CAP_CTRL, (32'h1 << CAP_CTRL_ARM) | (32'h1 << CAP_CTRL_FAULT_TRIGGER));
  sys_wait_cap_state(CAP_RUN, 10, "arm with the fault trigger");
  wait_cycles(3000);
  fault_pin(2, 0, 1'b1, pin);
  sys_wait_cap_state(CAP_FROZEN, 20, "fault trigger");
  bus_read(REG_CAP_STATUS, status);
  check(status[CAP_ST_FAULT] && status[31:24] == 8'd0 && status[23:16] == status[15:8],
        $sformatf("CAP_STATUS %08h after a fault trigger with POST_COUNT 0", status));
  fault_pin(2, 0, 1'b0, pin);
  wait_cycles(10);
  sys_rearm_gone(2, "after the fault trigger");
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    check(u_driver.violations(axis) == 0, $sformatf("axis %0d gate driver violations", axis));
  end
endtask

// a loop timer of 16 cycles: every event refills a slot that is still triggered, in the
// cycle in which the time counter reaches that slot's deadline (16 cycles after its event),
// so both the refill and the late counter advance at each of them
task automatic test_sys_overrun_coincident();
  axis_setup_t setups[NUM_AXES];
  sid_prm_mode_t mode;
  logic [31:0] data;
  logic [31:0] earlier;
  foreach (setups[i]) setups[i] = default_setup();
  watchdog_limit = 200_000;
  bring_up(4'b0001, setups, 1'b0);
  set_reference(0, 0.0, 0.1);
  wait_cycles(2000);
  bus_read(active_addr(0, PRM_MODE), data);
  mode = sid_prm_mode_t'(data);
  mode.async_enable = 1'b1;
  bus_write(shadow_addr(0, PRM_TIMER), 32'd16);
  bus_write(shadow_addr(0, PRM_MODE), 32'(mode));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  wait_cycles(500);
  sys_status(0, SYS_SCHED_OVERRUN, earlier);
  wait_cycles(2000);
  sys_status(0, SYS_SCHED_OVERRUN, data);
  note($sformatf("2000 cycles under a 16-cycle timer: refills %0d, late %0d",
                 data[15:0] - earlier[15:0], data[31:16] - earlier[31:16]));
  check(data[15:0] - earlier[15:0] > 100, "stimulus: fewer than 100 refills in 2000 cycles");
  check(data[31:16] - earlier[31:16] >= data[15:0] - earlier[15:0], $sformatf(
        "%0d refills at the deadline of their slot but %0d late overruns",
        data[15:0] - earlier[15:0], data[31:16] - earlier[31:16]));
endtask

// park entered and left while four axes switch and records are captured: window reads while
// parked are refused and succeed again after the exit

always @(negedge clk) begin
  if (sys_park_probe) begin
    if (u_dut.pm.parked !== sys_parked_q || u_dut.pm.en_axis !== sys_en_axis_q) begin
      note($sformatf("park probe: parked %0b en_axis %b sample.valid %b comp.valid %b",
                     u_dut.pm.parked, u_dut.pm.en_axis, u_dut.sample.valid, u_dut.comp.valid));
    end
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      if (!(u_dut.cfg.axis_enable[axis] && u_dut.pm.en_axis[axis])
          && (u_dut.sample.valid[axis] === 1'b1 || u_dut.comp.valid[axis] === 1'b1)) begin
        note($sformatf("park probe: axis %0d stopped with sample.valid %b comp.valid %b", axis,
                       u_dut.sample.valid[axis], u_dut.comp.valid[axis]));
      end
    end
  end
  sys_parked_q = u_dut.pm.parked;
  sys_en_axis_q = u_dut.pm.en_axis;
end

task automatic sys_cap_bring_up(output axis_setup_t setups[NUM_AXES]);
  foreach (setups[i]) begin
    setups[i] = hyst_axis_setup(LAW_HYST_LIM);
    setups[i].law = LAW_PI;
  end
  bring_up(4'b1111, setups, 1'b0);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    set_reference(axis, 0.0, 0.05 * real'(axis + 1));
    bus_write(axis_addr(axis, AX_CTRL), sys_ctrl(1'b0) | (32'h1 << AX_CTRL_CAPTURE));
  end
endtask

task automatic test_sys_cap_park();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  logic slverr;
  longint start;
  int waits;
  int wptr;
  watchdog_limit = 400_000;
  sys_cap_bring_up(setups);
  sys_ring_clear();
  sys_ring_on = 1'b1;
  bus_write(REG_CAP_CTRL, 32'h1 << CAP_CTRL_ARM);
  sys_wait_cap_state(CAP_RUN, 10, "arm");
  wait_cycles(4000);
  check(sys_ring_taken > 8, $sformatf("stimulus: %0d records before the park", sys_ring_taken));
  wptr = int'(u_dut.cfg.cap_status[CAP_ST_WPTR_LSB+:8]);

  sys_park_probe = 1'b1;
  bus_write(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK);
  start = cycle;
  while (u_dut.pm.parked !== 1'b1 && cycle - start < 5000) @(negedge clk);
  check(u_dut.pm.parked === 1'b1, "not parked within 5000 cycles");
  wait_cycles(4);
  check(gate == '0, $sformatf("gates %06h while parked", gate));
  for (int word = 0; word < 4; word++) begin
    bus_read_raw(CAP_WINDOW_BASE + PADDR_W'(16 * ((wptr + CAP_DEPTH - 1) % CAP_DEPTH) + 4 * word),
                 data, slverr);
    check(slverr && data == 32'h0, $sformatf(
          "window read while parked: %08h, PSLVERR %0b", data, slverr));
  end
  wait_cycles(1000);
  bus_write(REG_GLB_CTRL, 32'h0);
  for (int axis = 0; axis < NUM_AXES; axis++) wait_running(axis, 40000);
  sys_park_probe = 1'b0;
  wait_cycles(2000);
  wptr = int'(u_dut.cfg.cap_status[CAP_ST_WPTR_LSB+:8]);
  for (int word = 0; word < 4; word++) begin
    sys_window_read((wptr + CAP_DEPTH - 1) % CAP_DEPTH, word, "after the park", waits);
  end
  sys_ring_on = 1'b0;
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    check(u_driver.violations(axis) == 0, $sformatf("axis %0d gate driver violations", axis));
  end
endtask

// The requester is reset with the host in the first access cycle of a window read and leaves
// it, then sets up a read of another slot in the first or the second cycle after the reset,
// while the capture buffer still answers the dropped read. The host ignores that answer and
// requests the new read once it has come.
longint sys_cap_requests[$];
longint sys_cap_answers[$];

always @(negedge clk) begin
  if (u_dut.cap_bus.read === 1'b1) sys_cap_requests.push_back(cycle);
  if (u_dut.cap_bus.done === 1'b1) sys_cap_answers.push_back(cycle);
end

// cycle numbers, each after a space
function automatic string sys_cycle_list(input longint cycles[$]);
  string text;
  text = "";
  foreach (cycles[i]) text = {text, $sformatf(" %0d", cycles[i])};
  return text;
endfunction

task automatic sys_abandon_read(input int gap, input int dropped, input int taken, input int word);
  logic [31:0] data;
  logic slverr;
  int abandoned;
  string label;
  label = $sformatf("window read set up in cycle %0d after a read dropped by a host reset", gap + 1);
  abandoned = hx_abandoned;
  wait_cycles(4);
  sys_cap_requests.delete();
  sys_cap_answers.delete();

  // The reset is driven on falling edges, so that it is low at one rising edge alone, the one
  // that ends the first access cycle, and the bus checker sees it there whatever the order of
  // that edge's processes.
  fork
    begin
      u_apb.abandon(1'b0, CAP_WINDOW_BASE + PADDR_W'(16 * dropped + 4 * word), 1);
      if (gap > 0) @(posedge clk);
      bus_read_raw(CAP_WINDOW_BASE + PADDR_W'(16 * taken + 4 * word), data, slverr);
    end
    begin
      repeat (2) @(negedge clk);
      presetn <= 1'b0;
      @(negedge clk);
      presetn <= 1'b1;
    end
  join
  @(negedge clk);

  note($sformatf("%s: answered %0d cycles after its setup; capture bus requests in cycles%s, answers in%s",
                 label, hx_last.answer - hx_last.setup, sys_cycle_list(sys_cap_requests),
                 sys_cycle_list(sys_cap_answers)));
  check(hx_abandoned == abandoned + 1, $sformatf("%s: %0d transfers left by the requester", label,
                                                 hx_abandoned - abandoned));
  check(hx_last.host_reset == '0 && hx_last.addr == CAP_WINDOW_BASE + PADDR_W'(16 * taken + 4 * word),
        $sformatf("%s: the last transfer was at 0x%04h with host reset cycles %b", label,
                  hx_last.addr, hx_last.host_reset));
  check(!slverr && data == sys_ring[taken][32*word+:32], $sformatf(
        "%s: slot %0d word %0d read %08h, PSLVERR %0b; slot %0d holds %08h, the dropped slot %0d %08h",
        label, taken, word, data, slverr, taken, sys_ring[taken][32*word+:32], dropped,
        sys_ring[dropped][32*word+:32]));
  check(sys_cap_requests.size() == 2 && sys_cap_answers.size() == 2, $sformatf(
        "%s: %0d requests and %0d answers on the capture bus, two of each expected", label,
        sys_cap_requests.size(), sys_cap_answers.size()));
  if (sys_cap_requests.size() == 2 && sys_cap_answers.size() >= 1) begin
    check(sys_cap_requests[1] >= sys_cap_answers[0], $sformatf(
          "%s: new read requested in cycle %0d, before the dropped read's answer in cycle %0d",
          label, sys_cap_requests[1], sys_cap_answers[0]));
  end
endtask

task automatic test_sys_window_abandon();
  localparam int WORD = 3;
  axis_setup_t setups[NUM_AXES];
  logic [31:0] status;
  longint start;
  int newest;
  int older;
  foreach (setups[i]) setups[i] = default_setup();
  watchdog_limit = 200_000;
  bring_up(4'b0011, setups, 1'b0);
  set_reference(0, 0.0, 0.1);
  set_reference(1, 0.0, -0.1);
  for (int axis = 0; axis < 2; axis++) begin
    bus_write(axis_addr(axis, AX_CTRL), sys_ctrl(1'b0) | (32'h1 << AX_CTRL_CAPTURE));
  end

  // a few records of both axes, frozen at once by a software trigger with POST_COUNT 0
  sys_ring_clear();
  sys_ring_on = 1'b1;
  bus_write(REG_CAP_CTRL, 32'h1 << CAP_CTRL_ARM);
  sys_wait_cap_state(CAP_RUN, 10, "arm");
  start = cycle;
  while (sys_ring_taken < 6 && cycle - start < 40000) @(negedge clk);
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_CAP_TRIGGER);
  sys_wait_cap_state(CAP_FROZEN, 20, "software trigger");
  wait_cycles(4);
  sys_ring_on = 1'b0;
  bus_read(REG_CAP_STATUS, status);
  newest = (int'(status[15:8]) + CAP_DEPTH - 1) % CAP_DEPTH;
  older = (newest + CAP_DEPTH - 1) % CAP_DEPTH;
  check(sys_ring_written[newest] && sys_ring_written[older]
        && sys_ring[newest][32*WORD+:32] != sys_ring[older][32*WORD+:32], $sformatf(
        "stimulus: slots %0d and %0d not written with different records (CAP_STATUS %08h)", newest,
        older, status));

  // every transfer from here is checked against the reset rules
  build_reg_map();
  hx_follow_registers();
  hx_window_refused = 1'b0;
  hx_start();
  sys_abandon_read(0, newest, older, WORD);
  sys_abandon_read(1, older, newest, WORD);
  hx_on = 1'b0;
  hx_window_refused = 1'b1;
  note($sformatf("%0d transfers checked against the reset rules, %0d left at a host reset",
                 hx_checked, hx_abandoned));
  check(gate == '0, $sformatf("gates %06h after the host resets", gate));
  for (int axis = 0; axis < 2; axis++) begin
    check(u_driver.violations(axis) == 0, $sformatf("axis %0d gate driver violations", axis));
  end
endtask

`SID_TEST("sys_trip_thresholds", test_sys_trip_thresholds())
`SID_TEST("sys_trip_sensors", test_sys_trip_sensors())
`SID_TEST("sys_trip_scheduler", test_sys_trip_scheduler())
`SID_TEST("sys_reset_first_access", test_sys_reset_first_access())
`SID_TEST("sys_hyst_holds", test_sys_hyst_holds())
`SID_TEST("sys_cap_ring", test_sys_cap_ring(1'b0))
`SID_TEST("sys_cap_ring_park", test_sys_cap_ring(1'b1))
`SID_TEST("sys_overrun_coincident", test_sys_overrun_coincident())
`SID_TEST("sys_cap_park", test_sys_cap_park())
`SID_TEST("sys_window_abandon", test_sys_window_abandon())
