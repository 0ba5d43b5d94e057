// a point of the latency sweep: axis n runs at PHASE 500 x ((n + rotation) mod 4)
typedef struct {
  int divider;
  int osr;
  int event_delay;
  int rotation;
} sweep_point_t;

// The measured window is a whole number of carrier periods, so the datapath enable of the
// periodic load is counted without edge effects.
localparam int SWEEP_SETTLE = 500;
localparam int SWEEP_PERIODS = 2;

sweep_point_t sweep_points[$];

// ticks of the modulator clock, seen at the rising pin of channel 0 of axis 0 (the cycle
// after the tick), the last restart pulse and the tick offset of every sample event
longint sweep_tick = -1;
longint sweep_restart = -1;
int sweep_divider = 20;
int sweep_offset[NUM_AXES];
bit sweep_pin_before = 1'b0;
int sweep_write_latency = -1;

always @(negedge clk) begin
  if (sd_clk[0] === 1'b1 && !sweep_pin_before) sweep_tick = cycle - 1;
  sweep_pin_before = sd_clk[0] === 1'b1;
  if (u_dut.cfg.restart === 1'b1) sweep_restart = cycle;
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (u_dut.events.sample_event[axis] === 1'b1 && sweep_tick >= 0) begin
      sweep_offset[axis] = int'((cycle - sweep_tick) % longint'(sweep_divider));
    end
  end
end

function automatic void sweep_add(input int divider, input int osr, input int event_delay,
                                  input int rotation);
  sweep_point_t point;
  point.divider = divider;
  point.osr = osr;
  point.event_delay = event_delay;
  point.rotation = rotation;
  sweep_points.push_back(point);
endfunction

// event delays around the ticks of one divider, and the sinc3 group delay
function automatic void sweep_add_ticks(input int divider, input int osr, input int rotation);
  sweep_add(divider, osr, 0, rotation);
  sweep_add(divider, osr, 1, rotation);
  sweep_add(divider, osr, divider - 1, rotation);
  sweep_add(divider, osr, divider, rotation);
  sweep_add(divider, osr, divider + 1, rotation);
  sweep_add(divider, osr, 2 * divider, rotation);
  sweep_add(divider, osr, 3 * osr * divider / 2, rotation);
endfunction

function automatic void sweep_plan();
  int base_delays[] = '{0, 1, 10, 19, 20, 21, 39, 40, 41, 100, 1000, 1500, 1510};

  // divider 20, OSR 50, axis 0 first
  foreach (base_delays[i]) sweep_add(20, 50, base_delays[i], 0);

  // the staggers with another axis first
  for (int rotation = 1; rotation < NUM_AXES; rotation++) begin
    sweep_add(20, 50, 0, rotation);
    sweep_add(20, 50, 19, rotation);
    sweep_add(20, 50, 20, rotation);
    sweep_add(20, 50, 1500, rotation);
  end

  // divider and OSR at the edges of their ranges that still lock at 200 kHz
  sweep_add_ticks(16, 25, 0);
  sweep_add_ticks(16, 125, 0);
  sweep_add_ticks(25, 16, 0);
  sweep_add_ticks(40, 25, 0);
  sweep_add_ticks(40, 50, 0);
endfunction

function automatic string sweep_label(input sweep_point_t point);
  return $sformatf("divider %0d osr %0d delay %0d phases %0d %0d %0d %0d", point.divider, point.osr,
                   point.event_delay, 500 * ((0 + point.rotation) % 4),
                   500 * ((1 + point.rotation) % 4), 500 * ((2 + point.rotation) % 4),
                   500 * ((3 + point.rotation) % 4));
endfunction

function automatic axis_setup_t sweep_setup(input sweep_point_t point, input int axis);
  axis_setup_t setup;
  setup = deadbeat_setup();
  setup.osr = point.osr;
  setup.filter_share = sinc3_share_field(point.osr, point.divider, setup.period);
  setup.event_delay = point.event_delay;
  setup.phase = 500 * ((axis + point.rotation) % 4);
  return setup;
endfunction

task automatic sweep_enable(input bit enable);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_write(axis_addr(axis, AX_CTRL),
              enable ? (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB) : 32'h0);
  end
endtask

// Restart the carriers so that the first cycle after the pulse is a tick: a carrier point
// then falls on a tick, and an event delay that is a multiple of the divider too. The pulse
// follows the bus write by a fixed number of cycles, which the first restart measures.
task automatic sweep_restart_on_tick(input int divider);
  longint issued;
  longint since;
  since = cycle;
  while (sweep_tick <= since) @(posedge clk);
  if (sweep_write_latency < 0) begin
    @(posedge clk);
    issued = cycle;
    bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_RESTART);
    wait_cycles(4);
    sweep_write_latency = int'(sweep_restart - issued);
  end
  @(posedge clk);
  while ((cycle + sweep_write_latency + 1 - sweep_tick) % longint'(divider) != 0) @(posedge clk);
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_RESTART);
  wait_cycles(4);
  check((sweep_restart + 1 - sweep_tick) % longint'(divider) == 0, $sformatf(
        "restart in cycle %0d, tick in cycle %0d, divider %0d", sweep_restart, sweep_tick, divider));
endtask

// bring the four axes to a point: disabled, configured, enabled, restarted on a tick and
// re-armed, then running
task automatic sweep_configure(input sweep_point_t point, input sweep_point_t previous,
                               input bit first);
  sweep_enable(1'b0);
  wait_cycles(20);
  if (first || point.divider != previous.divider || point.osr != previous.osr) begin
    bus_write(REG_SDM_DIV, 32'(point.divider));
    for (int axis = 0; axis < NUM_AXES; axis++) setup_axis(axis, sweep_setup(point, axis));
  end else begin
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      axis_setup_t setup;
      setup = sweep_setup(point, axis);
      bus_write(cfg_addr(axis, CFG_PWM_FIRST + 0), 32'(setup.phase));
      bus_write(cfg_addr(axis, CFG_PWM_FIRST + 1), 32'(setup.event_delay));
    end
  end
  sweep_divider = point.divider;
  sweep_enable(1'b1);
  sweep_restart_on_tick(point.divider);
  wait_cycles(16);
  for (int axis = 0; axis < NUM_AXES; axis++) bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_REARM);
  for (int axis = 0; axis < NUM_AXES; axis++) wait_running(axis, 30000);
endtask

// one point: counters cleared, a missed event made a trip cause, then a window of whole
// carrier periods measured by the monitor and read back from the block
task automatic sweep_measure(input sweep_point_t point, output int worst, output real duty);
  logic [31:0] total_before;
  logic [31:0] dp_before;
  logic [31:0] total_after;
  logic [31:0] dp_after;
  logic [31:0] latency[NUM_AXES];
  logic [31:0] data;
  string registers;
  string measured;
  string offsets;
  string jobs;
  string label;
  axis_setup_t setup;
  label = sweep_label(point);
  setup = sweep_setup(point, 0);

  wait_cycles(SWEEP_SETTLE);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_write(cfg_addr(axis, CFG_SCHED_FIRST + 0), 32'h1_0001);
    bus_write(cfg_addr(axis, CFG_SCHED_FIRST + 0), 32'h0_0001);
  end
  read_pm_counts(total_before, dp_before);
  @(posedge clk);
  u_loop_monitor.open_window(LATENCY_TARGET);
  while (u_loop_monitor.window_total < longint'(SWEEP_PERIODS * 2 * setup.period)) @(posedge clk);
  u_loop_monitor.close_window();
  read_pm_counts(total_after, dp_after);
  wait_cycles(400);

  worst = 0;
  registers = "";
  measured = "";
  offsets = "";
  jobs = "";
  duty = u_loop_monitor.window_duty();
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bit near;
    bus_read(status_addr(axis, ST_SCHED_FIRST + 3), latency[axis]);
    near = u_loop_monitor.read_ready_near[axis];
    check(int'(latency[axis][15:0]) == u_loop_monitor.read_last[axis]
            || (near && int'(latency[axis][15:0]) == u_loop_monitor.read_previous_last[axis]),
          $sformatf("%s: axis %0d SCHED_LATENCY last %0d, monitor %0d", label, axis,
                    latency[axis][15:0], u_loop_monitor.read_last[axis]));
    check(int'(latency[axis][31:16]) <= LATENCY_TARGET && latency[axis][31:16] > 0, $sformatf(
          "%s: axis %0d SCHED_LATENCY largest %0d cycles (limit %0d)", label, axis,
          latency[axis][31:16], LATENCY_TARGET));
    check(u_loop_monitor.window_max[axis] <= LATENCY_TARGET, $sformatf(
          "%s: axis %0d %0d of %0d jobs measured over %0d cycles, worst %0d (limit %0d)", label,
          axis, u_loop_monitor.window_over[axis], u_loop_monitor.window_jobs[axis], LATENCY_TARGET,
          u_loop_monitor.window_max[axis], LATENCY_TARGET));
    check(u_loop_monitor.window_jobs[axis] >= SWEEP_PERIODS
            && u_loop_monitor.window_unanswered[axis] == 0
            && u_loop_monitor.window_jobs[axis] == u_loop_monitor.window_valids[axis],
          $sformatf("%s: axis %0d %0d samples, %0d answered by compares", label, axis,
                    u_loop_monitor.window_valids[axis], u_loop_monitor.window_jobs[axis]));
    if (int'(latency[axis][31:16]) > worst) worst = int'(latency[axis][31:16]);
    if (u_loop_monitor.window_max[axis] > worst) worst = u_loop_monitor.window_max[axis];
    registers = {registers, $sformatf(" %0d", latency[axis][31:16])};
    measured = {measured, $sformatf(" %0d", u_loop_monitor.window_max[axis])};
    offsets = {offsets, $sformatf(" %0d", sweep_offset[axis])};

    // no trip, overrun, skipped or missed event since the counters were cleared
    bus_read(status_addr(axis, ST_SCHED_FIRST + 0), data);
    check(data >= SWEEP_PERIODS, $sformatf("%s: axis %0d %0d jobs", label, axis, data));
    jobs = {jobs, $sformatf(" %0d", data)};
    bus_read(status_addr(axis, ST_SCHED_FIRST + 1), data);
    check(data == 0, $sformatf("%s: axis %0d overruns %08h", label, axis, data));
    bus_read(status_addr(axis, ST_SCHED_FIRST + 2), data);
    check(data == 0, $sformatf("%s: axis %0d skipped events %08h", label, axis, data));
    bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
    check(data == 0, $sformatf("%s: axis %0d latched trip causes %05h", label, axis, data));
    bus_write(cfg_addr(axis, CFG_SCHED_FIRST + 0), 32'h0);
  end
  check(duty <= DUTY_TARGET, $sformatf("%s: datapath enable duty %.2f%% (limit %.0f%%)", label,
                                        duty, DUTY_TARGET));

  note($sformatf(
       "%s: tick offsets%s, SCHED_LATENCY%s, monitor%s, duty %.2f%% (counters %.2f%%), jobs%s",
       label, offsets, registers, measured, duty,
       100.0 * real'(dp_after - dp_before) / real'(total_after - total_before), jobs));
endtask

// four deadbeat axes at 200 kHz with quarter-period carriers, over event delays on and
// between ticks, every stagger order and the divider and OSR edges
task automatic test_latency_sweep();
  axis_setup_t setups[NUM_AXES];
  sweep_point_t previous;
  int worst_latency;
  int worst_index;
  real worst_duty;
  int worst_duty_index;

  sweep_plan();
  watchdog_limit = 2_000_000;
  foreach (setups[i]) setups[i] = sweep_setup(sweep_points[0], i);
  for (int axis = 0; axis < NUM_AXES; axis++) plant_machine(axis, DB_LD, DB_LQ);
  bring_up(4'b1111, setups, 1'b0);
  for (int axis = 0; axis < NUM_AXES; axis++) set_reference(axis, 0.0, 0.04 * real'(axis + 1));

  worst_latency = -1;
  worst_index = 0;
  worst_duty = -1.0;
  worst_duty_index = 0;
  previous = sweep_points[0];
  foreach (sweep_points[i]) begin
    int latency;
    real duty;
    sweep_configure(sweep_points[i], previous, i == 0);
    sweep_measure(sweep_points[i], latency, duty);
    if (latency > worst_latency) begin
      worst_latency = latency;
      worst_index = i;
    end
    if (duty > worst_duty) begin
      worst_duty = duty;
      worst_duty_index = i;
    end
    previous = sweep_points[i];
  end

  note($sformatf("worst latency %0d cycles at %s (target %0d), worst duty %.2f%% at %s (target %.0f%%), %0d points",
                 worst_latency, sweep_label(sweep_points[worst_index]), LATENCY_TARGET, worst_duty,
                 sweep_label(sweep_points[worst_duty_index]), DUTY_TARGET, sweep_points.size()));
endtask

`SID_TEST("latency_sweep", test_latency_sweep())
