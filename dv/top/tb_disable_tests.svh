// axis 0 around an outage, sampled at the falling edge
bit outage_on = 1'b0;
longint outage_base = 0;
bit outage_gates[$];
longint outage_valid[$];
longint outage_ready[$];
longint outage_issue[$];
bit outage_restart[$];
longint outage_sample = -1;
logic outage_enable_q = 1'b0;
longint outage_enable_fall = -1;
longint outage_enable_rise = -1;
logic outage_request_q = 1'b0;
longint outage_request_rise = -1;
logic outage_parked_q = 1'b0;
longint outage_parked_rise = -1;
longint outage_parked_fall = -1;

always @(negedge clk) begin
  if (u_dut.events.sample_event[0] === 1'b1) outage_sample = cycle;
  if (outage_on) begin
    outage_gates.push_back(gate[5:0] != 6'b0);
    if (u_dut.vref.valid[0] === 1'b1) outage_valid.push_back(cycle);
    if (u_dut.events.compares_ready[0] === 1'b1) outage_ready.push_back(cycle);
    if (u_dut.job.issue === 1'b1 && u_dut.job.kind == JOB_CONTROL && u_dut.job.axis == 0) begin
      outage_issue.push_back(cycle);
      outage_restart.push_back(u_dut.job.restart === 1'b1);
    end
    if (u_dut.cfg.axis_enable[0] !== outage_enable_q) begin
      if (outage_enable_q === 1'b1) outage_enable_fall = cycle;
      else outage_enable_rise = cycle;
      outage_enable_q = u_dut.cfg.axis_enable[0];
    end
    if (u_dut.cfg.park_request !== outage_request_q) begin
      if (outage_request_q !== 1'b1) outage_request_rise = cycle;
      outage_request_q = u_dut.cfg.park_request;
    end
    if (u_dut.pm.parked !== outage_parked_q) begin
      if (outage_parked_q === 1'b1) outage_parked_fall = cycle;
      else outage_parked_rise = cycle;
      outage_parked_q = u_dut.pm.parked;
    end
  end
end

// the history restarts with the next falling edge
task automatic outage_clear();
  @(posedge clk);
  outage_gates.delete();
  outage_valid.delete();
  outage_ready.delete();
  outage_issue.delete();
  outage_restart.delete();
  outage_enable_fall = -1;
  outage_enable_rise = -1;
  outage_request_rise = -1;
  outage_parked_rise = -1;
  outage_parked_fall = -1;
  outage_enable_q = u_dut.cfg.axis_enable[0];
  outage_request_q = u_dut.cfg.park_request;
  outage_parked_q = u_dut.pm.parked;
  outage_base = cycle;
  outage_on = 1'b1;
endtask

function automatic int outage_first(input longint events[$], input longint from);
  foreach (events[i]) begin
    if (events[i] >= from) return i;
  end
  return -1;
endfunction

// first cycle from a given one with a gate of axis 0 on, or -1
function automatic longint outage_gate_from(input longint from);
  for (longint at = from; at < outage_base + outage_gates.size(); at++) begin
    if (at >= outage_base && outage_gates[at-outage_base]) return at;
  end
  return -1;
endfunction

// a cycle counted from the job's voltage reference
function automatic string outage_at(input longint at, input longint valid);
  if (at < valid) return $sformatf("v-%0d", valid - at);
  return $sformatf("v+%0d", at - valid);
endfunction

function automatic logic [31:0] outage_ctrl(input bit enable);
  return (32'(enable) << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB);
endfunction

task automatic outage_cause(input bit park, input bit on);
  if (park) bus_write(REG_GLB_CTRL, 32'(on) << GLB_CTRL_PARK);
  else bus_write(axis_addr(0, AX_CTRL), outage_ctrl(!on));
endtask

// One outage of axis 0 timed against a job's voltage reference in cycle v: ENABLE low, or
// GLB_CTRL.PARK set, from cycle v + delay for length cycles. The gates must stay off from the
// cause on until the compares of a job issued after it have loaded. Jobs after an outage
// restart from rest, so a voltage from before it reaching the gates is a fault.
task automatic outage_run(input string label, input int delay, input int length, input bit park,
                          input int stage, input axis_setup_t setup);
  longint issue;
  longint valid;
  longint cause_from;
  longint cause_end;
  longint back;
  longint issue_after;
  longint ready_after;
  longint load;
  longint first_on;
  longint zero;
  longint start;
  int found;
  int stale;
  logic [31:0] data;
  int period;

  period = 2 * setup.period;
  outage_clear();

  // a control job of axis 0 with the gates running
  do @(negedge clk);
  while (!(u_dut.job.issue === 1'b1 && u_dut.job.kind == JOB_CONTROL && u_dut.job.axis == 0));
  issue = cycle;
  valid = issue + stage;
  check(outage_sample >= 0, $sformatf("%s: no sample event of axis 0 before the outage", label));
  check(outage_gate_from(outage_base) >= 0, $sformatf(
        "%s: gates of axis 0 not running before the outage", label));

  // the write's setup cycle ends the cycle before the cause, so it starts in v + delay
  repeat (valid + delay - 1 - issue) @(posedge clk);
  outage_cause(park, 1'b1);
  repeat (length - 2) @(posedge clk);
  outage_cause(park, 1'b0);

  // the job's reference and the cause, as seen on the interfaces
  found = outage_first(outage_valid, issue);
  check(found >= 0 && outage_valid[found] == valid, $sformatf(
        "%s: vref.valid of the job issued in %0d in %0d, expected %0d",
        label,
        issue,
        found >= 0 ? outage_valid[found] : -1,
        valid
        ));
  if (park) begin
    check(outage_request_rise == valid + delay, $sformatf(
          "%s: PARK set from %s, meant %s", label, outage_at(outage_request_rise, valid),
          outage_at(valid + delay, valid)));
    start = cycle;
    while (outage_parked_fall < 0 && cycle - start < 100) @(posedge clk);
    check(outage_parked_rise >= 0 && outage_parked_fall > outage_parked_rise, $sformatf(
          "%s: parked from %0d to %0d", label, outage_parked_rise, outage_parked_fall));
    cause_from = outage_parked_rise;
    cause_end = outage_parked_fall;
    note($sformatf("%s: parked from %s for %0d cycles", label, outage_at(cause_from, valid),
                   cause_end - cause_from));
  end else begin
    check(outage_enable_fall == valid + delay && outage_enable_rise - outage_enable_fall == length,
          $sformatf(
          "%s: ENABLE low from %s for %0d cycles, meant %s for %0d",
          label,
          outage_at(outage_enable_fall, valid),
          outage_enable_rise - outage_enable_fall,
          outage_at(valid + delay, valid),
          length
          ));
    cause_from = outage_enable_fall;
    cause_end = outage_enable_rise;
  end
  back = cause_end;

  // the first job issued after the outage, its compares and the load point after them
  start = cycle;
  issue_after = -1;
  ready_after = -1;
  load = -1;
  forever begin
    wait_cycles(100);
    found = outage_first(outage_issue, back);
    if (found >= 0 && issue_after < 0) begin
      issue_after = outage_issue[found];
      check(outage_restart[found], $sformatf(
            "%s: first job after the outage (issued %0d cycles after it) without restart",
            label,
            issue_after - back
            ));
    end
    if (issue_after >= 0 && ready_after < 0) begin
      found = outage_first(outage_ready, issue_after);
      if (found >= 0) begin
        ready_after = outage_ready[found];
        zero = outage_sample - longint'(setup.event_delay);
        load = zero + period * ((ready_after + 1 - zero + period - 1) / period);
      end
    end
    if (load >= 0 && cycle > load + period + 400) break;
    if (cycle - start > 40000) break;
  end
  check(load >= 0, $sformatf(
        "%s: no compares of a job issued after the outage within %0d cycles (issue %0d)",
        label,
        cycle - start,
        issue_after
        ));

  // compares come ten cycles after their reference, and a result with a cause in any of its
  // cycles v to v+9 is dropped
  stale = 0;
  foreach (outage_ready[i]) begin
    longint ready;
    bit referenced;
    ready = outage_ready[i];
    if (ready < valid || (issue_after >= 0 && ready > issue_after)) continue;
    if (ready > cause_from) stale++;
    found = outage_first(outage_valid, ready - 10);
    referenced = found >= 0 && outage_valid[found] == ready - 10;
    check(referenced && (ready - 1 < cause_from || ready - 10 >= cause_end), $sformatf(
          "%s: compares_ready in %s, %s, cause %s to %s",
          label,
          outage_at(ready, valid),
          referenced ? "ten cycles after a reference" : "no reference ten cycles before",
          outage_at(cause_from, valid),
          outage_at(cause_end, valid)
          ));
  end

  // gates off from the cycle after the cause until that load point, then back within a period
  first_on = outage_gate_from(cause_from + 1);
  note($sformatf(
       "%s: v %0d, cause %s to %s, first issue after it +%0d, its compares +%0d, load point +%0d, gates on +%0d, %0d compares_ready between",
       label,
       valid,
       outage_at(cause_from, valid),
       outage_at(cause_end, valid),
       issue_after - back,
       ready_after - back,
       load - back,
       first_on - back,
       stale
       ));
  if (load >= 0) begin
    check(first_on < 0 || first_on > load, $sformatf(
          "%s: gates of axis 0 on %0d cycles after the outage, before the load point %0d cycles after it of the first job issued after it",
          label,
          first_on - back,
          load - back
          ));
    check(first_on >= 0 && first_on <= load + period + 300, $sformatf(
          "%s: gates of axis 0 not back within a carrier period of the load point %0d cycles after the outage",
          label,
          load - back
          ));
  end

  // no cause is latched by an outage
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("%s: latched causes %05h after the outage", label, data));
  if (data != 0) begin
    bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
    wait_running(0, 20000);
  end
  outage_on = 1'b0;
endtask

// an axis of the given law running at a steady current, no job monitor on the bus; stage is
// the cycle of vref.valid counted from the issue
task automatic outage_bring_up(input sid_law_e law, output axis_setup_t setup, output int stage);
  axis_setup_t setups[NUM_AXES];
  watchdog_limit = 1_500_000;
  if (law == LAW_DEADBEAT) begin
    foreach (setups[i]) setups[i] = deadbeat_setup();
    deadbeat_bring_up(4'b0001, setups);
    stage = 108;
  end else if (law == LAW_HYST_VAR) begin
    foreach (setups[i]) setups[i] = hyst_axis_setup(law);
    hyst_bring_up(setups[0], hyst_default(law));
    stage = 90;
  end else begin
    foreach (setups[i]) setups[i] = default_setup();
    bring_up(4'b0001, setups, 1'b0);
    stage = 84;
  end
  set_reference(0, 0.0, 0.1);
  wait_cycles(10 * setups[0].period);
  setup = setups[0];
endtask

// ENABLE low from every cycle v to v + 9 after the voltage reference, for 3000 cycles
task automatic test_disable_ref(input sid_law_e law);
  axis_setup_t setup;
  int stage;
  outage_bring_up(law, setup, stage);
  for (int delay = 0; delay <= 9; delay++) begin
    outage_run($sformatf("disable at v+%0d", delay), delay, 3000, 1'b0, stage, setup);
  end
  check(u_driver.violations(0) == 0, "gate driver violations");
endtask

// ENABLE low for fewer cycles than the reference stage takes
task automatic test_disable_short();
  axis_setup_t setup;
  int stage;
  int delays[4] = '{0, 1, 4, 8};
  int lengths[4] = '{9, 2, 3, 5};
  outage_bring_up(LAW_PI, setup, stage);
  for (int run = 0; run < 4; run++) begin
    outage_run($sformatf("disable at v+%0d for %0d cycles", delays[run], lengths[run]),
               delays[run], lengths[run], 1'b0, stage, setup);
  end
  check(u_driver.violations(0) == 0, "gate driver violations");
endtask

// GLB_CTRL.PARK set around the voltage reference, and cleared 3000 cycles later. A hysteresis
// reference job ends one cycle after its reference, so only there can the park stop the axis
// clock with the result in the reference stage.
task automatic test_disable_park(input sid_law_e law);
  axis_setup_t setup;
  int stage;
  int delays[6] = '{-6, -2, 0, 3, 6, 9};
  outage_bring_up(law, setup, stage);
  foreach (delays[run]) begin
    outage_run($sformatf("park at %s", outage_at(delays[run], 0)), delays[run], 3000, 1'b1,
               stage, setup);
  end
  check(u_driver.violations(0) == 0, "gate driver violations");
endtask

`SID_TEST("disable_ref", test_disable_ref(LAW_PI))
`SID_TEST("disable_ref_deadbeat", test_disable_ref(LAW_DEADBEAT))
`SID_TEST("disable_short", test_disable_short())
`SID_TEST("disable_park", test_disable_park(LAW_PI))
`SID_TEST("disable_park_hyst", test_disable_park(LAW_HYST_VAR))
