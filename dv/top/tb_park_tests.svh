// park entry with work in flight on axis 0, sampled at the falling edge

localparam int PARK_EVENT_DELAY = 5;
localparam int PARK_GUARD = 4;
localparam int PARK_HOLD = 300;
localparam int PARK_ENTRY_LIMIT = 400;
localparam int PARK_STATE_RUN = 0;
localparam int PARK_STATE_STOP = 1;
localparam int PARK_STATE_PARKED = 2;
localparam int PARK_STATE_WAKE = 3;
localparam int PARK_SELECT_ANY = 0;
localparam int PARK_SELECT_APART = 1;
localparam int PARK_SELECT_NEAR = 2;

// The rotor turns one count every 50 cycles, so a Park pair of the wrong sample event is 20
// counts off or more, against a tolerance of 3.
localparam real PARK_ROTOR_SPEED = 1953.125;
localparam real PARK_ANGLE_TOLERANCE = 3.0 / 1024.0;

bit park_watch = 1'b0;
bit park_angle_on = 1'b0;
bit park_tags_on = 1'b0;
int park_job_interval = 2000;
int park_sample_interval = 2000;

// GLB_CTRL writes, events and jobs of axis 0
longint park_write_setup = -1;
logic park_write_value = 1'b0;
int park_tag_count = 0;
int park_tag_checked = 0;
int park_tag_errors = 0;
longint park_job_last = -1;
longint park_sample_last = -1;
longint park_vertex_last = -1;
longint park_pair_vertex = -1;
longint park_issue_last = -1;
longint park_issue_event = -1;
longint park_done_last = -1;
bit park_running_control = 1'b0;
int park_angle_checks = 0;
int park_angle_failures = 0;
real park_angle_worst = 0.0;
logic [1:0] park_state_q = 2'd0;
bit park_work_q = 1'b0;
logic [5:0] park_gate_q = '0;

// one park point
longint park_target = -1;
bit park_target_seen = 1'b0;
longint park_stop_rise = -1;
longint park_entry = -1;
longint park_wake = -1;
longint park_axis_back = -1;
longint park_parked_fall = -1;
longint park_run_back = -1;
longint park_last_work = -1;
bit park_work_before_entry = 1'b0;
logic [1:0] park_first_events = 2'b00;
logic park_axis_at_entry = 1'b0;
int park_parked_cycles = 0;
int park_cordic_parked = 0;
int park_dp_parked = 0;
int park_axis_parked = 0;
int park_filter_parked = 0;
int park_work_parked = 0;
int park_events_parked = 0;
int park_state_errors = 0;
int park_evt_parked_pulses = 0;
longint park_evt_parked_at = -1;
longint park_point_issue = -1;
longint park_wake_event = -1;
int park_wake_events = 0;
int park_wake_skips = 0;
longint park_wake_issue = -1;
longint park_wake_issue_event = -1;
real park_wake_angle_error = -1.0;
logic [5:0] park_gate_seen = '0;
int park_trip_cycles = 0;
int park_overrun_pulses = 0;

// sweep results
int park_hits = 0;
int park_hits_both = 0;
int park_points = 0;
string park_delays = "";

function automatic bit park_work_now();
  return u_dut.pm.dp_request === 1'b1 || u_dut.pm.dp_busy === 1'b1
      || u_dut.angle.req_valid === 1'b1 || u_dut.angle.req_wake === 1'b1
      || u_dut.pm.cordic_busy === 1'b1;
endfunction

// park_stop and parked of each park state
function automatic bit park_flags_match(input logic [1:0] state);
  case (state)
    2'(PARK_STATE_RUN): return u_dut.pm.park_stop === 1'b0 && u_dut.pm.parked === 1'b0;
    2'(PARK_STATE_STOP): return u_dut.pm.park_stop === 1'b1 && u_dut.pm.parked === 1'b0;
    default: return u_dut.pm.park_stop === 1'b1 && u_dut.pm.parked === 1'b1;
  endcase
endfunction

always @(negedge clk) begin
  logic [1:0] state;
  bit work;
  bit sample_now;
  bit job_now;
  state = u_dut.cfg.glb_status[3:2];
  sample_now = u_dut.events.sample_event[0] === 1'b1;
  job_now = u_dut.events.job_event[0] === 1'b1;
  // a sample event alone ends in no cordic request, so it does not hold the entry
  work = park_work_now() || job_now;

  if (psel === 1'b1 && penable === 1'b0 && pwrite === 1'b1 && paddr == REG_GLB_CTRL) begin
    park_write_setup = cycle;
    park_write_value = pwdata[GLB_CTRL_PARK];
  end

  if (rst_n !== 1'b1) begin
    park_tag_count = 0;
    park_running_control = 1'b0;
  end else begin
    // requests and results of axis 0 carry the tag of its latest job event
    if (u_dut.angle.req_valid === 1'b1 && u_dut.angle.req_ready === 1'b1
        && u_dut.angle.req_axis == 0) begin
      if (u_dut.angle.req_pair == PAIR_PARK) park_pair_vertex = park_vertex_last;
      if (park_tags_on) park_tag_checked++;
      if (park_tags_on && int'(u_dut.angle.req_tag) != (park_tag_count + 3) % 4) begin
        park_tag_errors++;
        if (park_tag_errors <= 5) begin
          check(1'b0, $sformatf("request of axis 0 at cycle %0d has tag %0d after %0d job events",
                                cycle, u_dut.angle.req_tag, park_tag_count));
        end
      end
    end
    if (park_tags_on && u_dut.angle.res_valid === 1'b1 && u_dut.angle.res_axis == 0) begin
      park_tag_checked++;
      if (int'(u_dut.angle.res_tag) != (park_tag_count + 3) % 4) begin
        park_tag_errors++;
        if (park_tag_errors <= 5) begin
          check(1'b0, $sformatf("result of axis 0 at cycle %0d has tag %0d after %0d job events",
                                cycle, u_dut.angle.res_tag, park_tag_count));
        end
      end
    end
    if (job_now) park_tag_count++;

    if (sample_now) begin
      park_sample_last = cycle;
      if (u_dut.pm.parked !== 1'b1) park_vertex_last = cycle;
    end
    if (job_now) begin
      park_job_last = cycle;
      if (park_watch && cycle == park_target) park_target_seen = 1'b1;
      if (park_watch && park_run_back >= 0 && park_wake_issue < 0) begin
        if (park_wake_event < 0) park_wake_event = cycle;
        park_wake_events++;
      end
    end
    if (u_dut.job.done === 1'b1 && park_running_control) begin
      park_done_last = cycle;
      park_running_control = 1'b0;
    end

    // control jobs of axis 0: the Park pair against the rotor at the carrier point of the
    // latest sample event before its PAIR_PARK request
    if (u_dut.job.issue === 1'b1 && u_dut.job.busy !== 1'b1 && u_dut.job.kind == JOB_CONTROL
        && u_dut.job.axis == 0) begin
      real error;
      park_issue_last = cycle;
      park_issue_event = park_job_last;
      park_running_control = 1'b1;
      error = -1.0;
      if (park_pair_vertex >= 0 && angle_history.exists(park_pair_vertex - PARK_EVENT_DELAY)) begin
        error = magnitude_of(wrap_turns(
            turns_of(real'(u_dut.job.cos_park), real'(u_dut.job.sin_park))
            - electrical_at(park_pair_vertex - PARK_EVENT_DELAY, 4)));
      end
      if (park_angle_on && error >= 0.0) begin
        park_angle_checks++;
        if (error > park_angle_worst) park_angle_worst = error;
        if (error > PARK_ANGLE_TOLERANCE) begin
          park_angle_failures++;
          if (park_angle_failures <= 5) begin
            check(1'b0, $sformatf(
                  "job of axis 0 at cycle %0d: Park angle %.2f counts off the rotor at the carrier point of the sample event at %0d",
                  cycle, error * 1024.0, park_pair_vertex));
          end
        end
      end
      if (park_watch && park_entry < 0) park_point_issue = cycle;
      if (park_watch && park_run_back >= 0 && park_wake_issue < 0) begin
        park_wake_issue = cycle;
        park_wake_issue_event = park_job_last;
        park_wake_angle_error = error;
      end
    end
    if (park_watch && park_run_back >= 0 && park_wake_issue < 0
        && u_dut.cfg.evt_skipped[0] === 1'b1) begin
      park_wake_skips++;
    end
  end

  if (park_watch && rst_n === 1'b1) begin
    if (!park_flags_match(state)) park_state_errors++;

    // state changes
    if (state == 2'(PARK_STATE_STOP) && park_state_q == 2'(PARK_STATE_RUN) && park_stop_rise < 0)
    begin
      park_stop_rise = cycle;
    end
    if (state == 2'(PARK_STATE_PARKED) && park_state_q != 2'(PARK_STATE_PARKED) && park_entry < 0)
    begin
      park_entry = cycle;
      park_work_before_entry = park_work_q;
      park_first_events = {job_now, sample_now};
      park_axis_at_entry = u_dut.pm.en_axis[0];
    end
    if (state == 2'(PARK_STATE_WAKE) && park_state_q == 2'(PARK_STATE_PARKED)) park_wake = cycle;
    if (park_wake >= 0 && park_axis_back < 0 && u_dut.pm.en_axis[0] === 1'b1) park_axis_back = cycle;
    if (park_wake >= 0 && park_parked_fall < 0 && u_dut.pm.parked !== 1'b1) park_parked_fall = cycle;
    if (state == 2'(PARK_STATE_RUN) && park_state_q == 2'(PARK_STATE_WAKE)) park_run_back = cycle;
    if (park_stop_rise >= 0 && park_entry < 0 && work) park_last_work = cycle;

    // every cycle of PARKED
    if (state == 2'(PARK_STATE_PARKED)) begin
      park_parked_cycles++;
      if (u_dut.pm.en_cordic !== 1'b0) park_cordic_parked++;
      if (u_dut.pm.en_dp !== 1'b0) park_dp_parked++;
      if (park_work_now()) park_work_parked++;
      if (cycle != park_entry) begin
        if (u_dut.pm.en_axis[0] !== 1'b0) park_axis_parked++;
        if (u_dut.pm.en_filter[0] !== 1'b0) park_filter_parked++;
        if (sample_now || job_now) park_events_parked++;
      end
    end
    if (u_dut.cfg.evt_parked === 1'b1) begin
      park_evt_parked_pulses++;
      park_evt_parked_at = cycle;
    end

    // the run after the wake
    if (park_run_back >= 0) park_gate_seen |= gate[5:0] & ~park_gate_q;
    if (u_dut.trip.tripped[0] === 1'b1) park_trip_cycles++;
    if (u_dut.fault.overrun[0] === 1'b1) park_overrun_pulses++;
  end
  park_state_q = state;
  park_work_q = work;
  park_gate_q = gate[5:0];
end

function automatic void park_point_clear(input longint target);
  park_target = target;
  park_target_seen = 1'b0;
  park_stop_rise = -1;
  park_entry = -1;
  park_wake = -1;
  park_axis_back = -1;
  park_parked_fall = -1;
  park_run_back = -1;
  park_last_work = -1;
  park_work_before_entry = 1'b0;
  park_first_events = 2'b00;
  park_axis_at_entry = 1'b0;
  park_parked_cycles = 0;
  park_cordic_parked = 0;
  park_dp_parked = 0;
  park_axis_parked = 0;
  park_filter_parked = 0;
  park_work_parked = 0;
  park_events_parked = 0;
  park_state_errors = 0;
  park_evt_parked_pulses = 0;
  park_evt_parked_at = -1;
  park_point_issue = -1;
  park_wake_event = -1;
  park_wake_events = 0;
  park_wake_skips = 0;
  park_wake_issue = -1;
  park_wake_issue_event = -1;
  park_wake_angle_error = -1.0;
  park_gate_seen = '0;
  park_trip_cycles = 0;
  park_overrun_pulses = 0;
endfunction

// PM_COUNT word against the bench's count at the read's setup cycle
task automatic park_count_read(input int index, input string where, output logic [31:0] value);
  bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * index), value);
  check(jsb_en_read_seen[index] && value == 32'(jsb_en_read[index]), $sformatf(
        "%s: PM_COUNT[%0d] %0d, the testbench counted %0d", where, index, value,
        jsb_en_read[index]));
endtask

// the next job event of axis 0 from which the write can still be placed, predicted from the
// last one; APART wants no sample event within 100 cycles of it, NEAR one within 10
function automatic longint park_next_event(input int offset, input int selection);
  longint candidate;
  longint gap;
  longint next_sample;
  candidate = park_job_last;
  for (int k = 0; k < 64; k++) begin
    candidate += park_job_interval;
    if (candidate + offset < cycle + 40) continue;
    next_sample = park_sample_last;
    while (next_sample + park_sample_interval <= candidate) next_sample += park_sample_interval;
    gap = candidate - next_sample;
    if (next_sample + park_sample_interval - candidate < gap) begin
      gap = next_sample + park_sample_interval - candidate;
    end
    if (selection == PARK_SELECT_APART && gap < 100) continue;
    if (selection == PARK_SELECT_NEAR && gap > 10) continue;
    return candidate;
  end
  return -1;
endfunction

// one PARK write with its setup cycle OFFSET cycles from a job event, the park, the wake and
// the run after it
task automatic park_point(input int offset, input int selection, input string label);
  longint target;
  longint setup_at;
  longint clear_at;
  logic [31:0] data;
  logic [31:0] overrun_before;
  logic [31:0] cordic_entry;
  logic [31:0] dp_entry;
  logic [31:0] cordic_held;
  logic [31:0] dp_held;
  int recorded_before;
  int scored_before;
  int unmodelled_before;
  int waited;
  int delay;
  string where;
  string work;

  where = $sformatf("%s, write at %0d", label, offset);
  bus_read(status_addr(0, ST_SCHED_FIRST + 1), overrun_before);
  target = park_next_event(offset, selection);
  check(target >= 0, $sformatf("%s: no job event of the kind wanted", where));
  if (target < 0) return;
  setup_at = target + longint'(offset);
  park_point_clear(target);
  park_watch = 1'b1;

  // the setup cycle of the write placed exactly
  @(posedge clk);
  while (cycle + 1 < setup_at) @(posedge clk);
  bus_write(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK);
  check(park_write_setup == setup_at && park_write_value === 1'b1, $sformatf(
        "%s: setup cycle of the PARK write %0d, meant %0d", where, park_write_setup, setup_at));

  // entry
  waited = 0;
  while (park_entry < 0 && waited < PARK_ENTRY_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  check(park_entry >= 0, $sformatf("%s: not parked %0d cycles after the write", where,
                                   PARK_ENTRY_LIMIT));
  delay = park_entry >= 0 ? int'(park_entry - setup_at) : -1;
  bus_read(REG_GLB_STATUS, data);
  check(data[0] && data[1] && data[3:2] == 2'(PARK_STATE_PARKED) && data[11]
        && data[10:4] == 0 && data[16:12] == 0, $sformatf(
        "%s: GLB_STATUS %08h after the entry", where, data));
  park_count_read(PM_COUNT_CORDIC, where, cordic_entry);
  park_count_read(PM_COUNT_DP, where, dp_entry);
  wait_cycles(PARK_HOLD);
  park_count_read(PM_COUNT_CORDIC, where, cordic_held);
  park_count_read(PM_COUNT_DP, where, dp_held);
  bus_read(REG_GLB_STATUS, data);
  check(data[3:2] == 2'(PARK_STATE_PARKED), $sformatf("%s: GLB_STATUS %08h while parked", where,
                                                      data));
  check(cordic_held == cordic_entry && dp_held == dp_entry, $sformatf(
        "%s: over %0d parked cycles PM_COUNT CORDIC moved by %0d and DP by %0d", where, PARK_HOLD,
        cordic_held - cordic_entry, dp_held - dp_entry));

  // wake
  bus_write(REG_GLB_CTRL, 32'h0);
  clear_at = park_write_setup;
  recorded_before = jsb_recorded[0];
  scored_before = jsb_scored[0];
  unmodelled_before = jsb_unmodelled[0];
  waited = 0;
  while (park_run_back < 0 && waited < 50) begin
    @(posedge clk);
    waited++;
  end

  // the rules of the entry and the exit
  check(park_stop_rise == setup_at + 2, $sformatf("%s: park_stop rose at %0d, setup cycle %0d",
                                                  where, park_stop_rise, setup_at));
  check(park_entry >= setup_at + PARK_GUARD && !park_work_before_entry, $sformatf(
        "%s: PARKED from %0d, setup cycle %0d, work in the cycle before %0b", where, park_entry,
        setup_at, park_work_before_entry));
  check(park_cordic_parked == 0 && park_dp_parked == 0, $sformatf(
        "%s: in %0d PARKED cycles the CORDIC was enabled in %0d and the datapath in %0d", where,
        park_parked_cycles, park_cordic_parked, park_dp_parked));
  check(park_work_parked == 0, $sformatf(
        "%s: a request, datapath request or busy unit in %0d PARKED cycles", where,
        park_work_parked));
  check(park_axis_at_entry === 1'b1 && park_axis_parked == 0 && park_filter_parked == 0,
        $sformatf("%s: modulator domain %b in the first PARKED cycle, enabled in %0d later ones (filter domain %0d)",
                  where, park_axis_at_entry, park_axis_parked, park_filter_parked));
  check(park_events_parked == 0, $sformatf("%s: %0d events after the first PARKED cycle", where,
                                           park_events_parked));
  check(park_evt_parked_pulses == 1 && park_evt_parked_at == park_entry, $sformatf(
        "%s: %0d evt_parked pulses, the last at %0d, entry at %0d", where, park_evt_parked_pulses,
        park_evt_parked_at, park_entry));
  check(park_state_errors == 0, $sformatf("%s: park_stop and parked off the state in %0d cycles",
                                          where, park_state_errors));
  check(park_target_seen == (park_entry < 0 || park_entry >= target), $sformatf(
        "%s: job event at %0d %s with the entry at %0d", where, target,
        park_target_seen ? "given" : "not given", park_entry));
  check(park_wake == clear_at + 2 && park_axis_back == park_wake + 1
        && park_parked_fall == park_wake + 2 && park_run_back == park_wake + 2, $sformatf(
        "%s: clear at %0d, WAKE at %0d, modulator domain back at %0d, parked low at %0d, RUN at %0d",
        where, clear_at, park_wake, park_axis_back, park_parked_fall, park_run_back));

  // the run after the wake: every job event skipped until the first issue, which answers the
  // latest event with the right Park pair
  waited = 0;
  while (park_wake_issue < 0 && waited < 6 * park_sample_interval + 4 * park_job_interval) begin
    @(posedge clk);
    waited++;
  end
  check(park_wake_issue >= 0, $sformatf("%s: no control job within %0d cycles of the wake", where,
                                        waited));
  if (park_wake_issue >= 0) begin
    check(park_wake_issue - park_wake_issue_event <= 200
          && park_wake_events == park_wake_skips + 1, $sformatf(
          "%s: first job issued at %0d for the event at %0d, after %0d events and %0d skips",
          where, park_wake_issue, park_wake_issue_event, park_wake_events, park_wake_skips));
    check(park_wake_angle_error >= 0.0 && park_wake_angle_error <= PARK_ANGLE_TOLERANCE,
          $sformatf("%s: first job after the wake has a Park angle %.2f counts off the rotor",
                    where, park_wake_angle_error * 1024.0));
    check((park_wake_event - target) % longint'(park_job_interval) == 0, $sformatf(
          "%s: first job event after the wake at %0d, out of phase with %0d", where,
          park_wake_event, target));
  end
  wait_running(0, 30000);
  jsb_wait_records(0, 3);

  // a phase starts where its stretch begins, so its low side may first turn on two periods on
  waited = 0;
  while (park_gate_seen != 6'h3f && waited < 6 * park_sample_interval) begin
    @(posedge clk);
    waited++;
  end
  check(jsb_scored[0] - scored_before >= 3 && jsb_unmodelled[0] == unmodelled_before
        && jsb_scored[0] - scored_before == jsb_recorded[0] - recorded_before, $sformatf(
        "%s: %0d records after the wake, %0d scored", where, jsb_recorded[0] - recorded_before,
        jsb_scored[0] - scored_before));
  check(park_gate_seen == 6'h3f, $sformatf("%s: gates %b turned on after the wake", where,
                                           park_gate_seen));
  bus_read(status_addr(0, ST_SCHED_FIRST + 1), data);
  check(data == overrun_before && park_overrun_pulses == 0, $sformatf(
        "%s: SCHED_OVERRUN %08h, %08h before the park", where, data, overrun_before));
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0 && park_trip_cycles == 0, $sformatf(
        "%s: latched causes %05h, tripped in %0d cycles", where, data, park_trip_cycles));
  park_watch = 1'b0;

  work = "no work in STOP";
  if (park_last_work >= 0) work = $sformatf("last work at %0d", park_last_work - setup_at);
  note($sformatf(
       "%s: setup %0d, job event %0d, PARKED %0d cycles after the setup cycle (%s), events in its first cycle %b, CORDIC and datapath counters %0d and %0d held over %0d cycles; after the wake %0d events skipped, Park angle %.2f counts off",
       where, setup_at, target, delay, work, park_first_events,
       cordic_entry, dp_entry, PARK_HOLD, park_wake_skips, park_wake_angle_error * 1024.0));
  park_points++;
  if (park_first_events != 2'b00) park_hits++;
  if (park_first_events == 2'b11) park_hits_both++;
  park_delays = {park_delays, $sformatf(" %0d:%0d", offset, delay)};
endtask

task automatic park_sweep_offsets(input int first, input int last, input int selection,
                                  input string label);
  park_delays = "";
  for (int offset = first; offset <= last; offset++) park_point(offset, selection, label);
  note($sformatf("%s: entry delay by write offset%s", label, park_delays));
endtask

// axis 0 alone, its plant frozen at zero current and its rotor turning
task automatic park_bring_up(input axis_setup_t setup, input int job_interval,
                             input int sample_interval);
  axis_setup_t setups[NUM_AXES];
  foreach (setups[i]) setups[i] = default_setup();
  setups[0] = setup;
  park_job_interval = job_interval;
  park_sample_interval = sample_interval;
  park_tag_checked = 0;
  park_tag_errors = 0;
  park_angle_checks = 0;
  park_angle_failures = 0;
  park_angle_worst = 0.0;
  plant_freeze(0, 1'b1);
  corner_bring_up(4'b0001, setups);
  park_tags_on = 1'b1;
  plant_set_speed(0, PARK_ROTOR_SPEED);
  jsb_wait_records(0, 4);
  park_angle_on = 1'b1;
  jsb_wait_records(0, 2);
  check(park_job_last - park_issue_event <= longint'(job_interval) && park_issue_event >= 0,
        "no job issued for the latest events before the sweep");
endtask

task automatic park_finish(input string label);
  park_angle_on = 1'b0;
  park_tags_on = 1'b0;
  note($sformatf("%s: %0d park points, %0d with an event in the first PARKED cycle; %0d tags checked; %0d Park angles checked, worst %.2f counts",
                 label, park_points, park_hits, park_tag_checked, park_angle_checks,
                 park_angle_worst * 1024.0));
  check(park_angle_checks > 0 && park_tag_checked > 0, "no Park angle or tag checked");
  jsb_report(4'b0001, label);
  check(jsb_errors_seen == 0, $sformatf("%s: %0d scoreboard errors", label, jsb_errors_seen));
endtask

function automatic axis_setup_t park_setup();
  axis_setup_t setup;
  setup = default_setup();
  setup.event_delay = PARK_EVENT_DELAY;
  return setup;
endfunction

// the PARK write from 6 cycles before a job event to 3 after it, then at the pick, the issue
// and the middle of the job that follows the event
task automatic test_park_sweep();
  int issue_offset;
  int job_cycles;
  watchdog_limit = 500_000;
  park_points = 0;
  park_hits = 0;
  park_hits_both = 0;
  park_bring_up(park_setup(), 2000, 2000);
  issue_offset = int'(park_issue_last - park_issue_event);
  job_cycles = int'(park_done_last - park_issue_last);
  note($sformatf("jobs issued %0d cycles after their event and done %0d cycles later",
                 issue_offset, job_cycles));
  check(park_done_last > park_issue_last && issue_offset > 0 && issue_offset < 200,
        "no finished job to place the datapath points");
  park_sweep_offsets(-6, 3, PARK_SELECT_ANY, "sync");
  park_delays = "";
  park_point(issue_offset - 3, PARK_SELECT_ANY, "pick");
  check(park_point_issue < park_stop_rise, $sformatf(
        "pick point: job issued at %0d, park_stop rose at %0d", park_point_issue, park_stop_rise));
  park_point(issue_offset - 2, PARK_SELECT_ANY, "issue");
  check(park_point_issue == park_stop_rise, $sformatf(
        "issue point: job issued at %0d, park_stop rose at %0d", park_point_issue,
        park_stop_rise));
  park_point(issue_offset + job_cycles / 2, PARK_SELECT_ANY, "job");
  note($sformatf("datapath points: entry delay by write offset%s", park_delays));
  park_finish("park sweep");
endtask

// the loop timer apart from and next to a sample event, and both vertices in synchronous mode
task automatic test_park_sweep_async();
  axis_setup_t setup;
  watchdog_limit = 800_000;
  park_points = 0;
  park_hits = 0;
  park_hits_both = 0;
  setup = park_setup();
  setup.async_enable = 1'b1;
  setup.timer = 700;
  setup.load_mode = LOAD_IMMEDIATE;
  park_bring_up(setup, 700, 2000);
  park_sweep_offsets(-6, 3, PARK_SELECT_APART, "async apart");
  park_sweep_offsets(-6, 3, PARK_SELECT_NEAR, "async near");
  park_finish("park sweep async");

  // a fresh start in the new mode, with the rotor back at the encoder zero
  bus_write(axis_addr(0, AX_CTRL), 32'h0);
  wait_cycles(2000);
  plant_set_speed(0, 0.0);
  rst_n <= 1'b0;
  presetn <= 1'b0;
  wait_cycles(4);
  plant_set_angle(0, 0.0);
  wait_cycles(4);
  rst_n <= 1'b1;
  presetn <= 1'b1;
  wait_cycles(2);
  park_points = 0;
  park_hits = 0;
  park_hits_both = 0;
  setup = park_setup();
  setup.sample_mode = SMP_BOTH;
  setup.load_mode = LOAD_BOTH;
  park_bring_up(setup, 1000, 1000);
  park_sweep_offsets(-6, 3, PARK_SELECT_ANY, "both vertices");
  park_finish("park sweep both vertices");
endtask

// the PARK write one cycle at a time until events fall in the first PARKED cycle; the jobs
// after the wake must still take their pairs
task automatic test_park_event_first_cycle();
  watchdog_limit = 400_000;
  park_points = 0;
  park_hits = 0;
  park_hits_both = 0;
  park_bring_up(park_setup(), 2000, 2000);
  park_sweep_offsets(-8, 0, PARK_SELECT_ANY, "first cycle");
  note($sformatf("%0d of %0d write offsets gave events in the first PARKED cycle", park_hits,
                 park_points));
  check(park_hits > 0 && park_hits == park_hits_both, $sformatf(
        "%0d write offsets gave events in the first PARKED cycle, %0d both a sample and a job event",
        park_hits, park_hits_both));
  park_finish("park event first cycle");
endtask

`SID_TEST("park_sweep", test_park_sweep())
`SID_TEST("park_sweep_async", test_park_sweep_async())
`SID_TEST("park_event_first_cycle", test_park_event_first_cycle())
