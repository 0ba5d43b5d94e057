// park at random points of a loaded run

localparam int RANDOM_PARK_HANG = 5000;
localparam int RANDOM_PARK_HOLD_LEAST = 50;
localparam int RANDOM_PARK_HOLD_MOST = 2000;
localparam int RANDOM_PARK_RECORDS = 2;
localparam int RANDOM_PARK_SCORE_LIMIT = 40000;
localparam int RANDOM_PARK_UNIFORM = 128;
localparam int RANDOM_PARK_NEAR = 8;

// Targeted writes sweep their setup cycle from 16 cycles before an event to 7 after it, so the
// entry decision meets the event, the angles it starts and the requests that follow.
localparam int RANDOM_PARK_SWEEP_FIRST = -16;
localparam int RANDOM_PARK_SWEEP_LAST = 7;

// Loop timers of the asynchronous axes. Park restarts the filters, and the check skips until
// they settle must stay below the missed-event limit of the soak setup.
localparam int RANDOM_PARK_TIMER_LEAST = 800;
localparam int RANDOM_PARK_TIMER_MOST = 1600;

typedef enum int {
  RANDOM_PARK_CORDIC,
  RANDOM_PARK_DP,
  RANDOM_PARK_CAP,
  RANDOM_PARK_AXIS,
  RANDOM_PARK_FILTER,
  RANDOM_PARK_LENDER,
  RANDOM_PARK_RES,
  RANDOM_PARK_REQUEST,
  RANDOM_PARK_STATE,
  RANDOM_PARK_KINDS
} random_park_kind_e;

// a round aims at a job event, at a sample event of an asynchronous axis, or at a stratum of the
// job period of axis 0
typedef enum int {
  RANDOM_PARK_AT_JOB,
  RANDOM_PARK_AT_SAMPLE,
  RANDOM_PARK_AT_PHASE
} random_park_aim_e;

typedef struct {
  random_park_aim_e aim;
  int axis;
  int offset;
} random_park_plan_t;

// run settings
bit random_park_on = 1'b0;
logic [NUM_AXES-1:0] random_park_motors = '0;
logic [NUM_AXES-1:0] random_park_lenders = '0;
bit random_park_resolver = 1'b0;
axis_setup_t random_park_setup[NUM_AXES];

// park state as seen by the monitor
logic [1:0] random_park_state_q = 2'd0;
logic [NUM_AXES-1:0] random_park_events_q = '0;
logic [NUM_AXES-1:0] random_park_jobs_q = '0;
logic [NUM_AXES-1:0] random_park_tripped_q = '0;
longint random_park_write_at = -1;
int random_park_index = 0;
int random_park_wake = 0;
int random_park_bad[RANDOM_PARK_KINDS];
longint random_park_bad_cycle[RANDOM_PARK_KINDS];
int random_park_bad_index[RANDOM_PARK_KINDS];
bit random_park_bad_wake[RANDOM_PARK_KINDS];
int random_park_evt_bad = 0;
bit random_park_event_first = 1'b0;
bit random_park_event_last_stop = 1'b0;
int random_park_updates = 0;
longint random_park_read_at[PM_COUNT_WORDS];

// event tags from reset, as the angle unit and the scheduler count them
int random_park_job_count[NUM_AXES];
bit random_park_tag_parked[NUM_AXES][4];
longint random_park_last_job[NUM_AXES];
longint random_park_last_sample[NUM_AXES];

// tallies of the whole run
int random_park_stale = 0;
string random_park_stale_text = "";
int random_park_parked_requests = 0;
string random_park_request_text = "";
int random_park_trips[NUM_AXES];
int random_park_missed[NUM_AXES];
int random_park_overruns[NUM_AXES];
bit random_park_restart_due[NUM_AXES];
int random_park_restart_checked = 0;
int random_park_restart_bad = 0;
string random_park_restart_text = "";

// counter reads of one round, at two points inside PARKED
logic [31:0] random_park_count[2][PM_COUNT_WORDS];
longint random_park_bench[2][PM_COUNT_WORDS];
longint random_park_count_at[2][PM_COUNT_WORDS];

initial begin
  random_park_clear_round();
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    random_park_job_count[axis] = 0;
    random_park_last_job[axis] = -1;
    random_park_last_sample[axis] = -1;
    random_park_trips[axis] = 0;
    random_park_missed[axis] = 0;
    random_park_overruns[axis] = 0;
    random_park_restart_due[axis] = 1'b0;
    for (int tag = 0; tag < 4; tag++) random_park_tag_parked[axis][tag] = 1'b0;
  end
  foreach (random_park_read_at[i]) random_park_read_at[i] = -1;
end

function automatic string random_park_kind_name(input int kind);
  case (kind)
    RANDOM_PARK_CORDIC: return "en_cordic high";
    RANDOM_PARK_DP: return "en_dp high";
    RANDOM_PARK_CAP: return "en_cap high after the first parked cycle";
    RANDOM_PARK_AXIS: return "en_axis high after the first cycle";
    RANDOM_PARK_FILTER: return "en_filter of an axis that does not lend high after the first cycle";
    RANDOM_PARK_LENDER: return "en_filter of the lender low";
    RANDOM_PARK_RES:
    return random_park_resolver ? "en_res low with a resolver on" : "en_res high after the first cycle";
    RANDOM_PARK_REQUEST: return "angle.req_valid or angle.req_wake high";
    default: return "parked or park_stop low";
  endcase
endfunction

function automatic void random_park_clear_round();
  for (int kind = 0; kind < RANDOM_PARK_KINDS; kind++) begin
    random_park_bad[kind] = 0;
    random_park_bad_cycle[kind] = -1;
    random_park_bad_index[kind] = 0;
    random_park_bad_wake[kind] = 1'b0;
  end
  random_park_evt_bad = 0;
  random_park_wake = 0;
  random_park_write_at = -1;
endfunction

function automatic void random_park_expect(input int kind, input bit bad, input bit wake);
  if (!bad) return;
  if (random_park_bad[kind] == 0) begin
    random_park_bad_cycle[kind] = cycle;
    random_park_bad_index[kind] = wake ? random_park_wake : random_park_index;
    random_park_bad_wake[kind] = wake;
  end
  random_park_bad[kind]++;
endfunction

always @(negedge clk) begin
  logic [1:0] state;
  logic [NUM_AXES-1:0] events;
  state  = u_dut.cfg.glb_status[3:2];
  events = u_dut.events.job_event | u_dut.events.sample_event;
  if (rst_n !== 1'b1) begin
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      random_park_job_count[axis] = 0;
      random_park_last_job[axis] = -1;
      random_park_last_sample[axis] = -1;
      for (int tag = 0; tag < 4; tag++) random_park_tag_parked[axis][tag] = 1'b0;
    end
  end else begin
    // a result is judged against the tags before the events of its own cycle
    if (u_dut.angle.res_valid === 1'b1) begin
      int axis;
      int latest;
      axis   = int'(u_dut.angle.res_axis);
      latest = (random_park_job_count[axis] + 3) % 4;
      if (random_park_on && int'(u_dut.angle.res_tag) != latest) begin
        random_park_stale++;
        if (random_park_stale == 1) begin
          random_park_stale_text = $sformatf("axis %0d pair %0d tag %0d at cycle %0d, latest tag %0d",
                                             axis, u_dut.angle.res_pair, u_dut.angle.res_tag,
                                             cycle, latest);
        end
      end
    end
    if (u_dut.angle.req_valid === 1'b1 && u_dut.angle.req_ready === 1'b1) begin
      int axis;
      int tag;
      axis = int'(u_dut.angle.req_axis);
      tag  = int'(u_dut.angle.req_tag);
      if (random_park_on && random_park_tag_parked[axis][tag]) begin
        random_park_parked_requests++;
        if (random_park_parked_requests == 1) begin
          random_park_request_text = $sformatf(
              "axis %0d pair %0d tag %0d accepted at cycle %0d", axis, u_dut.angle.req_pair, tag,
              cycle);
        end
      end
    end
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      if (u_dut.events.job_event[axis] === 1'b1) begin
        random_park_tag_parked[axis][random_park_job_count[axis]%4] = u_dut.pm.parked === 1'b1;
        random_park_job_count[axis]++;
        random_park_last_job[axis] = cycle;
      end
      if (u_dut.events.sample_event[axis] === 1'b1) random_park_last_sample[axis] = cycle;
    end
  end

  if (random_park_on && rst_n === 1'b1) begin
    // park writes and counter reads at their setup cycles
    if (psel === 1'b1 && penable !== 1'b1) begin
      if (pwrite === 1'b1 && paddr == REG_GLB_CTRL && pwdata[GLB_CTRL_PARK] === 1'b1) begin
        random_park_write_at = cycle;
      end
      if (pwrite !== 1'b1 && paddr >= REG_PM_COUNT_BASE
          && paddr < REG_PM_COUNT_BASE + PADDR_W'(4 * PM_COUNT_WORDS)) begin
        random_park_read_at[int'(paddr-REG_PM_COUNT_BASE)/4] = cycle;
      end
    end

    // enables in every cycle of PARKED
    if (state == 2'd2) begin
      if (random_park_state_q != 2'd2) begin
        random_park_index = 0;
        random_park_event_first = events != '0;
        random_park_event_last_stop = random_park_state_q == 2'd1 && random_park_jobs_q != '0;
      end
      random_park_index++;
      random_park_expect(RANDOM_PARK_CORDIC, u_dut.pm.en_cordic !== 1'b0, 1'b0);
      random_park_expect(RANDOM_PARK_DP, u_dut.pm.en_dp !== 1'b0, 1'b0);
      random_park_expect(RANDOM_PARK_REQUEST,
                         u_dut.angle.req_valid !== 1'b0 || u_dut.angle.req_wake !== 1'b0, 1'b0);
      random_park_expect(RANDOM_PARK_STATE,
                         u_dut.pm.parked !== 1'b1 || u_dut.pm.park_stop !== 1'b1, 1'b0);
      random_park_expect(RANDOM_PARK_LENDER,
                         (u_dut.pm.en_filter & random_park_lenders) !== random_park_lenders, 1'b0);
      if (random_park_resolver) begin
        random_park_expect(RANDOM_PARK_RES, u_dut.pm.en_res !== 1'b1, 1'b0);
      end
      if (random_park_index >= 2) begin
        random_park_expect(RANDOM_PARK_CAP, u_dut.pm.en_cap !== 1'b0, 1'b0);
        random_park_expect(RANDOM_PARK_AXIS, u_dut.pm.en_axis !== '0, 1'b0);
        random_park_expect(RANDOM_PARK_FILTER, (u_dut.pm.en_filter & ~random_park_lenders) !== '0,
                           1'b0);
        if (!random_park_resolver) begin
          random_park_expect(RANDOM_PARK_RES, u_dut.pm.en_res !== 1'b0, 1'b0);
        end
      end
      if (u_dut.res.update_valid === 1'b1) random_park_updates++;
    end
    if (state == 2'd3) begin
      random_park_wake++;
      random_park_expect(RANDOM_PARK_CAP, u_dut.pm.en_cap !== 1'b0, 1'b1);
    end
    if ((u_dut.cfg.evt_parked === 1'b1) != (state == 2'd2 && random_park_index == 1)) begin
      random_park_evt_bad++;
    end
    if (state == 2'd0 && random_park_state_q == 2'd3) begin
      for (int axis = 0; axis < NUM_AXES; axis++) begin
        if (random_park_motors[axis]) random_park_restart_due[axis] = 1'b1;
      end
    end

    // the first control job of every axis after a wake
    if (u_dut.job.issue === 1'b1 && u_dut.job.busy !== 1'b1 && u_dut.job.kind == JOB_CONTROL) begin
      int axis;
      axis = int'(u_dut.job.axis);
      if (random_park_restart_due[axis]) begin
        random_park_restart_due[axis] = 1'b0;
        random_park_restart_checked++;
        if (u_dut.job.restart !== 1'b1 || u_dut.job.init !== 1'b1 || u_dut.job.hold !== 1'b0) begin
          random_park_restart_bad++;
          if (random_park_restart_bad == 1) begin
            random_park_restart_text = $sformatf(
                "axis %0d job at cycle %0d: restart %b init %b hold %b", axis, cycle,
                u_dut.job.restart, u_dut.job.init, u_dut.job.hold);
          end
        end
      end
    end

    for (int axis = 0; axis < NUM_AXES; axis++) begin
      if (!random_park_motors[axis]) continue;
      if (u_dut.trip.tripped[axis] === 1'b1 && random_park_tripped_q[axis] !== 1'b1) begin
        random_park_trips[axis]++;
      end
      if (u_dut.fault.missed[axis] === 1'b1) random_park_missed[axis]++;
      if (u_dut.fault.overrun[axis] === 1'b1) random_park_overruns[axis]++;
    end
  end
  random_park_state_q = state;
  random_park_events_q = events;
  random_park_jobs_q = u_dut.events.job_event;
  random_park_tripped_q = u_dut.trip.tripped;
end

function automatic int random_park_draw(input int low, input int high);
  return low + int'($urandom_range(0, high - low));
endfunction

function automatic real random_park_real(input real low, input real high);
  return low + (high - low) * real'($urandom_range(0, 100000)) / 100000.0;
endfunction

function automatic int random_park_job_interval(input int axis);
  axis_setup_t setup;
  setup = random_park_setup[axis];
  if (!setup.async_enable) return 2 * setup.period;
  return setup.timer < 16 ? 16 : setup.timer;
endfunction

// first point of a periodic grid at or after a cycle
function automatic longint random_park_next(input longint last, input int interval,
                                            input longint after);
  longint steps;
  if (after <= last) return last;
  steps = (after - last + longint'(interval) - 1) / longint'(interval);
  return last + steps * longint'(interval);
endfunction

// signed distance of a cycle to the nearest point of an event grid, negative before the event
function automatic int random_park_distance(input longint last, input int interval,
                                            input longint at);
  longint offset;
  offset = (at - last) % longint'(interval);
  if (offset < 0) offset += longint'(interval);
  if (offset <= longint'(interval / 2)) return int'(offset);
  return int'(offset) - interval;
endfunction

task automatic random_park_references();
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!random_park_motors[axis]) continue;
    set_reference(axis, random_park_real(-SOAK_ID_SPAN, SOAK_ID_SPAN),
                  random_park_real(-SOAK_IQ_SPAN, SOAK_IQ_SPAN));
  end
endtask

// Laws are shuffled over the motor axes, phases are drawn over a whole carrier period, and at
// least one PI axis runs on its loop timer.
task automatic random_park_bring_up(input bit lend);
  sid_law_e laws[$];
  logic [NUM_AXES-1:0] asynchronous;
  int motors;
  motors = lend ? NUM_AXES - 1 : NUM_AXES;
  random_park_motors = NUM_AXES'((1 << motors) - 1);
  random_park_lenders = lend ? NUM_AXES'(1 << (NUM_AXES - 1)) : '0;
  random_park_resolver = lend;
  laws.push_back(LAW_PI);
  laws.push_back(LAW_DEADBEAT);
  laws.push_back(LAW_HYST_VAR);
  if (!lend) laws.push_back(soak_law_of(random_park_draw(0, 3)));
  for (int i = laws.size() - 1; i > 0; i--) begin
    int j;
    sid_law_e swap;
    j = random_park_draw(0, i);
    swap = laws[i];
    laws[i] = laws[j];
    laws[j] = swap;
  end

  asynchronous = '0;
  for (int axis = 0; axis < motors; axis++) begin
    if (laws[axis] == LAW_PI && random_park_draw(0, 1) == 1) asynchronous[axis] = 1'b1;
  end
  if (asynchronous == '0) begin
    for (int axis = 0; axis < motors; axis++) begin
      if (laws[axis] == LAW_PI && asynchronous == '0) asynchronous[axis] = 1'b1;
    end
  end

  for (int axis = 0; axis < NUM_AXES; axis++) begin
    random_park_setup[axis] = soak_axis_setup(LAW_PI);
    if (axis >= motors) continue;
    random_park_setup[axis] = soak_axis_setup(laws[axis]);
    random_park_setup[axis].phase = random_park_draw(0, 2 * random_park_setup[axis].period - 1);
    if (asynchronous[axis]) begin
      random_park_setup[axis].async_enable = 1'b1;
      random_park_setup[axis].timer = random_park_draw(RANDOM_PARK_TIMER_LEAST,
                                                       RANDOM_PARK_TIMER_MOST);
    end
    vertex_delay[axis] = random_park_setup[axis].event_delay;
    hyst_write_set(axis, hyst_default(laws[axis] == LAW_HYST_LIM ? LAW_HYST_LIM : LAW_HYST_VAR));
    note($sformatf("axis %0d: %s, phase %0d, %s", axis, soak_law_name(laws[axis]),
                   random_park_setup[axis].phase, asynchronous[axis] ? $sformatf(
                   "asynchronous, timer %0d", random_park_setup[axis].timer) : "synchronous"));
  end

  jsb_start();
  if (lend) res_resolvers_on(random_park_lenders, 2'b01, RES_PERIOD_FAST, RES_OSR_FAST);
  bring_up(int'(random_park_motors), random_park_setup, 1'b0);
  if (lend) begin
    res_wait_valid(8'h40, 300000, "lend bring-up");
    note("axis 3 lends pair 0 to resolver 6");
  end
  random_park_references();
  wait_cycles(SOAK_SPEED_TIMEOUT + 4000);
endtask

// counters 1 to 12 read back to back, each against the bench's count at its setup cycle
task automatic random_park_read_counts(input int set);
  for (int i = 1; i < PM_COUNT_WORDS; i++) begin
    bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * i), random_park_count[set][i]);
    random_park_bench[set][i] = jsb_en_read[i];
    random_park_count_at[set][i] = random_park_read_at[i];
  end
endtask

function automatic bit random_park_runs_in_park(input int index);
  if (index == PM_COUNT_RES) return random_park_resolver;
  if (index >= PM_COUNT_FILTER0 && index < PM_COUNT_FILTER0 + NUM_AXES) begin
    return random_park_lenders[index-PM_COUNT_FILTER0];
  end
  return 1'b0;
endfunction

task automatic random_park_check_counts(input string label);
  for (int i = 1; i < PM_COUNT_WORDS; i++) begin
    logic [31:0] moved;
    logic [31:0] expected;
    for (int set = 0; set < 2; set++) begin
      check(random_park_count[set][i] == 32'(random_park_bench[set][i]), $sformatf(
            "%s: PM_COUNT[%0d] read %0d at cycle %0d, bench counted %0d", label, i,
            random_park_count[set][i], random_park_count_at[set][i], random_park_bench[set][i]));
    end
    moved = random_park_count[1][i] - random_park_count[0][i];
    expected = random_park_runs_in_park(i) ? 32'(random_park_count_at[1][i] - random_park_count_at[0][i])
        : 32'h0;
    check(moved == expected, $sformatf(
          "%s: PM_COUNT[%0d] moved by %0d between cycles %0d and %0d inside PARKED, %0d expected",
          label, i, moved, random_park_count_at[0][i], random_park_count_at[1][i], expected));
  end
endtask

function automatic logic [31:0] random_park_status_parked();
  logic [31:0] status;
  status = '0;
  status[0] = 1'b1;
  status[1] = 1'b1;
  status[3:2] = 2'd2;
  status[9:6] = random_park_lenders;
  status[11] = 1'b1;
  status[16] = random_park_resolver;
  return status;
endfunction

// round statistics
int random_park_delays[$];
int random_park_held[$];
int random_park_near_job[NUM_AXES];
int random_park_near_sample[NUM_AXES];
int random_park_events_first = 0;

function automatic random_park_plan_t random_park_plan(input random_park_aim_e aim, input int axis,
                                                      input int offset);
  random_park_plan_t plan;
  plan.aim = aim;
  plan.axis = axis;
  plan.offset = offset;
  return plan;
endfunction

function automatic string random_park_aim_text(input random_park_plan_t plan);
  case (plan.aim)
    RANDOM_PARK_AT_JOB:
    return $sformatf("%0d cycles from a job event of axis %0d", plan.offset, plan.axis);
    RANDOM_PARK_AT_SAMPLE:
    return $sformatf("%0d cycles from a sample event of axis %0d", plan.offset, plan.axis);
    default:
    return $sformatf("phase %0d of the job period of axis 0", plan.offset);
  endcase
endfunction

// One round: a PARK write at the planned cycle, two counter reads and a status read inside
// PARKED, the clear after the hold, and the jobs of every axis scored again after the wake.
task automatic random_park_round(input int round, input random_park_plan_t plan);
  longint target;
  longint start;
  longint entry;
  longint clear_at;
  int hold;
  int scored[NUM_AXES];
  string aim;
  string label;
  logic [31:0] data;
  label = $sformatf("round %0d", round);

  random_park_references();
  wait_cycles(random_park_draw(0, 400));
  case (plan.aim)
    RANDOM_PARK_AT_JOB: begin
      target = random_park_next(random_park_last_job[plan.axis],
                                random_park_job_interval(plan.axis), cycle + 40);
    end
    RANDOM_PARK_AT_SAMPLE: begin
      target = random_park_next(random_park_last_sample[plan.axis],
                                2 * random_park_setup[plan.axis].period, cycle + 40);
    end
    default: begin
      int span;
      int width;
      span = random_park_job_interval(0);
      width = span / RANDOM_PARK_UNIFORM;
      plan.offset = plan.offset * span / RANDOM_PARK_UNIFORM
          + (width > 1 ? random_park_draw(0, width - 1) : 0);
      target = random_park_next(random_park_last_job[0], span, cycle + 40);
    end
  endcase
  target += longint'(plan.offset);
  aim = random_park_aim_text(plan);

  // the setup cycle lands on the target when the bus is idle
  while (cycle < target - 1) @(negedge clk);
  @(posedge clk);
  random_park_clear_round();
  bus_write(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK);
  start = random_park_write_at;
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    int distance;
    if (!random_park_motors[axis]) continue;
    distance = random_park_distance(random_park_last_job[axis], random_park_job_interval(axis),
                                    start);
    if (distance <= 0 && distance >= -RANDOM_PARK_NEAR) random_park_near_job[axis]++;
    distance = random_park_distance(random_park_last_sample[axis],
                                    2 * random_park_setup[axis].period, start);
    if (distance <= 0 && distance >= -RANDOM_PARK_NEAR) random_park_near_sample[axis]++;
  end

  // entry
  @(negedge clk);
  while (u_dut.cfg.glb_status[3:2] != 2'd2 && cycle - start <= RANDOM_PARK_HANG) @(negedge clk);
  if (u_dut.cfg.glb_status[3:2] != 2'd2) begin
    check(1'b0, $sformatf("%s: PARK written at cycle %0d (%s), no PARKED within %0d cycles (GLB_STATUS %08h)",
                          label, start, aim, RANDOM_PARK_HANG, u_dut.cfg.glb_status));
    bus_write(REG_GLB_CTRL, 32'h0);
    while (u_dut.cfg.glb_status[3:2] != 2'd0 && cycle - start <= RANDOM_PARK_HANG + 200) begin
      @(negedge clk);
    end
    return;
  end
  entry = cycle;
  random_park_delays.push_back(int'(entry - start));
  hold = random_park_draw(RANDOM_PARK_HOLD_LEAST, RANDOM_PARK_HOLD_MOST);

  // two counter reads and a status read, from the second cycle of PARKED
  @(posedge clk);
  random_park_read_counts(0);
  bus_read(REG_GLB_STATUS, data);
  check(data == random_park_status_parked(), $sformatf(
        "%s: GLB_STATUS %08h inside PARKED, %08h expected", label, data,
        random_park_status_parked()));
  while (cycle < entry + longint'(hold) - 2 * (PM_COUNT_WORDS - 1)) @(negedge clk);
  random_park_read_counts(1);
  random_park_check_counts(label);

  // wake
  bus_write(REG_GLB_CTRL, 32'h0);
  clear_at = cycle;
  random_park_held.push_back(int'(clear_at - entry));
  @(negedge clk);
  while (u_dut.cfg.glb_status[3:2] != 2'd0 && cycle - clear_at <= 100) @(negedge clk);
  check(u_dut.cfg.glb_status[3:2] == 2'd0, $sformatf(
        "%s: not back in RUN 100 cycles after the clear", label));
  @(negedge clk);
  check(random_park_wake == 2, $sformatf("%s: WAKE lasted %0d cycles", label, random_park_wake));

  // what PARKED enabled
  for (int kind = 0; kind < RANDOM_PARK_KINDS; kind++) begin
    check(random_park_bad[kind] == 0, $sformatf(
          "%s: PARK written at cycle %0d (%s), PARKED from cycle %0d: %s in %0d cycles, first in cycle %0d (%s cycle %0d)",
          label, start, aim, entry, random_park_kind_name(kind), random_park_bad[kind],
          random_park_bad_cycle[kind], random_park_bad_wake[kind] ? "WAKE" : "PARKED",
          random_park_bad_index[kind]));
  end
  check(random_park_evt_bad == 0, $sformatf(
        "%s: evt_parked off the first PARKED cycle in %0d cycles", label, random_park_evt_bad));
  check(!random_park_event_last_stop, $sformatf(
        "%s: a job event in cycle %0d, the last STOP cycle before the entry", label,
        entry - 1));
  if (random_park_event_first) random_park_events_first++;
  note($sformatf("%s: PARK at cycle %0d (%s), PARKED after %0d cycles for %0d cycles%s", label,
                 start, aim, entry - start, clear_at - entry,
                 random_park_event_first ? ", an event in its first cycle" : ""));

  // every axis issues and is scored again
  foreach (scored[axis]) scored[axis] = jsb_scored[axis];
  start = cycle;
  forever begin
    bit done;
    done = 1'b1;
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      if (random_park_motors[axis] && jsb_scored[axis] < scored[axis] + RANDOM_PARK_RECORDS) begin
        done = 1'b0;
      end
    end
    if (done || cycle - start > RANDOM_PARK_SCORE_LIMIT) break;
    wait_cycles(20);
  end
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!random_park_motors[axis]) continue;
    check(jsb_scored[axis] >= scored[axis] + RANDOM_PARK_RECORDS, $sformatf(
          "%s: axis %0d: %0d jobs scored in %0d cycles after the wake", label, axis,
          jsb_scored[axis] - scored[axis], RANDOM_PARK_SCORE_LIMIT));
    check(!random_park_restart_due[axis], $sformatf(
          "%s: axis %0d issued no control job after the wake", label, axis));
  end
endtask

task automatic random_park_delay_report();
  int least;
  int most;
  int tally[5];
  real sum;
  least = 32'h7fff_ffff;
  most = 0;
  sum = 0.0;
  foreach (tally[i]) tally[i] = 0;
  foreach (random_park_delays[i]) begin
    int delay;
    delay = random_park_delays[i];
    if (delay < least) least = delay;
    if (delay > most) most = delay;
    sum += real'(delay);
    if (delay <= 4) tally[0]++;
    else if (delay <= 20) tally[1]++;
    else if (delay <= 60) tally[2]++;
    else if (delay <= 130) tally[3]++;
    else tally[4]++;
  end
  if (random_park_delays.size() == 0) return;
  note($sformatf("%0d rounds: entry delay min %0d, mean %.1f, max %0d cycles (4 or less %0d, 5 to 20 %0d, 21 to 60 %0d, 61 to 130 %0d, over 130 %0d rounds)",
                 random_park_delays.size(), least, sum / real'(random_park_delays.size()), most,
                 tally[0], tally[1], tally[2], tally[3], tally[4]));
  least = 32'h7fff_ffff;
  most = 0;
  foreach (random_park_held[i]) begin
    if (random_park_held[i] < least) least = random_park_held[i];
    if (random_park_held[i] > most) most = random_park_held[i];
  end
  note($sformatf("PARKED held %0d to %0d cycles; %0d rounds with an event in the first PARKED cycle",
                 least, most, random_park_events_first));
endtask

task automatic random_park_run(input bit lend);
  random_park_plan_t plan[$];
  logic [31:0] overruns[NUM_AXES];
  logic [31:0] skipped[NUM_AXES];
  logic [31:0] data;
  int updates;
  string text;
  watchdog_limit = 6_000_000;
  random_park_bring_up(lend);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    random_park_near_job[axis] = 0;
    random_park_near_sample[axis] = 0;
    if (!random_park_motors[axis]) continue;
    bus_read(status_addr(axis, ST_SCHED_FIRST + 1), overruns[axis]);
    bus_read(status_addr(axis, ST_SCHED_FIRST + 2), skipped[axis]);
  end
  updates = res_updates[6];

  // every sweep offset at the job events of every axis and at the sample events of the
  // asynchronous ones, and every stratum of a job period, in a shuffled order
  for (int offset = RANDOM_PARK_SWEEP_FIRST; offset <= RANDOM_PARK_SWEEP_LAST; offset++) begin
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      if (!random_park_motors[axis]) continue;
      plan.push_back(random_park_plan(RANDOM_PARK_AT_JOB, axis, offset));
      if (random_park_setup[axis].async_enable) begin
        plan.push_back(random_park_plan(RANDOM_PARK_AT_SAMPLE, axis, offset));
      end
    end
  end
  for (int stratum = 0; stratum < RANDOM_PARK_UNIFORM; stratum++) begin
    plan.push_back(random_park_plan(RANDOM_PARK_AT_PHASE, 0, stratum));
  end
  for (int i = plan.size() - 1; i > 0; i--) begin
    int j;
    random_park_plan_t swap;
    j = random_park_draw(0, i);
    swap = plan[i];
    plan[i] = plan[j];
    plan[j] = swap;
  end
  note($sformatf("%0d rounds", plan.size()));

  random_park_on = 1'b1;
  foreach (plan[round]) random_park_round(round, plan[round]);
  random_park_on = 1'b0;

  // entry delays, from the setup cycle of the PARK write to the first PARKED cycle
  check(random_park_delays.size() == plan.size(), $sformatf("%0d of %0d rounds entered PARKED",
                                                            random_park_delays.size(), plan.size()));
  random_park_delay_report();
  text = "";
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!random_park_motors[axis]) continue;
    text = {text, $sformatf(" axis %0d %0d and %0d;", axis, random_park_near_job[axis],
                            random_park_near_sample[axis])};
  end
  note($sformatf("writes up to %0d cycles before a job event and before a sample event:%s",
                 RANDOM_PARK_NEAR, text));
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!random_park_motors[axis]) continue;
    check(random_park_near_job[axis] >= RANDOM_PARK_NEAR, $sformatf(
          "stimulus: %0d writes up to %0d cycles before a job event of axis %0d",
          random_park_near_job[axis], RANDOM_PARK_NEAR, axis));
  end

  // CORDIC traffic and the jobs after each wake
  note($sformatf("%0d stale CORDIC results, %0d requests for job events in park, %0d first jobs after a wake checked",
                 random_park_stale, random_park_parked_requests, random_park_restart_checked));
  // Job events come at least 800 cycles apart and the CORDIC empties a full queue in 135, so a
  // pair can be stale here only when its request outlived a park entry.
  check(random_park_stale == 0, $sformatf("%0d stale CORDIC results, first %s", random_park_stale,
                                          random_park_stale_text));
  check(random_park_parked_requests == 0, $sformatf(
        "%0d CORDIC requests for job events that arrived while parked, first %s",
        random_park_parked_requests, random_park_request_text));
  check(random_park_restart_bad == 0, $sformatf(
        "%0d first jobs after a wake without restart and init, first %s", random_park_restart_bad,
        random_park_restart_text));

  // no trip, overrun or missed cause
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!random_park_motors[axis]) continue;
    check(random_park_trips[axis] == 0 && random_park_missed[axis] == 0
          && random_park_overruns[axis] == 0, $sformatf(
          "axis %0d: %0d trips, %0d missed and %0d overrun pulses", axis, random_park_trips[axis],
          random_park_missed[axis], random_park_overruns[axis]));
    bus_read(status_addr(axis, ST_PROT_FIRST + 0), data);
    check(data == 32'h0, $sformatf("axis %0d: latched causes %05h", axis, data));
    bus_read(status_addr(axis, ST_SCHED_FIRST + 1), data);
    check(data == overruns[axis], $sformatf("axis %0d: SCHED_OVERRUN %08h, %08h before the rounds",
                                            axis, data, overruns[axis]));
    bus_read(status_addr(axis, ST_SCHED_FIRST + 2), data);
    note($sformatf("axis %0d: %0d check skips while the filters settled after the wakes", axis,
                   data[15:0] - skipped[axis][15:0]));
    check(jsb_unmodelled[axis] == 0, $sformatf("axis %0d: %0d jobs not modelled", axis,
                                               jsb_unmodelled[axis]));
  end
  if (lend) begin
    note($sformatf("resolver 6: %0d updates, %0d of them in PARKED", res_updates[6] - updates,
                   random_park_updates));
    check(random_park_updates > 0, "resolver 6 made no update in PARKED");
    check(u_dut.res.angle_valid[6] === 1'b1, "resolver 6 not valid after the rounds");
    res_check_no_faults(8'h40, "after the rounds");
  end
  jsb_report(int'(random_park_motors), lend ? "random park with a lender" : "random park");
endtask

`SID_TEST("park_random", random_park_run(1'b0))
`SID_TEST("park_random_lend", random_park_run(1'b1))
