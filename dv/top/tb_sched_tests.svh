// job events, sine and cosine requests and results, slot refills and the pairs of every issued
// control job, sampled on the falling edge like the job scoreboard
localparam real RF_PAIR_TOLERANCE = 1.0 / 16777216.0;
localparam real RF_TWO_PI = 6.283185307179586;

bit rf_on = 1'b0;
int rf_tag_latest[NUM_AXES];
int rf_tag_before[NUM_AXES];
longint rf_latest_cycle[NUM_AXES];
longint rf_event_cycle[NUM_AXES][4];
bit rf_triggered[NUM_AXES];

// an event waits one cycle for its verdict: a pick in its own cycle makes it no refill
bit rf_pending[NUM_AXES];
bit rf_pending_triggered[NUM_AXES];
bit rf_pending_park_flight[NUM_AXES];
bit rf_pending_out_flight[NUM_AXES];
bit rf_pending_waiting[NUM_AXES];

// per axis, pair and tag: the last accepted request and the last result
longint rf_accept_cycle[NUM_AXES][2][4];
sid_angle_t rf_accept_angle[NUM_AXES][2][4];
longint rf_result_cycle[NUM_AXES][2][4];
sid_trig_t rf_result_sin[NUM_AXES][2][4];
sid_trig_t rf_result_cos[NUM_AXES][2][4];

int rf_refills[NUM_AXES];
int rf_refill_park_flight[NUM_AXES];
int rf_refill_out_flight[NUM_AXES];
int rf_refill_both_flight[NUM_AXES];
int rf_refill_waiting[NUM_AXES];
int rf_stale_results[NUM_AXES];
int rf_skips[NUM_AXES];
int rf_jobs[NUM_AXES];
int rf_pair_errors[NUM_AXES];
real rf_worst_pair;

function automatic void rf_clear_counts();
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    rf_refills[axis] = 0;
    rf_refill_park_flight[axis] = 0;
    rf_refill_out_flight[axis] = 0;
    rf_refill_both_flight[axis] = 0;
    rf_refill_waiting[axis] = 0;
    rf_stale_results[axis] = 0;
    rf_skips[axis] = 0;
    rf_jobs[axis] = 0;
    rf_pair_errors[axis] = 0;
  end
  rf_worst_pair = 0.0;
endfunction

function automatic void rf_reset();
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    rf_tag_latest[axis] = 3;
    rf_tag_before[axis] = 3;
    rf_latest_cycle[axis] = -1;
    rf_triggered[axis] = 1'b0;
    rf_pending[axis] = 1'b0;
    for (int tag = 0; tag < 4; tag++) begin
      rf_event_cycle[axis][tag] = -1;
      for (int pair = 0; pair < 2; pair++) begin
        rf_accept_cycle[axis][pair][tag] = -1;
        rf_result_cycle[axis][pair][tag] = -1;
      end
    end
  end
endfunction

initial begin
  rf_reset();
  rf_clear_counts();
end

// a request of the event with this tag is accepted and its result has not come back
function automatic bit rf_in_flight(input int axis, input int pair, input int tag);
  return rf_accept_cycle[axis][pair][tag] >= rf_event_cycle[axis][tag]
      && rf_accept_cycle[axis][pair][tag] >= 0
      && rf_result_cycle[axis][pair][tag] < rf_accept_cycle[axis][pair][tag];
endfunction

function automatic real rf_trig_real(input sid_trig_t value);
  return real'(value) / 1073741824.0;
endfunction

// a job's pair against the result of its event's tag, and against the sine and cosine of the
// requested angle within the CORDIC's error bound
function automatic void rf_check_pair(input int axis, input int pair, input int tag,
                                      input sid_trig_t sin_job, input sid_trig_t cos_job,
                                      input longint issue_cycle);
  string name;
  real angle;
  real error_sin;
  real error_cos;
  name = pair == int'(PAIR_PARK) ? "Park" : "output";
  if (rf_result_cycle[axis][pair][tag] < rf_event_cycle[axis][tag]
      || rf_accept_cycle[axis][pair][tag] < rf_event_cycle[axis][tag]) begin
    rf_pair_errors[axis]++;
    check(1'b0, $sformatf(
          "axis %0d job issued at %0d: no %s pair of its event (tag %0d, event at %0d) came back",
          axis, issue_cycle, name, tag, rf_event_cycle[axis][tag]));
    return;
  end
  if (sin_job != rf_result_sin[axis][pair][tag] || cos_job != rf_result_cos[axis][pair][tag])
  begin
    string stale;
    stale = "";
    for (int other = 0; other < 4; other++) begin
      if (other != tag && rf_result_cycle[axis][pair][other] >= 0
          && sin_job == rf_result_sin[axis][pair][other]
          && cos_job == rf_result_cos[axis][pair][other]) begin
        stale = $sformatf(", the result of tag %0d returned at %0d", other,
                          rf_result_cycle[axis][pair][other]);
      end
    end
    rf_pair_errors[axis]++;
    check(1'b0, $sformatf(
          "axis %0d job issued at %0d: %s pair %08h %08h, result of tag %0d is %08h %08h%s",
          axis, issue_cycle, name, sin_job, cos_job, tag, rf_result_sin[axis][pair][tag],
          rf_result_cos[axis][pair][tag], stale));
    return;
  end
  angle = RF_TWO_PI * real'(rf_accept_angle[axis][pair][tag]) / 4294967296.0;
  error_sin = sid_ref_pkg::abs_real(rf_trig_real(sin_job) - $sin(angle));
  error_cos = sid_ref_pkg::abs_real(rf_trig_real(cos_job) - $cos(angle));
  if (error_sin > rf_worst_pair) rf_worst_pair = error_sin;
  if (error_cos > rf_worst_pair) rf_worst_pair = error_cos;
  if (error_sin > RF_PAIR_TOLERANCE || error_cos > RF_PAIR_TOLERANCE) begin
    rf_pair_errors[axis]++;
    check(1'b0, $sformatf("axis %0d job issued at %0d: %s pair %08h %08h off the angle %08h",
                          axis, issue_cycle, name, sin_job, cos_job,
                          rf_accept_angle[axis][pair][tag]));
  end
endfunction

always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    rf_reset();
  end else begin
    logic [NUM_AXES-1:0] issue_axis;
    issue_axis = '0;

    // the issued control job empties its slot; its event is the latest one before the pick
    if (u_dut.job.issue === 1'b1 && u_dut.job.kind == JOB_CONTROL) begin
      int axis;
      int tag;
      axis = int'(u_dut.job.axis);
      issue_axis[axis] = 1'b1;
      rf_triggered[axis] = 1'b0;
      tag = rf_latest_cycle[axis] == cycle - 1 ? rf_tag_before[axis] : rf_tag_latest[axis];
      if (rf_on) begin
        rf_jobs[axis]++;
        rf_check_pair(axis, int'(PAIR_PARK), tag, u_dut.job.sin_park, u_dut.job.cos_park, cycle);
        rf_check_pair(axis, int'(PAIR_OUT), tag, u_dut.job.sin_out, u_dut.job.cos_out, cycle);
      end
    end

    for (int axis = 0; axis < NUM_AXES; axis++) begin
      // verdict on the event of the previous cycle
      if (rf_pending[axis]) begin
        if (rf_pending_triggered[axis] && !issue_axis[axis] && rf_on) begin
          rf_refills[axis]++;
          if (rf_pending_park_flight[axis]) rf_refill_park_flight[axis]++;
          if (rf_pending_out_flight[axis]) rf_refill_out_flight[axis]++;
          if (rf_pending_park_flight[axis] && rf_pending_out_flight[axis]) begin
            rf_refill_both_flight[axis]++;
          end
          if (rf_pending_waiting[axis]) rf_refill_waiting[axis]++;
        end
        rf_triggered[axis] = 1'b1;
        rf_pending[axis] = 1'b0;
      end

      // a skipped slot was emptied in the cycle before the pulse
      if (u_dut.cfg.evt_skipped[axis] === 1'b1) begin
        rf_triggered[axis] = 1'b0;
        if (rf_on) rf_skips[axis]++;
      end
      if (u_dut.cfg.axis_enable[axis] !== 1'b1 || u_dut.pm.parked === 1'b1) begin
        rf_triggered[axis] = 1'b0;
      end

      // a job event: the pairs of the event it replaces, as they stand in its cycle
      if (u_dut.events.job_event[axis] === 1'b1) begin
        int old_tag;
        old_tag = rf_tag_latest[axis];
        if (u_dut.cfg.axis_enable[axis] === 1'b1 && u_dut.pm.parked !== 1'b1) begin
          rf_pending[axis] = 1'b1;
          rf_pending_triggered[axis] = rf_triggered[axis];
          rf_pending_park_flight[axis] = rf_in_flight(axis, int'(PAIR_PARK), old_tag);
          rf_pending_out_flight[axis] = rf_in_flight(axis, int'(PAIR_OUT), old_tag);
          rf_pending_waiting[axis] = rf_accept_cycle[axis][int'(PAIR_PARK)][old_tag]
              < rf_event_cycle[axis][old_tag]
              || rf_accept_cycle[axis][int'(PAIR_OUT)][old_tag] < rf_event_cycle[axis][old_tag];
        end
        rf_tag_before[axis] = rf_tag_latest[axis];
        rf_tag_latest[axis] = (rf_tag_latest[axis] + 1) % 4;
        rf_latest_cycle[axis] = cycle;
        rf_event_cycle[axis][rf_tag_latest[axis]] = cycle;
      end
    end

    // requests accepted and results returned in this cycle
    if (u_dut.angle.req_valid === 1'b1 && u_dut.angle.req_ready === 1'b1) begin
      int axis;
      int pair;
      int tag;
      axis = int'(u_dut.angle.req_axis);
      pair = int'(u_dut.angle.req_pair);
      tag = int'(u_dut.angle.req_tag);
      rf_accept_cycle[axis][pair][tag] = cycle;
      rf_accept_angle[axis][pair][tag] = u_dut.angle.req_angle;
    end
    if (u_dut.angle.res_valid === 1'b1) begin
      int axis;
      int pair;
      int tag;
      axis = int'(u_dut.angle.res_axis);
      pair = int'(u_dut.angle.res_pair);
      tag = int'(u_dut.angle.res_tag);
      rf_result_cycle[axis][pair][tag] = cycle;
      rf_result_sin[axis][pair][tag] = u_dut.angle.res_sin;
      rf_result_cos[axis][pair][tag] = u_dut.angle.res_cos;
      if (rf_on && tag != rf_tag_latest[axis]) rf_stale_results[axis]++;
    end
  end
end

// a new loop timer for an axis, with its integral gains scaled to the job rate
task automatic sched_commit_timer(input int axis, input axis_setup_t setup, input int timer);
  real scale;
  scale = real'(timer) / real'(2 * setup.period);
  bus_write(shadow_addr(axis, PRM_TIMER), 32'(timer));
  bus_write(shadow_addr(axis, PRM_KI_D), coef_word(setup.ki * scale));
  bus_write(shadow_addr(axis, PRM_KI_Q), coef_word(setup.ki * scale));
  bus_write(shadow_addr(axis, PRM_KB), coef_word(setup.kb * scale));
  bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(axis);
endtask

// every control job of the masked axes since the scoreboard started has its record, and
// every record was scored against the model
task automatic sched_check_scored(input int axis_mask, input string label);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!axis_mask[axis]) continue;
    check(jsb_recorded[axis] == jsb_issued[axis], $sformatf(
          "%s: axis %0d: %0d control jobs issued, %0d records", label, axis, jsb_issued[axis],
          jsb_recorded[axis]));
    check(jsb_scored[axis] == jsb_recorded[axis], $sformatf(
          "%s: axis %0d: %0d of %0d records scored against the model", label, axis,
          jsb_scored[axis], jsb_recorded[axis]));
  end
endtask

// Axis 0 runs on the loop timer next to two synchronous axes. Its timer is cut to 40 cycles,
// shorter than the wait for the output pair, so every event refills the slot with a pair in
// flight, and the two other axes' requests hold back the Park pair too at times; then to 60
// cycles, where refills and issued jobs alternate; then back to 700. Every job of the run is
// scored, every issued job must carry the pairs of its own event, and SCHED_OVERRUN must
// count exactly the refills seen on the interfaces.
task automatic test_sched_refill();
  localparam int SLOW_TIMER = 700;
  localparam int REFILL_TIMER = 40;
  localparam int MIXED_TIMER = 60;
  localparam real SPEED = 50.0;
  axis_setup_t setups[NUM_AXES];
  logic [31:0] overrun_before;
  logic [31:0] overrun_after;
  logic [31:0] skipped_before;
  logic [31:0] skipped_after;
  logic [31:0] data;
  int refills_fast;
  int jobs_fast;
  int refills_mixed;
  int jobs_mixed;
  int stale_mixed;

  foreach (setups[i]) begin
    setups[i] = default_setup();
    setups[i].phase = 500 * i;
  end
  setups[0].async_enable = 1'b1;
  setups[0].load_mode = LOAD_IMMEDIATE;
  setups[0].timer = SLOW_TIMER;
  setups[0].ki = default_setup().ki * real'(SLOW_TIMER) / 2000.0;
  setups[0].kb = default_setup().kb * real'(SLOW_TIMER) / 2000.0;
  watchdog_limit = 800_000;
  corner_bring_up(4'b0111, setups);
  setups[0].ki = default_setup().ki;
  setups[0].kb = default_setup().kb;
  for (int axis = 0; axis < 3; axis++) set_reference(axis, 0.0, 0.05 * real'(axis + 1));
  plant_set_speed(0, SPEED);
  jsb_wait_records(0, 6);
  jsb_wait_records(2, 2);

  rf_clear_counts();
  rf_on = 1'b1;
  bus_read(status_addr(0, ST_SCHED_FIRST + 1), overrun_before);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped_before);

  // every event replaces one whose output pair is still in the CORDIC
  sched_commit_timer(0, setups[0], REFILL_TIMER);
  wait_cycles(5000);
  refills_fast = rf_refills[0];
  jobs_fast = rf_jobs[0];

  // refills between issued jobs
  sched_commit_timer(0, setups[0], MIXED_TIMER);
  wait_cycles(6000);
  refills_mixed = rf_refills[0] - refills_fast;
  jobs_mixed = rf_jobs[0] - jobs_fast;
  stale_mixed = rf_stale_results[0];

  sched_commit_timer(0, setups[0], SLOW_TIMER);
  jsb_wait_records(0, 12);
  jsb_wait_records(1, 2);
  rf_on = 1'b0;
  bus_read(status_addr(0, ST_SCHED_FIRST + 1), overrun_after);
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped_after);

  note($sformatf(
       "axis 0: %0d refills (%0d with the Park pair in flight, %0d with the output pair in flight, %0d with both, %0d with a request not yet accepted), %0d stale results dropped",
       rf_refills[0], rf_refill_park_flight[0], rf_refill_out_flight[0],
       rf_refill_both_flight[0], rf_refill_waiting[0], rf_stale_results[0]));
  note($sformatf(
       "axis 0: %0d refills and %0d jobs at timer %0d, %0d refills and %0d jobs at timer %0d (%0d stale results by then)",
       refills_fast, jobs_fast, REFILL_TIMER, refills_mixed, jobs_mixed, MIXED_TIMER,
       stale_mixed));
  note($sformatf(
       "jobs with their pairs checked: %0d, %0d, %0d on axes 0 to 2; worst pair error %.2e (bound %.2e)",
       rf_jobs[0], rf_jobs[1], rf_jobs[2], rf_worst_pair, RF_PAIR_TOLERANCE));
  note($sformatf("SCHED_OVERRUN %08h before, %08h after", overrun_before, overrun_after));

  check(rf_refill_out_flight[0] >= 20 && rf_refill_park_flight[0] >= 1, $sformatf(
        "refills with a pair in flight: %0d with the output pair, %0d with the Park pair",
        rf_refill_out_flight[0], rf_refill_park_flight[0]));
  check(refills_mixed >= 5 && jobs_mixed >= 5, $sformatf(
        "timer %0d: %0d refills and %0d jobs", MIXED_TIMER, refills_mixed, jobs_mixed));
  check(rf_stale_results[0] > 0, "no result of a replaced event came back");
  check(32'(overrun_after[15:0] - overrun_before[15:0]) == 32'(rf_refills[0]), $sformatf(
        "SCHED_OVERRUN counts %0d refills, %0d seen", overrun_after[15:0] - overrun_before[15:0],
        rf_refills[0]));
  check(rf_skips[0] == 0 && skipped_after[15:0] == skipped_before[15:0], $sformatf(
        "%0d skipped events seen, SCHED_SKIPPED moved by %0d", rf_skips[0],
        skipped_after[15:0] - skipped_before[15:0]));
  for (int axis = 1; axis < 3; axis++) begin
    check(rf_refills[axis] == 0, $sformatf("axis %0d: %0d refills", axis, rf_refills[axis]));
  end
  check(rf_jobs[1] > 0 && rf_jobs[2] > 0, "no job of axis 1 or 2 checked");

  // the loop runs on, with no trip on any axis
  for (int axis = 0; axis < 3; axis++) begin
    bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
    check(data == 0, $sformatf("axis %0d: latched trip causes %05h", axis, data));
  end
  plant_set_speed(0, 0.0);
  wait_cycles(200);

  // counted between jobs, so every issued job has had its record
  @(negedge clk);
  while (jsb_running_valid) @(negedge clk);
  sched_check_scored(4'b0111, "refills");
  jsb_report(4'b0111, "refills");
endtask

`SID_TEST("sched_refill", test_sched_refill())
