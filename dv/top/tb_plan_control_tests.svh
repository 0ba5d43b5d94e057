// deadbeat to hysteresis in the middle of a deadbeat step: the states take over at the
// load point of the first hysteresis reference and the current tracks
task automatic test_plan_deadbeat_to_hyst();
  axis_setup_t setup;
  hyst_setup_t hs;
  axis_setup_t setups[NUM_AXES];
  longint rise;
  longint load;
  setup = deadbeat_setup();
  hs = hyst_default(LAW_HYST_VAR);
  foreach (setups[i]) setups[i] = setup;
  hyst_axis = 0;
  hyst_write_set(0, hs);
  deadbeat_bring_up(4'b0001, setups);
  hyst_dwell_limit = hs.dwell;
  hyst_rate_period = hs.rate_period;
  hyst_burst = hs.burst;
  hyst_check_law_in_use(0, 1'b0, "under deadbeat");
  hyst_set_reference(0, 0.0, 0.05);
  wait_cycles(20000);

  // the commit applies with the second job of the step, while the current still moves
  wait_compares(0);
  hyst_set_reference(0, 0.0, 0.25);
  wait_compares(0);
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
  wait_commit_bus(0);
  hyst_check_law_in_use(0, 1'b1, "after deadbeat to hysteresis");
  wait_cycles(20000);
  setup.law = LAW_HYST_VAR;
  hyst_measure(40000, setup, hs, "after deadbeat to hysteresis");
  check(u_driver.violations(0) == 0, "gate driver violations");
endtask

// the voltage vector turned through six directions in deep overmodulation, so that every
// leg is driven to 0% and to 100% under dead time and the minimum pulse
task automatic test_plan_duty_every_leg();
  localparam int DIRECTIONS = 6;
  axis_setup_t setups[NUM_AXES];
  logic [31:0] skipped;
  bit seen_zero[NUM_LEGS];
  bit seen_full[NUM_LEGS];
  foreach (setups[i]) setups[i] = default_setup();
  setups[0].ki = 0.0;
  setups[0].kb = 0.0;
  setups[0].kp = 1.0;
  setups[0].vlimit = 0.95;
  setups[0].dt_high = 20;
  setups[0].dt_low = 10;
  setups[0].min_pulse = 40;
  setups[0].vdc_min = 0.9;
  foreach (seen_zero[leg]) begin
    seen_zero[leg] = 1'b0;
    seen_full[leg] = 1'b0;
  end
  plant_set_supply(0, 40.0);
  plant_freeze(0, 1'b1);
  bring_up(4'b0001, setups);
  wait_jobs(0, 2);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);

  for (int direction = 0; direction < DIRECTIONS; direction++) begin
    int compare[3];
    real angle;
    angle = TWO_PI * (real'(direction) + 0.25) / real'(DIRECTIONS);
    set_reference(0, 0.95 * 0.9 * $cos(angle), 0.95 * 0.9 * $sin(angle));
    wait_jobs(0, 3);
    compare = sb_expected_compare[0];
    u_driver.clear_counts();
    wait_cycles(8 * setups[0].period);
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      int high_on;
      int low_on;
      int expect_high;
      int expect_low;
      high_on = u_driver.on_cycles[2*leg];
      low_on  = u_driver.on_cycles[2*leg+1];
      if (compare[leg] == 0) begin
        seen_zero[leg] = 1'b1;
        expect_high = 0;
        expect_low = 8 * setups[0].period;
      end else if (compare[leg] >= setups[0].period) begin
        seen_full[leg] = 1'b1;
        expect_high = 8 * setups[0].period;
        expect_low = 0;
      end else begin
        expect_high = 4 * (2 * compare[leg] - setups[0].dt_high);
        expect_low  = 4 * (2 * (setups[0].period - compare[leg]) - setups[0].dt_low);
      end
      check(magnitude_of(high_on - expect_high) <= 4 && magnitude_of(low_on - expect_low) <= 4,
            $sformatf("direction %0d leg %0d compare %0d: on cycles %0d %0d, expected %0d %0d",
                      direction, leg, compare[leg], high_on, low_on, expect_high, expect_low));
      if (u_driver.min_on[2*leg] != 32'h7fff_ffff) begin
        check(u_driver.min_on[2*leg] >= setups[0].min_pulse, $sformatf(
              "direction %0d leg %0d: high-side pulse of %0d cycles", direction, leg,
              u_driver.min_on[2*leg]));
      end
      if (u_driver.min_on[2*leg+1] != 32'h7fff_ffff) begin
        check(u_driver.min_on[2*leg+1] >= setups[0].min_pulse, $sformatf(
              "direction %0d leg %0d: low-side pulse of %0d cycles", direction, leg,
              u_driver.min_on[2*leg+1]));
      end
    end
    note($sformatf("direction %0d: compares %0d %0d %0d", direction, compare[0], compare[1],
                   compare[2]));
  end

  // the stimulus must reach both limits on every leg, else the test shows nothing
  for (int leg = 0; leg < NUM_LEGS; leg++) begin
    check(seen_zero[leg] && seen_full[leg], $sformatf(
          "leg %0d: 0%% seen %0b, 100%% seen %0b over the six directions", leg, seen_zero[leg],
          seen_full[leg]));
  end
  stop_monitor();
  plant_freeze(0, 1'b0);
  check_axis_health(0, skipped);
endtask

// the modulator clock divider changed twice while the loop runs, within the lock rule
// (OSR 50 at a 2000-cycle event interval locks at dividers 20 and 40): each change costs
// at most one lock loss, a lock limit of 2 raises no fault, and the loop resumes
task automatic test_plan_divider_running();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  logic [31:0] enables;
  int dividers[2];
  foreach (setups[i]) setups[i] = default_setup();
  setups[0].missed_limit = 12;
  watchdog_limit = 800_000;
  bring_up(4'b0001, setups);
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 2), 32'd8 | (32'd2 << 8));
  bus_read(cfg_addr(0, CFG_PROT_FIRST + 0), enables);
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0), enables | (32'h1 << CAUSE_LOCK));
  set_reference(0, 0.0, 0.2);
  wait_jobs(0, 20);
  check_current(0, 0.0, 0.2, 0.0125, "before the divider changes");

  dividers = '{40, 20};
  foreach (dividers[change]) begin
    logic [31:0] losses_before;
    int waited;
    bus_read(status_addr(0, ST_SDM_FIRST + 2), losses_before);
    wait_cycles($urandom_range(0, 2 * setups[0].period - 1));
    bus_write(REG_SDM_DIV, 32'(dividers[change]));
    waited = 0;
    do begin
      bus_read(status_addr(0, ST_SDM_FIRST + 1), data);
      waited += 2;
    end while (data[29:24] != 6'(dividers[change]) && waited < 400);
    check(data[29:24] == 6'(dividers[change]), $sformatf("divider in use %0d after a change to %0d",
                                                        data[29:24], dividers[change]));
    wait_running(0, 40000);
    wait_jobs(0, 20);
    bus_read(status_addr(0, ST_SDM_FIRST + 2), data);
    note($sformatf("divider %0d: %0d lock losses from the change", dividers[change],
                   data[15:0] - losses_before[15:0]));
    check(data[15:0] - losses_before[15:0] <= 1, $sformatf(
          "divider %0d: %0d lock losses from one change", dividers[change],
          data[15:0] - losses_before[15:0]));
    bus_read(status_addr(0, ST_SDM_FIRST + 0), data);
    check(data[17] && data[3:0] == 4'hf && !data[18], $sformatf(
          "divider %0d: SDM_STATE %08h, not locked and settled", dividers[change], data));
    check_current(0, 0.0, 0.2, 0.0125, $sformatf("after the change to divider %0d",
                                                 dividers[change]));
  end
  stop_monitor();
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched trip causes %05h after the divider changes", data));
endtask

// sampling and loading at the period vertex: compares transferred at the period vertex of
// every carrier period, each sample event EVENT_DELAY after the load point at its vertex, and
// a step that settles
longint plan_load_last;
longint plan_load_gap_worst;
longint plan_event_offsets[$];
int plan_load_count;
int plan_load_off_vertex;
bit plan_vertex_on = 1'b0;
longint plan_load_previous;
logic [15:0] plan_transfers_q;

always @(negedge clk) begin
  logic [31:0] carrier;
  carrier = u_dut.cfg.pwm_status[0][0];
  if (plan_vertex_on && carrier[17] === 1'b1) begin
    if (u_dut.cfg.pwm_status[0][4][15:0] !== plan_transfers_q) begin
      if (plan_load_previous >= 0) begin
        longint gap;
        gap = cycle - plan_load_previous;
        if (gap > plan_load_gap_worst) plan_load_gap_worst = gap;
      end
      if (carrier[16] !== 1'b0 || carrier[15:0] !== u_dut.cfg.pwm_status[0][1][15:0]) begin
        plan_load_off_vertex++;
      end
      plan_load_previous = cycle;
      plan_load_count++;
    end
    if (u_dut.events.sample_event[0] === 1'b1 && plan_load_previous >= 0) begin
      plan_event_offsets.push_back(cycle - plan_load_previous);
    end
  end
  plan_transfers_q = u_dut.cfg.pwm_status[0][4][15:0];
end

task automatic test_plan_load_period();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] skipped;
  int wrong_offsets;
  int period;
  foreach (setups[i]) setups[i] = default_setup();
  setups[0].sample_mode = SMP_PERIOD;
  setups[0].load_mode = LOAD_PERIOD;
  period = setups[0].period;
  bring_up(4'b0001, setups);
  wait_jobs(0, 2);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);

  plan_load_previous = -1;
  plan_load_gap_worst = 0;
  plan_load_count = 0;
  plan_load_off_vertex = 0;
  plan_event_offsets.delete();
  plan_vertex_on = 1'b1;
  set_reference(0, 0.0, 0.2);
  wait_jobs(0, 40);
  plan_vertex_on = 1'b0;
  check_current(0, 0.0, 0.2, 0.0125, "period vertex sampling and loading");

  // the transfer of every period and the sample event of the same vertex
  wrong_offsets = 0;
  foreach (plan_event_offsets[i]) begin
    if (plan_event_offsets[i] != longint'(setups[0].event_delay)) wrong_offsets++;
  end
  note($sformatf(
       "%0d transfers, %0d off the period vertex, largest gap %0d cycles; %0d sample events, %0d off the vertex",
       plan_load_count, plan_load_off_vertex, plan_load_gap_worst, plan_event_offsets.size(),
       wrong_offsets));
  check(plan_load_count >= 40, $sformatf("only %0d transfers while 40 jobs ran", plan_load_count));
  check(plan_load_off_vertex == 0, $sformatf("%0d transfers away from the period vertex",
                                             plan_load_off_vertex));
  check(plan_load_gap_worst == longint'(2 * period), $sformatf(
        "transfers up to %0d cycles apart, carrier period %0d", plan_load_gap_worst, 2 * period));
  check(plan_event_offsets.size() >= 40 && wrong_offsets == 0, $sformatf(
        "%0d of %0d sample events not EVENT_DELAY after the load point", wrong_offsets,
        plan_event_offsets.size()));
  stop_monitor();
  check_axis_health(0, skipped);
endtask

// encoder at its highest count rate in reverse: backward wraps, an index every turn, the
// speed negative, and every job's angles against the rotor
int plan_back_wraps;
longint plan_position_q;

always @(negedge clk) begin
  if (angle_on && g_axis[0].u_enc.position > plan_position_q + 2048) plan_back_wraps++;
  plan_position_q = g_axis[0].u_enc.position;
end

task automatic test_plan_encoder_reverse();
  localparam int GLITCH = 1;
  localparam int DELAY = 100;
  localparam int ADVANCE = 200;
  localparam real CYCLES_PER_COUNT = 2.2;
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  logic [31:0] errors_before;
  real speed;
  real expected;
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

  // one count per 2.2 cycles backward against a limit of one per GLITCH + 1
  speed = -1.0 / (CYCLES_PER_COUNT * 4096.0 * 2.5e-9);
  plant_set_speed(0, speed);
  wait_cycles(20000);
  bus_read(status_addr(0, ST_ENC_FIRST + 5), errors_before);
  bus_read(status_addr(0, ST_ENC_FIRST + 3), data);
  expected = -4.0 / 4096.0 / CYCLES_PER_COUNT * 1099511627776.0;
  note($sformatf("omega %0d at %.0f turns per second, expected %.0f", $signed(data), speed,
                 expected));
  check(magnitude_of(real'($signed(data)) - expected) < 0.02 * magnitude_of(expected),
        "speed off at full rate in reverse");

  angle_checks = 0;
  angle_out_checks = 0;
  angle_worst_park = 0.0;
  angle_worst_out = 0.0;
  angle_poles = 4;
  angle_delay = DELAY;
  angle_advance = ADVANCE;
  angle_tolerance = 3.0 / 1024.0;
  angle_indexes = 0;
  plan_back_wraps = 0;
  angle_on = 1'b1;
  jsb_wait_records(0, 40);
  angle_on = 1'b0;
  note($sformatf("%0d index pulses and %0d backward wraps while the 40 jobs ran", angle_indexes,
                 plan_back_wraps));
  check(angle_indexes >= 7 && plan_back_wraps >= 7 && angle_indexes - plan_back_wraps <= 1
        && plan_back_wraps - angle_indexes <= 1, $sformatf(
        "%0d index pulses for %0d backward wraps of the encoder", angle_indexes, plan_back_wraps));
  note($sformatf("%0d jobs: worst Park angle error %.2f counts, output angle %.2f counts (%0d)",
                 angle_checks, angle_worst_park * 1024.0, angle_worst_out * 1024.0,
                 angle_out_checks));
  check(angle_checks >= 38 && angle_out_checks >= 38, $sformatf(
        "only %0d Park and %0d output angles checked", angle_checks, angle_out_checks));

  bus_read(axis_addr(0, AX_IRQ_STATUS), data);
  check(data[AX_IRQ_INDEX], "no index seen at full speed in reverse");
  check(!data[AX_IRQ_TRIP], "tripped at full speed in reverse");
  bus_read(status_addr(0, ST_ENC_FIRST + 5), data);
  check(data == errors_before, $sformatf("ENC_ERRORS %08h at full speed in reverse", data));
  bus_read(status_addr(0, ST_ENC_FIRST + 4), data);
  check(data[2] && data[4] && !data[5] && !data[6], $sformatf(
        "ENC_FLAGS %08h at full speed in reverse", data));
  bus_read(status_addr(0, ST_ENC_FIRST + 6), data);
  check(magnitude_of(real'($signed(data))) <= 1.0, $sformatf("index deviation %0d",
                                                             $signed(data)));
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h at full speed in reverse", data));
  plant_set_speed(0, 0.0);
  plant_freeze(0, 1'b0);
  jsb_report(4'b0001, "full encoder speed in reverse");
endtask

`SID_TEST("plan_deadbeat_to_hyst", test_plan_deadbeat_to_hyst())
`SID_TEST("plan_duty_every_leg", test_plan_duty_every_leg())
`SID_TEST("plan_divider_running", test_plan_divider_running())
`SID_TEST("plan_load_period", test_plan_load_period())
`SID_TEST("plan_encoder_reverse", test_plan_encoder_reverse())
