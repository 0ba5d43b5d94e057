// sweep settings
localparam int SLP_DWELL = 64;
localparam int SLP_PARK_LIMIT = 1000;
localparam int SLP_DISABLE_WINDOW = 200;
// a job of the resolver unit lasts L = 30 cycles, and one that its slot's stop meets runs to its end
localparam int SLP_JOB_CYCLES = 30;
localparam int SLP_GIVE_UP = 3;
localparam int SLP_RESOLVER = 6;
localparam logic [1:0] SLP_STATE_PARKED = 2'd2;

// A handover to the observer takes some 30,000 cycles, so only the points every
// SLP_OBSERVER_EVERY cycles, and every SLP_OBSERVER_NEAR cycles up to J + SLP_NEAR_JOB where
// the job and its observer entry lie, wait for one. The others follow the restart in FORCED.
localparam int SLP_OBSERVER_EVERY = 64;
localparam int SLP_OBSERVER_NEAR = 8;
localparam int SLP_NEAR_JOB = 256;

typedef enum int {
  SLP_PARK,
  SLP_PARK_RESOLVER,
  SLP_DISABLE
} slp_kind_e;

// axis 0, its slot and the power manager, sampled at the falling edge
bit slp_on = 1'b0;
longint slp_job_event = -1;
longint slp_issue = -1;
longint slp_entry = -1;
longint slp_setup = -1;
longint slp_setup_job = -1;
longint slp_setup_entry = -1;
logic [1:0] slp_setup_mode = SL_OFF;
longint slp_entries[$];
int slp_parked;
longint slp_parked_at;
int slp_cordic_on;
int slp_dp_on;
int slp_res_on;
int slp_res_late;
longint slp_res_late_at;
int slp_res_off;
int slp_res_invalid;
int slp_res_updates;
int slp_slot_updates;
int slp_evt_parked;
longint slp_evt_parked_at;
longint slp_enable_fall;
int slp_res_after;
longint slp_res_last;
longint slp_slot_fall;
longint slp_forced_at = -1;
logic slp_forced_run = 1'b0;
logic slp_forced_aligning = 1'b0;
logic [1:0] slp_mode_q = SL_OFF;
logic slp_enable_q = 1'b0;
logic slp_slot_q = 1'b0;

function automatic void slp_clear();
  slp_setup = -1;
  slp_entries.delete();
  slp_parked = 0;
  slp_parked_at = -1;
  slp_cordic_on = 0;
  slp_dp_on = 0;
  slp_res_on = 0;
  slp_res_late = 0;
  slp_res_late_at = -1;
  slp_res_off = 0;
  slp_res_invalid = 0;
  slp_res_updates = 0;
  slp_slot_updates = 0;
  slp_evt_parked = 0;
  slp_evt_parked_at = -1;
  slp_enable_fall = -1;
  slp_res_after = 0;
  slp_res_last = -1;
  slp_slot_fall = -1;
endfunction

always @(negedge clk) begin
  if (rst_n === 1'b1) begin
    logic [1:0] mode;
    mode = sls_mode(0);
    if (u_dut.events.job_event[0] === 1'b1) slp_job_event = cycle;
    if (u_dut.obs.valid === 1'b1 && int'(u_dut.obs.axis) == 0) slp_entry = cycle;
    if (u_dut.job.issue === 1'b1 && u_dut.job.kind == JOB_CONTROL && int'(u_dut.job.axis) == 0
        && u_dut.job.observe === 1'b1) begin
      slp_issue = cycle;
    end
    if (mode == SL_FORCED && slp_mode_q != SL_FORCED) begin
      slp_forced_at = cycle;
      slp_forced_run = u_dut.res.obs_run[0];
      slp_forced_aligning = u_dut.cfg.sl_status[0][SL_ST_STATE][SL_STATE_ALIGNING];
    end

    if (slp_on) begin
      bit slot_update;
      slot_update = u_dut.res.update_valid === 1'b1 && u_dut.res.update_obs === 1'b1
          && u_dut.res.update_res[1:0] == 2'd0;

      // the first write of a point
      if (slp_setup < 0 && psel === 1'b1 && penable !== 1'b1 && pwrite === 1'b1
          && (paddr == REG_GLB_CTRL || paddr == axis_addr(0, AX_CTRL))) begin
        slp_setup = cycle;
        slp_setup_job = slp_job_event;
        slp_setup_entry = slp_entry;
        slp_setup_mode = mode;
      end
      if (u_dut.obs.valid === 1'b1 && int'(u_dut.obs.axis) == 0) slp_entries.push_back(cycle);
      if (u_dut.cfg.evt_parked === 1'b1) begin
        slp_evt_parked++;
        slp_evt_parked_at = cycle;
      end

      // PARKED, told from WAKE by the park state
      if (u_dut.pm.parked === 1'b1 && u_dut.cfg.glb_status[3:2] == SLP_STATE_PARKED) begin
        slp_parked++;
        if (slp_parked == 1) slp_parked_at = cycle;
        if (u_dut.pm.en_cordic !== 1'b0) slp_cordic_on++;
        if (u_dut.pm.en_dp !== 1'b0) slp_dp_on++;
        if (u_dut.pm.en_res !== 1'b0) begin
          slp_res_on++;
          if (slp_parked > 1) begin
            if (slp_res_late == 0) slp_res_late_at = cycle;
            slp_res_late++;
          end
        end
        if (u_dut.pm.en_res !== 1'b1) slp_res_off++;
        if (slot_update) slp_slot_updates++;
        if (u_dut.res.angle_valid[SLP_RESOLVER] !== 1'b1) slp_res_invalid++;
        if (u_dut.res.update_valid === 1'b1 && u_dut.res.update_obs !== 1'b1
            && int'(u_dut.res.update_res) == SLP_RESOLVER) begin
          slp_res_updates++;
        end
      end

      // disable: A, the first cycle with ENABLE low, then the resolver domain and the slot
      if (slp_enable_q === 1'b1 && u_dut.cfg.axis_enable[0] !== 1'b1 && slp_enable_fall < 0) begin
        slp_enable_fall = cycle;
      end
      if (slp_enable_fall >= 0 && cycle > slp_enable_fall && u_dut.cfg.axis_enable[0] !== 1'b1)
      begin
        if (u_dut.pm.en_res !== 1'b0) begin
          slp_res_after++;
          slp_res_last = cycle;
        end
        if (slot_update) slp_slot_updates++;
        if (slp_slot_q === 1'b1 && u_dut.res.obs_valid[0] !== 1'b1) slp_slot_fall = cycle;
      end
    end
    slp_mode_q = mode;
    slp_enable_q = u_dut.cfg.axis_enable[0];
    slp_slot_q = u_dut.res.obs_valid[0];
  end
end

// figures per point, in the order swept
int slp_offsets[$];
int slp_figures[$];
int slp_cordic_figures[$];
int slp_points;
int slp_observer_points;
int slp_handovers;
int slp_misses;
int slp_res_updates_total;

task automatic slp_summary(input string label, input string figure);
  int first;
  first = 0;
  for (int i = 1; i <= slp_offsets.size(); i++) begin
    if (i == slp_offsets.size() || slp_figures[i] != slp_figures[first]
        || slp_cordic_figures[i] != slp_cordic_figures[first]) begin
      note($sformatf("%s: J+%0d to J+%0d (%0d points): %s %0d%s", label, slp_offsets[first],
                     slp_offsets[i-1], i - first, figure, slp_figures[first],
                     slp_cordic_figures[first] > 0 ? $sformatf(", en_cordic cycles %0d",
                     slp_cordic_figures[first]) : ""));
      first = i;
    end
  end
endtask

// The test process waits at rising edges, so it reads the monitor's values of the falling edge
// before and never races it. At a rising edge the count still holds the cycle that it ends.

// the next observing job of axis 0, the first after a restart or a handover; returns its job event
task automatic slp_reference(input int interval, output longint reference);
  longint previous;
  longint start;
  previous = slp_issue;
  start = cycle;
  while (slp_issue == previous && cycle - start < 4 * interval + 2000) @(posedge clk);
  check(slp_issue != previous, $sformatf("no observing job of axis 0 in %0d cycles", cycle - start));
  reference = slp_job_event;
  check(reference >= 0 && slp_issue - reference < interval, $sformatf(
        "observing job at %0d without its job event (last at %0d)", slp_issue, reference));
endtask

// J + offset for the reference job event J, or for the next one when the cycle has passed
function automatic longint slp_target(input longint reference, input int offset,
                                      input int interval);
  if (reference + offset > slp_issue + 2) return reference + offset;
  return reference + interval + offset;
endfunction

// the write's setup cycle placed on a cycle; called at a rising edge before it, the bus idle
task automatic slp_write_at(input longint at, input logic [PADDR_W-1:0] addr,
                            input logic [31:0] data);
  check(bus_served == bus_tickets && at > cycle + 1, $sformatf(
        "write meant for cycle %0d at cycle %0d with %0d transfers waiting", at, cycle + 1,
        bus_tickets - bus_served));
  if (at > cycle + 1) repeat (at - cycle - 1) @(posedge clk);
  bus_write(addr, data);
endtask

// the axis on to the observer from its restart, the gates running
task automatic slp_handover(input string label);
  sls_sync_rotor(0, 40000);
  sls_wait_mode(0, SL_OBSERVER, 300000, label);
  if (sls_mode(0) === SL_OBSERVER) slp_handovers++;
  wait_running(0, 20000);
endtask

// FORCED with alignment after a cycle, obs_run low in its first cycle
task automatic slp_check_restart(input longint after, input string where);
  longint start;
  start = cycle;
  while (slp_forced_at <= after && cycle - start < 100) @(posedge clk);
  check(slp_forced_at > after && slp_forced_aligning === 1'b1 && slp_forced_run === 1'b0,
        $sformatf("%s: restart: FORCED at %0d, %0d cycles after %0d, aligning %b, obs_run %b in its first cycle",
                  where, slp_forced_at, slp_forced_at - after, after, slp_forced_aligning,
                  slp_forced_run));
endtask

// PM_COUNT RES and CORDIC against the bench's counts at their setup cycles
task automatic slp_read_counts(output logic [31:0] res, output logic [31:0] cordic,
                               input string where);
  bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * PM_COUNT_RES), res);
  check(jsb_en_read_seen[PM_COUNT_RES] && res == 32'(jsb_en_read[PM_COUNT_RES]), $sformatf(
        "%s: PM_COUNT[12] %0d, bench counted %0d", where, res, jsb_en_read[PM_COUNT_RES]));
  bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * PM_COUNT_CORDIC), cordic);
  check(jsb_en_read_seen[PM_COUNT_CORDIC] && cordic == 32'(jsb_en_read[PM_COUNT_CORDIC]),
        $sformatf("%s: PM_COUNT[2] %0d, bench counted %0d", where, cordic,
                  jsb_en_read[PM_COUNT_CORDIC]));
endtask

// no trip, no cause and no loss since the sweep began
task automatic slp_check_health(input int trips_before, input string where);
  logic [31:0] causes;
  bus_read(status_addr(0, ST_PROT_FIRST + 0), causes);
  check(causes == 32'h0 && res_trips[0] == trips_before && sls_lost_events[0] == 0, $sformatf(
        "%s: causes %05h, %0d trips, %0d losses", where, causes, res_trips[0] - trips_before,
        sls_lost_events[0]));
endtask

// the setup cycle against the entry of its job, or against the last entry before it
function automatic string slp_entry_text();
  longint entry;
  entry = -1;
  foreach (slp_entries[i]) begin
    if (entry < 0 && slp_entries[i] >= slp_setup_job) entry = slp_entries[i];
  end
  if (entry < 0 && slp_setup_entry >= slp_setup_job) entry = slp_setup_entry;
  if (entry >= 0) begin
    return slp_setup >= entry ? $sformatf("E+%0d", slp_setup - entry)
        : $sformatf("E-%0d", entry - slp_setup);
  end
  if (slp_setup_entry < 0) return "no entry";
  return $sformatf("no entry of its job, last at E+%0d", slp_setup - slp_setup_entry);
endfunction

function automatic string slp_where(input string label, input string action);
  return $sformatf("%s: %s at J+%0d (%s, %s)", label, action, slp_setup - slp_setup_job,
                   slp_entry_text(), slp_setup_mode == SL_OBSERVER ? "observer" : "forced");
endfunction

// one park with its setup cycle at J + offset; the sensorless axis restarts after it
task automatic slp_park_point(input int offset, input int interval, input bit resolver,
                              input int dwell, input string label);
  longint reference;
  longint target;
  longint clear_at;
  logic [31:0] res_first;
  logic [31:0] cordic_first;
  logic [31:0] res_last;
  logic [31:0] cordic_last;
  logic [31:0] data;
  string where;
  int recorded;

  recorded = jsb_recorded[0];
  slp_reference(interval, reference);
  target = slp_target(reference, offset, interval);
  slp_clear();
  slp_on = 1'b1;
  slp_write_at(target, REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK);
  while (slp_parked == 0 && cycle - target < SLP_PARK_LIMIT) @(posedge clk);
  where = slp_where(label, "park");
  check(slp_setup == target && slp_setup - slp_setup_job == offset, $sformatf(
        "%s: setup cycle %0d, meant %0d (J+%0d)", where, slp_setup, target, offset));
  check(slp_parked > 0, $sformatf("%s: not PARKED %0d cycles after the setup cycle", where,
                                  cycle - slp_setup));
  if (slp_parked == 0) begin
    slp_misses++;
    bus_write(REG_GLB_CTRL, 32'h0);
    wait_cycles(100);
    slp_on = 1'b0;
    return;
  end
  slp_misses = 0;

  // counters from the second PARKED cycle, before and after the dwell
  slp_read_counts(res_first, cordic_first, where);
  wait_cycles(dwell);
  bus_read(sl_addr(0, SL_CFG_WORDS + SL_ST_STATE), data);
  check(data == 32'h0, $sformatf("%s: SL_STATE %08h in park", where, data));
  slp_read_counts(res_last, cordic_last, where);
  check(u_dut.res.obs_valid[0] !== 1'b1 && u_dut.res.obs_run[0] !== 1'b1 && gate[5:0] == 6'b0,
        $sformatf("%s: slot VALID %b, run %b, gates %06b in park", where, u_dut.res.obs_valid[0],
                  u_dut.res.obs_run[0], gate[5:0]));
  check(u_dut.cfg.glb_status[3:2] == SLP_STATE_PARKED, $sformatf("%s: park state %0d before the clear", where,
                                                    u_dut.cfg.glb_status[3:2]));
  clear_at = cycle;
  bus_write(REG_GLB_CTRL, 32'h0);
  slp_check_restart(clear_at, where);
  slp_on = 1'b0;

  // every PARKED cycle
  check(slp_evt_parked == 1 && slp_evt_parked_at == slp_parked_at, $sformatf(
        "%s: %0d evt_parked pulses, the last at %0d, PARKED from %0d", where, slp_evt_parked,
        slp_evt_parked_at, slp_parked_at));
  check(slp_slot_updates == 0, $sformatf("%s: %0d updates of observer slot 0 in PARKED", where,
                                        slp_slot_updates));
  check(slp_cordic_on == 0 && slp_dp_on == 0, $sformatf(
        "%s: en_cordic in %0d and en_dp in %0d of %0d PARKED cycles", where, slp_cordic_on,
        slp_dp_on, slp_parked));
  check(cordic_last == cordic_first, $sformatf("%s: PM_COUNT[2] moved by %0d in PARKED", where,
                                              cordic_last - cordic_first));
  if (resolver) begin
    check(slp_res_off == 0 && slp_res_invalid == 0, $sformatf(
          "%s: en_res low in %0d and resolver %0d not valid in %0d of %0d PARKED cycles", where,
          slp_res_off, SLP_RESOLVER, slp_res_invalid, slp_parked));
    check(res_last - res_first >= 32'(dwell), $sformatf(
          "%s: PM_COUNT[12] moved by %0d over a dwell of %0d cycles", where, res_last - res_first,
          dwell));
    slp_res_updates_total += slp_res_updates;
  end else begin
    check(slp_res_late == 0, $sformatf(
          "%s: en_res in %0d PARKED cycles after the first, the first of them PARKED+%0d", where,
          slp_res_late, slp_res_late_at - slp_parked_at));
    check(res_last == res_first, $sformatf("%s: PM_COUNT[12] moved by %0d in PARKED", where,
                                          res_last - res_first));
  end
  check(jsb_recorded[0] > recorded, $sformatf("%s: no record of axis 0 since the last point",
                                              where));
  note($sformatf(
       "%s: PARKED %0d cycles after the setup cycle, en_res in %0d of %0d PARKED cycles, PM_COUNT[12] +%0d [2] +%0d%s",
       where, slp_parked_at - slp_setup, slp_res_on, slp_parked, res_last - res_first,
       cordic_last - cordic_first, resolver ? $sformatf(", %0d resolver updates",
       slp_res_updates) : ""));
  slp_offsets.push_back(offset);
  slp_figures.push_back(slp_res_on);
  slp_cordic_figures.push_back(slp_cordic_on);
  slp_points++;
  if (slp_setup_mode == SL_OBSERVER) slp_observer_points++;
endtask

// one disable with its setup cycle at J + offset, then the enable again and the restart
task automatic slp_disable_point(input int offset, input int interval, input string label);
  longint reference;
  longint target;
  longint enable_at;
  logic [31:0] res_first;
  logic [31:0] res_last;
  logic [31:0] cordic;
  logic [31:0] data;
  int late_entries;
  string where;

  slp_reference(interval, reference);
  target = slp_target(reference, offset, interval);
  slp_clear();
  slp_on = 1'b1;
  slp_write_at(target, axis_addr(0, AX_CTRL), sl_ctrl(1'b0));
  while (slp_enable_fall < 0 && cycle - target < 20) @(posedge clk);
  where = slp_where(label, "disable");
  check(slp_setup == target && slp_setup - slp_setup_job == offset, $sformatf(
        "%s: setup cycle %0d, meant %0d (J+%0d)", where, slp_setup, target, offset));
  check(slp_enable_fall >= 0, $sformatf("%s: ENABLE still high %0d cycles after the setup cycle",
                                        where, cycle - slp_setup));

  // The slot clears at the first resolver-domain edge after it stops, the edge that ends cycle
  // A + 2 at the latest. A job in progress runs on for at most L cycles without an update, so
  // res_busy ends by A + L and en_res after A + L + 1.
  while (cycle < slp_enable_fall + SLP_JOB_CYCLES + 8) @(posedge clk);
  slp_read_counts(res_first, cordic, where);
  while (cycle < slp_enable_fall + SLP_DISABLE_WINDOW) @(posedge clk);
  bus_read(sl_addr(0, SL_CFG_WORDS + SL_ST_STATE), data);
  check(data == 32'h0, $sformatf("%s: SL_STATE %08h after the disable", where, data));
  bus_read(obs_addr(0, RES_STATUS_FIRST + RES_ST_FLAGS), data);
  check(data[1:0] == 2'b00 && data[4:3] == 2'b00 && data[31:16] == 16'h0, $sformatf(
        "%s: OBS_FLAGS %08h after the disable", where, data));
  slp_read_counts(res_last, cordic, where);
  check(res_last == res_first, $sformatf("%s: PM_COUNT[12] moved by %0d after the disable", where,
                                        res_last - res_first));
  check(slp_res_last < slp_enable_fall + SLP_JOB_CYCLES + 2, $sformatf(
        "%s: en_res in %0d cycles after the disable, the last at A+%0d", where, slp_res_after,
        slp_res_last - slp_enable_fall));
  check(u_dut.res.obs_valid[0] !== 1'b1 && u_dut.res.obs_run[0] !== 1'b1
        && slp_slot_fall < slp_enable_fall + 4 && gate[5:0] == 6'b0, $sformatf(
        "%s: slot VALID %b (fell at A+%0d), run %b, gates %06b after the disable", where,
        u_dut.res.obs_valid[0], slp_slot_fall - slp_enable_fall, u_dut.res.obs_run[0], gate[5:0]));

  // the entry of a job that the disable met is dropped, and so is the slot's work in hand
  check(slp_slot_updates == 0, $sformatf("%s: %0d updates of observer slot 0 after ENABLE fell",
                                         where, slp_slot_updates));
  late_entries = 0;
  foreach (slp_entries[i]) if (slp_entries[i] > slp_enable_fall) late_entries++;
  check(late_entries == 0, $sformatf("%s: %0d observer entries after ENABLE fell", where,
                                     late_entries));

  enable_at = cycle;
  bus_write(axis_addr(0, AX_CTRL), sl_ctrl(1'b1));
  slp_check_restart(enable_at, where);
  slp_on = 1'b0;
  note($sformatf("%s: ENABLE low %0d cycles after the setup cycle, en_res in %0d cycles after it%s",
                 where, slp_enable_fall - slp_setup, slp_res_after, slp_res_after > 0 ?
                 $sformatf(", the last at A+%0d", slp_res_last - slp_enable_fall) : ""));
  slp_offsets.push_back(offset);
  slp_figures.push_back(slp_res_after);
  slp_cordic_figures.push_back(0);
  slp_points++;
  if (slp_setup_mode == SL_OBSERVER) slp_observer_points++;
endtask

function automatic bit slp_observer_point(input int offset, input int step);
  if (step > 1) return offset % (SLP_OBSERVER_EVERY * step) == 0;
  return offset % SLP_OBSERVER_EVERY == 0
      || (offset < SLP_NEAR_JOB && offset % SLP_OBSERVER_NEAR == 0);
endfunction

// the whole interval, or the part of it that the plusargs give
function automatic void slp_sweep_settings(input int interval, output int first, output int step,
                                           output int points);
  if (!$value$plusargs("sweep_first=%d", first)) first = 0;
  if (!$value$plusargs("sweep_step=%d", step)) step = 1;
  if (step < 1) step = 1;
  points = (interval - first + step - 1) / step;
  void'($value$plusargs("sweep_points=%d", points));
endfunction

// the sensorless axis brought to the observer as for the park test
task automatic slp_bring_up(input bit score);
  axis_setup_t setups[NUM_AXES];
  real speeds[NUM_AXES];
  foreach (setups[i]) setups[i] = sls_setup(LAW_PI, 100.0e-6, 120.0e-6);
  foreach (speeds[i]) speeds[i] = SLS_SPEED;
  if (score) jsb_start();
  sls_bring_up(4'b0001, setups, speeds, 100.0e-6, 120.0e-6);
  set_reference(0, 0.0, 0.05);
  wait_cycles(20000);
endtask

task automatic slp_sweep(input slp_kind_e kind, input string label);
  int interval;
  int first;
  int step;
  int points;
  int trips;
  longint start;
  logic [31:0] data;
  string figure;
  interval = sl_interval(sls_setup(LAW_PI, 100.0e-6, 120.0e-6));
  slp_sweep_settings(interval, first, step, points);
  watchdog_limit = 1_000_000 + longint'(points) * 12_000 + longint'(points / SLP_OBSERVER_EVERY
      + SLP_NEAR_JOB / SLP_OBSERVER_NEAR + 2) * 80_000;
  if (kind == SLP_PARK_RESOLVER) begin
    res_model_on(SLP_RESOLVER, 2, 1, 0.0, 150);
    res_watch_on(SLP_RESOLVER);
    plant_set_speed(2, 20.0);
    res_resolvers_on(4'b1000, 2'b01, RES_PERIOD_FAST, RES_OSR_FAST);
    res_wait_valid(8'h40, 300000, label);
  end

  // The scoreboard's model gives a job that a disable meets the voltage reference that the
  // datapath drops, so the disable sweep is not scored.
  slp_bring_up(kind != SLP_DISABLE);
  bus_read(REG_GLB_STATUS, data);
  check(data[16] && data[6] && data[12], $sformatf(
        "%s: GLB_STATUS %08h with the sensorless axis running: EN_RES, EN_FILTER0 and EN_MOD0 expected",
        label, data));
  trips = res_trips[0];
  sls_watch_clear();
  if (kind == SLP_PARK_RESOLVER) begin
    res_measured[SLP_RESOLVER] = 0;
    res_worst[SLP_RESOLVER] = 0.0;
    res_square[SLP_RESOLVER] = 0.0;
    res_valid_drops[SLP_RESOLVER] = 0;
    res_measure[SLP_RESOLVER] = 1'b1;
  end
  slp_offsets.delete();
  slp_figures.delete();
  slp_cordic_figures.delete();
  slp_points = 0;
  slp_observer_points = 0;
  slp_handovers = 0;
  slp_misses = 0;
  slp_res_updates_total = 0;
  start = cycle;

  // the points
  for (int i = 0; i < points; i++) begin
    if (i > 0 && slp_observer_point(first + i * step, step)) slp_handover(label);
    if (kind == SLP_DISABLE) slp_disable_point(first + i * step, interval, label);
    else slp_park_point(first + i * step, interval, kind == SLP_PARK_RESOLVER, SLP_DWELL, label);
    slp_check_health(trips, label);
    if (slp_misses >= SLP_GIVE_UP) begin
      check(1'b0, $sformatf("%s: sweep left after %0d points without PARKED", label, slp_misses));
      break;
    end
  end
  slp_handover($sformatf("%s: after the sweep", label));
  figure = kind == SLP_DISABLE ? "en_res cycles after the disable" : "en_res cycles in PARKED";
  slp_summary(label, figure);
  note($sformatf(
       "%s: %0d of %0d points (%0d with the axis in the observer), %0d handovers, %0d cycles",
       label, slp_points, points, slp_observer_points, slp_handovers, cycle - start));
  check(slp_points == points, $sformatf("%s: %0d of %0d points done", label, slp_points, points));

  // a park over three resolver updates
  if (kind == SLP_PARK_RESOLVER) begin
    slp_park_point(first, interval, 1'b1, 3 * RES_PERIOD_FAST / 2, $sformatf("%s: long park",
                                                                             label));
    slp_handover($sformatf("%s: after the long park", label));
    res_measure[SLP_RESOLVER] = 1'b0;
    res_report(SLP_RESOLVER, RES_TRACK_TARGET, label);
    note($sformatf("%s: %0d resolver updates in PARKED", label, slp_res_updates_total));
    check(slp_res_updates_total >= 3, $sformatf("%s: %0d resolver updates in PARKED", label,
                                                 slp_res_updates_total));
    res_check_no_faults(8'h40, label);
    check(res_pin_errors == 0, $sformatf("%s: excitation pins", label));
  end
  slp_check_health(trips, $sformatf("%s: after the sweep", label));
  if (kind != SLP_DISABLE) begin
    jsb_report(4'b0001, label);
    check(jsb_scored[0] == jsb_recorded[0] && jsb_unmodelled[0] == 0, $sformatf(
          "%s: %0d of %0d records scored", label, jsb_scored[0], jsb_recorded[0]));
  end
endtask

task automatic test_sl_park_sweep();
  slp_sweep(SLP_PARK, "sl_park_sweep");
endtask

task automatic test_sl_park_sweep_resolver();
  slp_sweep(SLP_PARK_RESOLVER, "sl_park_sweep_resolver");
endtask

task automatic test_sl_park_disable();
  slp_sweep(SLP_DISABLE, "sl_park_disable");
endtask

`SID_TEST("sl_park_sweep", test_sl_park_sweep())
`SID_TEST("sl_park_sweep_resolver", test_sl_park_sweep_resolver())
`SID_TEST("sl_park_disable", test_sl_park_disable())
