// a trip while a commit is pending (during its preparation), and trips whose tripped
// state rises in the cycle before, at and after the apply that comes with a job
task automatic test_corner_trip_commit();
  axis_setup_t setups[NUM_AXES];
  sid_prm_words_t sets[2];
  logic [31:0] data;
  logic [31:0] applies_before;
  longint pin;
  longint issue_a;
  longint issue_b;
  int hits;
  int apply_lead;
  foreach (setups[i]) setups[i] = default_setup();
  watchdog_limit = 700_000;
  corner_bring_up(4'b0001, setups);
  set_reference(0, 0.0, 0.2);
  jsb_wait_records(0, 10);
  read_active_set(0, sets[0]);
  sets[1] = sets[0];
  sets[1][PRM_KP_D] = coef_word(1.1);
  sets[1][PRM_KP_Q] = coef_word(1.1);

  // trip while the preparation chunks run
  begin
    int prepared;
    wait_issue(0, issue_a);
    wait_cycles(200);
    bus_write(shadow_addr(0, PRM_KP_D), sets[1][PRM_KP_D]);
    bus_write(shadow_addr(0, PRM_KP_Q), sets[1][PRM_KP_Q]);
    bus_read(status_addr(0, ST_SCHED_FIRST + 4), applies_before);
    prepared = jsb_prepare_jobs;
    jsb_apply_cycles[0].delete();
    bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
    begin
      int waited;
      waited = 0;
      while (jsb_prepare_jobs == prepared && waited < 3000) begin
        @(negedge clk);
        waited++;
      end
      check(jsb_prepare_jobs > prepared, "no preparation job within 3000 cycles of the commit");
    end
    fault_pin(0, 0, 1'b1, pin);
    ts_start(0, pin + TRIP_PIN_CYCLES, 1'b0);
    check(jsb_prepare_jobs < prepared + PREP_CHUNKS, $sformatf(
          "all %0d preparation chunks ran before the trip", PREP_CHUNKS));
    wait_commit_bus(0);
    check(jsb_apply_cycles[0].size() == 1, $sformatf("%0d applies for one commit",
                                                     jsb_apply_cycles[0].size()));
    if (jsb_apply_cycles[0].size() > 0) begin
      check(jsb_apply_cycles[0][0] > pin, "the commit applied before the trip");
      check(jsb_apply_cycles[0][0] > jsb_last_prepare, $sformatf(
            "apply at %0d before the last preparation chunk at %0d", jsb_apply_cycles[0][0],
            jsb_last_prepare));
      note($sformatf("trip at %0d during preparation, last chunk issued at %0d, apply at %0d", pin,
                     jsb_last_prepare, jsb_apply_cycles[0][0]));
    end
    bus_read(status_addr(0, ST_SCHED_FIRST + 4), data);
    check(data[31:16] == applies_before[31:16] + 1, $sformatf(
          "applies without a job went from %0d to %0d", applies_before[31:16], data[31:16]));
    bus_read(axis_addr(0, AX_IRQ_STATUS), data);
    check(data[AX_IRQ_TRIP] && data[AX_IRQ_APPLIED], $sformatf(
          "AX_IRQ_STATUS %02h after a trip during preparation", data));
    bus_write(axis_addr(0, AX_IRQ_STATUS), 32'((1 << AX_IRQ_W) - 1));
    begin
      sid_prm_words_t active;
      read_active_set(0, active);
      check(active == sets[1], "active set after the apply is not the committed one");
    end
    jsb_wait_records(0, 3);
    check(jsb_running.job.hold || jsb_hold_jobs[0] > 0, "no hold job while tripped");
    u_driver.set_fault(0, 1'b0);
    wait_cycles(10);
    ts_stop(0, pin, "trip during preparation");
    rearm_axes(4'b0001);
    wait_running(0, 20000);
    jsb_wait_records(0, 2);
    check_job_set(0, sets[1], "after the trip during preparation");
  end

  // an apply with a job, no trip: it comes in place of the issue, and the job follows
  // three cycles later
  begin
    longint issued;
    jsb_wait_records(0, 4);
    wait_issue(0, issue_a);
    wait_issue(0, issue_b);
    wait_cycles(200);
    bus_write(shadow_addr(0, PRM_KP_D), sets[0][PRM_KP_D]);
    bus_write(shadow_addr(0, PRM_KP_Q), sets[0][PRM_KP_Q]);
    jsb_apply_cycles[0].delete();
    bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
    wait_issue(0, issued);
    apply_lead = 0;
    if (jsb_apply_cycles[0].size() == 1) begin
      apply_lead = int'(issue_b + (issue_b - issue_a) - jsb_apply_cycles[0][0]);
      note($sformatf("apply with a job at cycle %0d, %0d before the regular issue, job issued %0d after it",
                     jsb_apply_cycles[0][0], apply_lead, issued - jsb_apply_cycles[0][0]));
      check(apply_lead == 0 && issued == jsb_apply_cycles[0][0] + 3, $sformatf(
            "apply with a job %0d cycles before the regular issue, job %0d cycles after the apply",
            apply_lead, issued - jsb_apply_cycles[0][0]));
    end else begin
      check(1'b0, $sformatf("%0d applies for one commit", jsb_apply_cycles[0].size()));
    end
    jsb_wait_records(0, 2);
    check_job_set(0, sets[0], "after an apply with a job");
    sets[0] = sets[1];
    sets[1][PRM_KP_D] = coef_word(1.2);
    sets[1][PRM_KP_Q] = coef_word(1.2);
  end

  // tripped rising one cycle before, in and one cycle after the apply cycle measured above
  hits = 0;
  for (int trial = 0; trial < 3; trial++) begin
    int offset;
    longint predicted;
    longint trip_at;
    int target;
    target = trial % 2 == 0 ? 0 : 1;
    offset = trial - 1;
    jsb_wait_records(0, 4);
    wait_issue(0, issue_a);
    wait_issue(0, issue_b);
    wait_cycles(200);
    bus_write(shadow_addr(0, PRM_KP_D), sets[target][PRM_KP_D]);
    bus_write(shadow_addr(0, PRM_KP_Q), sets[target][PRM_KP_Q]);
    bus_read(status_addr(0, ST_SCHED_FIRST + 4), applies_before);
    jsb_apply_cycles[0].delete();
    jsb_trip_cycles[0].delete();
    bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);

    // apply comes in the pick cycle, one cycle before the issue it replaces
    predicted = issue_b + (issue_b - issue_a) - apply_lead;
    while (cycle < predicted + offset - 3 - 1) @(negedge clk);
    fault_pin(0, 1, 1'b1, pin);
    ts_start(0, pin + TRIP_PIN_CYCLES, 1'b0);
    wait_commit_bus(0);
    wait_cycles(20);
    trip_at = jsb_trip_cycles[0].size() > 0 ? jsb_trip_cycles[0][0] : -1;
    check(jsb_apply_cycles[0].size() == 1, $sformatf("trial %0d: %0d applies for one commit",
                                                     trial, jsb_apply_cycles[0].size()));
    if (jsb_apply_cycles[0].size() > 0) begin
      note($sformatf("trial %0d: apply at %0d (predicted %0d), tripped from %0d, pin at %0d",
                     trial, jsb_apply_cycles[0][0], predicted, trip_at, pin));
      if (trip_at - jsb_apply_cycles[0][0] == longint'(offset)) hits++;
    end
    check(trip_at == pin + 3, $sformatf("trial %0d: tripped %0d cycles after the pin", trial,
                                         trip_at - pin));
    begin
      sid_prm_words_t active;
      read_active_set(0, active);
      check(active == sets[target], $sformatf("trial %0d: active set is not the committed one",
                                              trial));
    end
    jsb_wait_records(0, 3);
    u_driver.set_fault(1, 1'b0);
    wait_cycles(10);
    ts_stop(0, pin, $sformatf("trip at apply offset %0d", offset));
    bus_write(axis_addr(0, AX_IRQ_STATUS), 32'((1 << AX_IRQ_W) - 1));
    rearm_axes(4'b0001);
    wait_running(0, 20000);
    jsb_wait_records(0, 2);
    check_job_set(0, sets[target], $sformatf("trial %0d", trial));
  end
  note($sformatf("%0d of 3 trips met their apply cycle at the intended offset", hits));
  check(hits == 3, $sformatf("only %0d of 3 trips met the apply cycle as aimed", hits));
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h at the end", data));
  jsb_report(4'b0001, "trip and commit");
endtask

// a trip of every axis while the datapath clock is gated between jobs, and a trip while
// parked under the low-side short
task automatic test_corner_trip_gated();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  longint pin;
  longint trip_at;
  int quiet;
  foreach (setups[i]) begin
    setups[i] = default_setup();
    setups[i].phase = 500 * i;
  end
  watchdog_limit = 600_000;
  corner_bring_up(4'b1111, setups);
  for (int axis = 0; axis < NUM_AXES; axis++) set_reference(axis, 0.0, 0.05 * real'(axis + 1));
  jsb_wait_records(3, 8);

  // driver faults of axis 0 trip every axis
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 1), 32'h7 << CAUSE_DRV_FAULT0);

  // wait for a gated datapath that stays gated past the latch
  quiet = 0;
  while (quiet < 8) begin
    @(negedge clk);
    quiet = u_dut.pm.en_dp === 1'b0 && u_dut.job.busy !== 1'b1 ? quiet + 1 : 0;
  end
  jsb_trip_cycles[0].delete();
  fault_pin(0, 2, 1'b1, pin);
  for (int axis = 0; axis < NUM_AXES; axis++) ts_start(axis, pin + TRIP_PIN_CYCLES, 1'b0);
  wait_cycles(20);
  trip_at = jsb_trip_cycles[0].size() > 0 ? jsb_trip_cycles[0][0] : -1;
  check(trip_at == pin + 3, $sformatf("tripped %0d cycles after the pin", trip_at - pin));
  if (en_dp_history.exists(trip_at)) begin
    note($sformatf("datapath enable %0b in the first tripped cycle", en_dp_history[trip_at]));
    check(en_dp_history[trip_at] === 1'b0 && en_dp_history[trip_at-1] === 1'b0,
          "datapath clock was not gated at the trip");
  end
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_read(status_addr(axis, ST_PROT_FIRST + 2), data);
    check(data[0], $sformatf("axis %0d not tripped by the scope-all fault", axis));
  end
  for (int axis = 0; axis < NUM_AXES; axis++) jsb_wait_records(axis, 2);
  u_driver.set_fault(2, 1'b0);
  wait_cycles(10);
  for (int axis = 0; axis < NUM_AXES; axis++) ts_stop(axis, pin, "trip with the datapath gated");
  rearm_axes(4'b0001);
  for (int axis = 0; axis < NUM_AXES; axis++) wait_running(axis, 20000);
  for (int axis = 0; axis < NUM_AXES; axis++) jsb_wait_records(axis, 4);

  // parked: every gated domain off; axis 0 goes to its low-side short, the others all-off
  bus_write(axis_addr(0, AX_CTRL),
            (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB) | (32'h1 << AX_CTRL_SAFE));
  bus_write(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK);
  do begin
    bus_read(REG_GLB_STATUS, data);
  end while (data[3:2] != 2);
  wait_cycles(20);
  check(u_dut.pm.en_dp === 1'b0 && u_dut.pm.en_axis === 4'b0, "domains enabled while parked");
  jsb_trip_cycles[0].delete();
  fault_pin(0, 0, 1'b1, pin);
  ts_start(0, pin + TRIP_PIN_CYCLES, 1'b1);
  for (int axis = 1; axis < NUM_AXES; axis++) ts_start(axis, pin + TRIP_PIN_CYCLES, 1'b0);
  wait_cycles(TRIP_PIN_CYCLES + setups[0].dt_low + 4);
  check(gate[5:0] == 6'b101010, $sformatf("axis 0 gates %b under the short while parked",
                                          gate[5:0]));
  check(gate[NUM_GATES-1:6] == '0, "other axes not all-off while parked and tripped");
  trip_at = jsb_trip_cycles[0].size() > 0 ? jsb_trip_cycles[0][0] : -1;
  check(trip_at == pin + 3, $sformatf("tripped %0d cycles after the pin while parked",
                                       trip_at - pin));

  // leave park with the trip latched: nothing turns on until the re-arm
  bus_write(REG_GLB_CTRL, 32'h0);
  for (int axis = 0; axis < NUM_AXES; axis++) jsb_wait_records(axis, 3);
  check(gate[5:0] == 6'b101010, "axis 0 left its short after park exit");
  u_driver.set_fault(0, 1'b0);
  wait_cycles(10);
  for (int axis = 0; axis < NUM_AXES; axis++) ts_stop(axis, pin, "trip while parked");
  rearm_axes(4'b0001);
  for (int axis = 0; axis < NUM_AXES; axis++) wait_running(axis, 20000);
  for (int axis = 0; axis < NUM_AXES; axis++) jsb_wait_records(axis, 4);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
    check(data == 0, $sformatf("axis %0d latched causes %05h at the end", axis, data));
  end
  jsb_report(4'b1111, "trips with the datapath gated");
endtask

// plant angle history of axis 0, per cycle, for the angle checks
real angle_history[longint];
longint vertex_events[$];

always @(negedge clk) begin
  angle_history[cycle] = g_axis[0].u_plant.angle;
  if (angle_history.exists(cycle - 8192)) angle_history.delete(cycle - 8192);
  if (u_dut.events.sample_event[0] === 1'b1) vertex_events.push_back(cycle);
end

function automatic real electrical_at(input longint at, input int poles);
  real turns;
  turns = angle_history[at] * real'(poles);
  return turns - $floor(turns);
endfunction

// a job's Park and output angles against the rotor: the Park pair at the carrier point of
// its sample event, the output pair at the job event plus the advance, checked once the
// rotor has got there
int angle_checks;
int angle_out_checks;
real angle_worst_park;
real angle_worst_out;
bit angle_on = 1'b0;
int angle_poles;
int angle_delay;
int angle_advance;
real angle_tolerance;
longint angle_out_event[$];
real angle_out_value[$];

int angle_indexes;
int angle_wraps;
longint angle_position_q;

always @(negedge clk) begin
  if (angle_on && u_dut.cfg.evt_index[0] === 1'b1) angle_indexes++;
  if (angle_on && g_axis[0].u_enc.position < angle_position_q - 2048) angle_wraps++;
  angle_position_q = g_axis[0].u_enc.position;
  if (angle_on && u_dut.job.issue === 1'b1 && u_dut.job.kind == JOB_CONTROL
      && u_dut.job.axis == 0 && vertex_events.size() > 0) begin
    longint event_at;
    real park;
    real expected;
    real error;
    event_at = vertex_events[$];
    if (angle_history.exists(event_at - angle_delay)) begin
      park = turns_of(real'(u_dut.job.cos_park), real'(u_dut.job.sin_park));
      expected = electrical_at(event_at - angle_delay, angle_poles);
      error = magnitude_of(wrap_turns(park - expected));
      if (error > angle_worst_park) angle_worst_park = error;
      if (jsb_verbose) begin
        $display("%t angle: event %0d Park %.5f rotor %.5f", $realtime, event_at, park, expected);
      end
      check(error <= angle_tolerance, $sformatf(
            "job of event %0d: Park angle %.5f, rotor at the carrier point %.5f turns", event_at,
            park, expected));
      angle_out_event.push_back(event_at);
      angle_out_value.push_back(turns_of(real'(u_dut.job.cos_out), real'(u_dut.job.sin_out)));
      angle_checks++;
    end
  end
  while (angle_out_event.size() > 0 && angle_out_event[0] + angle_advance < cycle) begin
    longint event_at;
    real out;
    real expected;
    real error;
    event_at = angle_out_event.pop_front();
    out = angle_out_value.pop_front();
    if (angle_history.exists(event_at + angle_advance)) begin
      expected = electrical_at(event_at + angle_advance, angle_poles);
      error = magnitude_of(wrap_turns(out - expected));
      if (error > angle_worst_out) angle_worst_out = error;
      check(error <= angle_tolerance, $sformatf(
            "job of event %0d: output angle %.5f, rotor at the advance %.5f turns", event_at, out,
            expected));
      angle_out_checks++;
    end
  end
end

// encoder at its highest count rate through the loop: wraps and indexes every 9000 cycles,
// every job's angles against the rotor, no encoder fault, then a trip at speed
task automatic test_corner_encoder_speed();
  localparam int GLITCH = 1;
  localparam int DELAY = 100;
  localparam int ADVANCE = 200;
  localparam real CYCLES_PER_COUNT = 2.2;
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  logic [31:0] index_before;
  logic [31:0] position;
  longint pin;
  real speed;
  foreach (setups[i]) setups[i] = default_setup();
  setups[0].event_delay = DELAY;
  watchdog_limit = 600_000;
  plant_freeze(0, 1'b1);
  corner_bring_up(4'b0001, setups);
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 3), 32'(GLITCH));
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 4), 32'd1 | (32'h1 << 24) | (32'h1 << 26));
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 5), 32'd5 | (32'd400000 << 8));
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 6), 32'(ADVANCE));
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0),
            32'h0000_00ff | (32'h7 << CAUSE_DRV_FAULT0) | (32'h1 << CAUSE_CLK_MISSING)
            | (32'h1 << CAUSE_ENCODER) | (32'h1 << CAUSE_GATE_CONFLICT));
  bus_write(axis_addr(0, AX_IRQ_STATUS), 32'((1 << AX_IRQ_W) - 1));

  // one count per 2.2 cycles against a limit of one per GLITCH + 1
  speed = 1.0 / (CYCLES_PER_COUNT * 4096.0 * 2.5e-9);
  plant_set_speed(0, speed);
  wait_cycles(20000);
  bus_read(status_addr(0, ST_ENC_FIRST + 5), index_before);
  bus_read(status_addr(0, ST_ENC_FIRST + 3), data);
  note($sformatf("omega %0d at %.0f turns per second, expected %.0f", $signed(data), speed,
                 4.0 / 4096.0 / CYCLES_PER_COUNT * 1099511627776.0));
  check(magnitude_of(real'($signed(data)) - 4.0 / 4096.0 / CYCLES_PER_COUNT * 1099511627776.0)
        < 0.02 * 4.0 / 4096.0 / CYCLES_PER_COUNT * 1099511627776.0, "speed off at full rate");

  // jobs at full speed, angles checked against the rotor
  angle_checks = 0;
  angle_out_checks = 0;
  angle_worst_park = 0.0;
  angle_worst_out = 0.0;
  angle_poles = 4;
  angle_delay = DELAY;
  angle_advance = ADVANCE;
  angle_tolerance = 3.0 / 1024.0;
  angle_indexes = 0;
  angle_wraps = 0;
  angle_on = 1'b1;
  jsb_wait_records(0, 40);
  angle_on = 1'b0;
  note($sformatf("%0d index pulses and %0d position wraps while the 40 jobs ran", angle_indexes,
                 angle_wraps));
  check(angle_indexes >= 7 && angle_wraps >= 7 && angle_indexes - angle_wraps <= 1
        && angle_wraps - angle_indexes <= 1, $sformatf(
        "%0d index pulses for %0d wraps of the encoder", angle_indexes, angle_wraps));
  note($sformatf("%0d jobs: worst Park angle error %.2f counts, output angle %.2f counts (%0d)",
                 angle_checks, angle_worst_park * 1024.0, angle_worst_out * 1024.0,
                 angle_out_checks));
  check(angle_checks >= 38 && angle_out_checks >= 38, $sformatf(
        "only %0d Park and %0d output angles checked", angle_checks, angle_out_checks));

  // index every turn, no count or illegal error, position with the encoder
  bus_read(axis_addr(0, AX_IRQ_STATUS), data);
  check(data[AX_IRQ_INDEX], "no index seen at full speed");
  check(!data[AX_IRQ_TRIP], "tripped at full speed");
  bus_read(status_addr(0, ST_ENC_FIRST + 5), data);
  check(data == index_before, $sformatf("ENC_ERRORS %08h at full speed", data));
  bus_read(status_addr(0, ST_ENC_FIRST + 4), data);
  check(data[4] && !data[5] && !data[6], $sformatf("ENC_FLAGS %08h at full speed", data));
  bus_read(status_addr(0, ST_ENC_FIRST + 6), data);
  check(magnitude_of(real'($signed(data))) <= 1.0, $sformatf("index deviation %0d",
                                                             $signed(data)));
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h at full speed", data));

  // trip at full speed
  fault_pin(0, 0, 1'b1, pin);
  ts_start(0, pin + TRIP_PIN_CYCLES, 1'b0);
  jsb_wait_records(0, 3);
  u_driver.set_fault(0, 1'b0);
  wait_cycles(10);
  ts_stop(0, pin, "trip at full encoder speed");
  plant_set_speed(0, 0.0);
  plant_freeze(0, 1'b0);
  jsb_report(4'b0001, "full encoder speed");
endtask

localparam real HALL_SPEED_BASE = 10000.0;

// the loop on the Hall sensors, with the encoder turned half an electrical turn away so
// that a loop on the encoder angle would run the wrong way
task automatic test_corner_hall_loop();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  longint pin;
  sid_prm_mode_t mode;
  foreach (setups[i]) setups[i] = default_setup();
  watchdog_limit = 1_200_000;

  // per unit on a speed base of 10,000 rad/s, so the feedforward cancels the back EMF and
  // the cross coupling at speed; W turns turns per cycle into that base
  plant_settle();
  g_axis[0].u_plant.flux = 0.4e-3;
  setups[0].psi = 0.4e-3 * HALL_SPEED_BASE / VOLTAGE_BASE;
  setups[0].ld = g_axis[0].u_plant.inductance_d * HALL_SPEED_BASE / (VOLTAGE_BASE / CURRENT_BASE);
  setups[0].lq = g_axis[0].u_plant.inductance_q * HALL_SPEED_BASE / (VOLTAGE_BASE / CURRENT_BASE);
  setups[0].wscale = 2.0 * 3.14159265358979 * 400.0e6 / HALL_SPEED_BASE;
  jsb_start();
  loop_prologue(0);
  setup_axis(0, setups[0]);
  mode = sid_prm_mode_t'(sb_prm[0][PRM_MODE]);
  mode.ff_enable = 1'b1;
  bus_write(shadow_addr(0, PRM_MODE), 32'(mode));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  u_driver.dead_high[0] = setups[0].dt_high;
  u_driver.dead_low[0] = setups[0].dt_low;
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 5), 32'd0 | (32'd400000 << 8));
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 4), 32'h1 << 27);
  for (int step = 0; step < 512; step++) begin
    g_axis[0].u_enc.jump(1);
    wait_cycles(8);
  end

  // loop closed at standstill, then the rotor ramps to 1000 turns per second (a sector
  // every 16,700 cycles) and runs there for four sectors before the checks
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_RESTART);
  bus_write(axis_addr(0, AX_CTRL), (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB)
            | (32'h1 << AX_CTRL_ANGLE_SRC));
  wait_cycles(2000);
  bus_read(status_addr(0, ST_ENC_FIRST + 4), data);
  check(data[0] && !data[7], $sformatf("ENC_FLAGS %08h on the Hall source", data));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_running(0, 30000);
  set_reference(0, 0.0, 0.2);
  for (int step = 1; step <= 50; step++) begin
    plant_set_speed(0, 20.0 * real'(step));
    wait_cycles(2000);
  end
  wait_cycles(70000);

  angle_checks = 0;
  angle_out_checks = 0;
  angle_worst_park = 0.0;
  angle_worst_out = 0.0;
  angle_poles = 4;
  angle_delay = setups[0].event_delay;
  angle_advance = setups[0].period + setups[0].period / 2;
  angle_tolerance = 0.02;
  angle_on = 1'b1;
  jsb_wait_records(0, 60);
  angle_on = 1'b0;
  note($sformatf("%0d jobs on Hall angles: worst Park angle error %.6f turns, output %.6f turns (%0d)",
                 angle_checks, angle_worst_park, angle_worst_out, angle_out_checks));
  check(angle_checks >= 58 && angle_out_checks >= 58, $sformatf(
        "only %0d Park and %0d output angles checked", angle_checks, angle_out_checks));
  begin
    real d;
    real q;
    plant_currents(0, d, q);
    note($sformatf("plant id %.4f iq %.4f on the Hall angle, target 0 0.2", d / CURRENT_BASE,
                   q / CURRENT_BASE));
    check(magnitude_of(q / CURRENT_BASE - 0.2) <= 0.02 && magnitude_of(d / CURRENT_BASE) <= 0.02,
          "current not at the reference on the Hall angle");
  end
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h on the Hall angle", data));

  fault_pin(0, 1, 1'b1, pin);
  ts_start(0, pin + TRIP_PIN_CYCLES, 1'b0);
  jsb_wait_records(0, 3);
  u_driver.set_fault(1, 1'b0);
  wait_cycles(10);
  ts_stop(0, pin, "trip on the Hall angle");
  plant_set_speed(0, 0.0);
  jsb_report(4'b0001, "Hall angle loop");
endtask

// open loop through a proportional gain at a frozen plant: the guard holds V at Vmin,
// so each reference gives fixed compares
function automatic axis_setup_t duty_setup();
  axis_setup_t setup;
  setup = default_setup();
  setup.ki = 0.0;
  setup.kb = 0.0;
  setup.kp = 1.0;
  setup.vlimit = 0.95;
  setup.dt_high = 20;
  setup.dt_low = 10;
  setup.min_pulse = 40;
  setup.vdc_min = 0.9;

  // OSR 25 keeps the filters locked at both carrier periods of the tests
  setup.osr = 25;
  setup.event_delay = 750;
  return setup;
endfunction

// the operating points: overmodulation (legs at 0% and 100%), and two magnitudes whose
// pulses fall near the minimum
localparam int DUTY_POINTS = 3;

function automatic real duty_point(input int index);
  case (index)
    0: return 0.95 * 0.9;
    1: return 0.64 * 0.9;
    default: return 0.62 * 0.9;
  endcase
endfunction

task automatic duty_bring_up(output axis_setup_t setup);
  axis_setup_t setups[NUM_AXES];
  foreach (setups[i]) setups[i] = duty_setup();
  setup = setups[0];
  plant_set_supply(0, 40.0);
  plant_freeze(0, 1'b1);
  watchdog_limit = 2_000_000;
  corner_bring_up(4'b0001, setups);
  jsb_wait_records(0, 2);
endtask

// wait a random part of a carrier period, so changes meet every phase
task automatic random_phase(input int period);
  wait_cycles($urandom_range(0, 2 * period - 1));
endtask

task automatic settle_and_check(input int periods, input string label);
  logic [31:0] data;
  wait_cycles(periods * 2 * 1250);
  bus_read(status_addr(0, ST_PWM_FIRST), data);
  check(data[17], $sformatf("%s: gates not running", label));
endtask

// carrier period changed by a commit at each operating point
task automatic test_pwm_change_period();
  axis_setup_t setup;
  logic [31:0] data;
  int periods[2];
  duty_bring_up(setup);
  periods = '{1250, 1000};
  pw_start(0, setup.min_pulse);
  for (int point = 0; point < DUTY_POINTS; point++) begin
    set_reference(0, 0.0, duty_point(point));
    jsb_wait_records(0, 3);
    for (int change = 0; change < 4; change++) begin
      int period;
      period = periods[change % 2];
      random_phase(1250);
      bus_write(shadow_addr(0, PRM_PERIOD), 32'(period));
      bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
      wait_commit_bus(0);
      settle_and_check(4, $sformatf("point %0d period %0d", point, period));
      bus_read(status_addr(0, ST_PWM_FIRST + 1), data);
      check(data[15:0] == 16'(period), $sformatf("period in use %0d after a change to %0d",
                                                  data[15:0], period));
    end
  end
  pw_stop(0, "period changes");
  check(u_driver.violations(0) == 0, "dead-time violations across period changes");
  jsb_report(4'b0001, "period changes");
  plant_freeze(0, 1'b0);
endtask

// dead times changed while running, both directions, at each operating point
task automatic test_pwm_change_dead();
  axis_setup_t setup;
  int dead[2][2];
  duty_bring_up(setup);
  dead = '{'{28, 16}, '{setup.dt_high, setup.dt_low}};
  pw_start(0, setup.min_pulse);
  for (int point = 0; point < DUTY_POINTS; point++) begin
    set_reference(0, 0.0, duty_point(point));
    jsb_wait_records(0, 3);
    for (int change = 0; change < 4; change++) begin
      int high;
      int low;
      high = dead[change%2][0];
      low  = dead[change%2][1];

      // the model holds the shorter dead times through the change, then the new ones
      u_driver.dead_high[0] = high < u_driver.dead_high[0] ? high : u_driver.dead_high[0];
      u_driver.dead_low[0] = low < u_driver.dead_low[0] ? low : u_driver.dead_low[0];
      random_phase(1000);
      bus_write(cfg_addr(0, CFG_PWM_FIRST + 2), 32'(high) | (32'(low) << 8));
      wait_cycles(4 * 2000);
      u_driver.dead_high[0] = high;
      u_driver.dead_low[0] = low;
      settle_and_check(3, $sformatf("point %0d dead times %0d %0d", point, high, low));
    end
  end
  pw_stop(0, "dead-time changes");
  check(u_driver.violations(0) == 0, "dead-time violations across dead-time changes");
  jsb_report(4'b0001, "dead-time changes");
  plant_freeze(0, 1'b0);
endtask

// minimum pulse changed while running, both directions, at each operating point
task automatic test_pwm_change_min();
  axis_setup_t setup;
  int minimum[2];
  duty_bring_up(setup);
  minimum = '{60, setup.min_pulse};
  pw_start(0, setup.min_pulse);
  for (int point = 0; point < DUTY_POINTS; point++) begin
    set_reference(0, 0.0, duty_point(point));
    jsb_wait_records(0, 3);
    for (int change = 0; change < 4; change++) begin
      int value;
      value = minimum[change%2];
      pw_min_pulse[0] = value < pw_min_pulse[0] ? value : pw_min_pulse[0];
      random_phase(1000);
      bus_write(cfg_addr(0, CFG_PWM_FIRST + 3), 32'(value));
      wait_cycles(4 * 2000);
      pw_min_pulse[0] = value;
      settle_and_check(3, $sformatf("point %0d minimum pulse %0d", point, value));
    end
  end
  pw_stop(0, "minimum-pulse changes");
  check(u_driver.violations(0) == 0, "dead-time violations across minimum-pulse changes");
  jsb_report(4'b0001, "minimum-pulse changes");
  plant_freeze(0, 1'b0);
endtask

// carrier restart while the axis runs, at each operating point
task automatic test_pwm_restart_running();
  axis_setup_t setup;
  duty_bring_up(setup);
  pw_start(0, setup.min_pulse);
  for (int point = 0; point < DUTY_POINTS; point++) begin
    set_reference(0, 0.0, duty_point(point));
    jsb_wait_records(0, 3);
    for (int change = 0; change < 4; change++) begin
      random_phase(1000);
      bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_RESTART);
      settle_and_check(4, $sformatf("point %0d restart %0d", point, change));
    end
  end
  pw_stop(0, "restarts while running");
  check(u_driver.violations(0) == 0, "dead-time violations across restarts");
  jsb_report(4'b0001, "restarts while running");
  plant_freeze(0, 1'b0);
endtask

`SID_TEST("corner_trip_commit", test_corner_trip_commit())
`SID_TEST("corner_trip_gated", test_corner_trip_gated())
`SID_TEST("corner_encoder_speed", test_corner_encoder_speed())
`SID_TEST("corner_hall_loop", test_corner_hall_loop())
`SID_TEST("pwm_change_period", test_pwm_change_period())
`SID_TEST("pwm_change_dead", test_pwm_change_dead())
`SID_TEST("pwm_change_min", test_pwm_change_min())
`SID_TEST("pwm_restart_running", test_pwm_restart_running())
