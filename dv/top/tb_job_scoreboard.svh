// Job scoreboard on the interfaces of the top: the job interface at issue, the active and
// shadow sets two cycles later (the datapath reads the active set from cycle 2 of a job),
// the voltage reference and the record interface at done. Every job is run through the reference model in
// order, and every record is checked against it. The capture tests then match the
// captured records with the records kept here (sid_record_board_pkg).
// Everything is sampled on the falling edge, away from the edges at which the design and
// the testbench drive.

localparam int JSB_LSB_CURRENT = 2;
localparam int JSB_LSB_VOLTAGE = 2;
localparam int JSB_PRM_DELAY = 2;

typedef struct {
  longint cycle;
  sid_ref_pkg::sid_ref_job_t job;
  sid_prm_words_t prm;
  sid_prm_words_t shadow;
} jsb_job_t;

sid_ref_pkg::sid_ref_model jsb_model = new();
bit jsb_on = 1'b0;
bit jsb_verbose = $test$plusargs("jsb_verbose");
int unsigned jsb_epoch = 0;

// job in the datapath and its sets
jsb_job_t jsb_running;
bit jsb_running_valid = 1'b0;
int jsb_vref_seen;
logic [15:0] jsb_vref_alpha;
logic [15:0] jsb_vref_beta;
bit jsb_running_scored = 1'b0;
int jsb_prm_wait = -1;
bit jsb_running_set_changed = 1'b0;
bit jsb_running_host_reset = 1'b0;

// per axis: control jobs issued and records seen since the last core reset
int jsb_issued[NUM_AXES];
int jsb_recorded[NUM_AXES];
int jsb_scored[NUM_AXES];
int jsb_hold_jobs[NUM_AXES];
int jsb_restart_jobs[NUM_AXES];
int jsb_unmodelled[NUM_AXES];
int jsb_host_crossed[NUM_AXES];
int jsb_reset_restarts[NUM_AXES];
bit jsb_restart_due[NUM_AXES];
bit jsb_state_lost[NUM_AXES];
bit jsb_host_reset_q = 1'b0;
int jsb_prepare_jobs;
longint jsb_last_prepare;
int jsb_errors_seen;
longint jsb_last_issue[NUM_AXES];
logic [15:0] jsb_last_counter[NUM_AXES];
bit jsb_counter_seen[NUM_AXES];
real jsb_worst_current;
real jsb_worst_voltage;

// every record sent, for the match of capture ring reads
sid_record_board_pkg::sid_record_board jsb_board = new();

// scheduler and protection events
longint jsb_apply_cycles[NUM_AXES][$];
longint jsb_trip_cycles[NUM_AXES][$];
logic [NUM_AXES-1:0] jsb_tripped_q = '0;

// power manager enables, counted as the design's counters count them
longint jsb_en_count[PM_COUNT_WORDS];
longint jsb_en_read[PM_COUNT_WORDS];
bit jsb_en_read_seen[PM_COUNT_WORDS];
int jsb_cap_enabled_parked;

function automatic void jsb_clear();
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    jsb_issued[axis] = 0;
    jsb_recorded[axis] = 0;
    jsb_scored[axis] = 0;
    jsb_hold_jobs[axis] = 0;
    jsb_restart_jobs[axis] = 0;
    jsb_unmodelled[axis] = 0;
    jsb_host_crossed[axis] = 0;
    jsb_reset_restarts[axis] = 0;
    jsb_restart_due[axis] = 1'b0;
    jsb_state_lost[axis] = 1'b0;
    jsb_last_issue[axis] = -1;
    jsb_counter_seen[axis] = 1'b0;
    jsb_last_counter[axis] = '0;
  end
  jsb_prepare_jobs = 0;
  jsb_last_prepare = -1;
  jsb_errors_seen = 0;
  jsb_worst_current = 0.0;
  jsb_worst_voltage = 0.0;
endfunction

// start scoring with the model at reset state; every job from here on is scored
function automatic void jsb_start();
  jsb_clear();
  jsb_model.reset();
  jsb_running_valid = 1'b0;
  jsb_prm_wait = -1;
  jsb_board.clear();
  jsb_on = 1'b1;
endfunction

function automatic logic [15:0] jsb_q15_of_trig(input sid_trig_t value);
  longint rounded;
  rounded = (longint'(value) + 64'sd16384) >>> 15;
  if (rounded > 32767) rounded = 32767;
  if (rounded < -32768) rounded = -32768;
  return 16'(rounded);
endfunction

function automatic sid_ref_pkg::sid_ref_job_t jsb_job_now();
  sid_ref_pkg::sid_ref_job_t job;
  job.axis = int'(u_dut.job.axis);
  job.kind = u_dut.job.kind;
  job.law = u_dut.job.law;
  job.init = u_dut.job.init;
  job.hold = u_dut.job.hold;
  job.restart = u_dut.job.restart;
  job.coef_bank = u_dut.job.coef_bank;
  job.chunk = int'(u_dut.job.chunk);
  job.prep_active = u_dut.job.prep_active;
  for (int c = 0; c < CH_PER_AXIS; c++) job.sample[c] = u_dut.job.sample[c];
  job.sin_park = u_dut.job.sin_park;
  job.cos_park = u_dut.job.cos_park;
  job.sin_out = u_dut.job.sin_out;
  job.cos_out = u_dut.job.cos_out;
  job.omega = u_dut.job.omega;
  job.id_ref = u_dut.job.id_ref;
  job.iq_ref = u_dut.job.iq_ref;
  for (int k = 0; k < NUM_LEGS; k++) job.ontime[k] = int'(u_dut.sw.ontime[job.axis][k]);
  return job;
endfunction

// the first mismatches are printed; the model's state follows its own outputs after a
// mismatch, so later ones are counted only
function automatic void jsb_fail(input string message);
  jsb_errors_seen++;
  if (jsb_errors_seen <= 12) begin
    check(1'b0, message);
  end else begin
    errors++;
    checks++;
  end
endfunction

// one record against the model's outcome of its job
function automatic void jsb_score(input jsb_job_t entry, input logic [CAP_RECORD_W-1:0] data);
  sid_ref_pkg::sid_ref_result_t result;
  sid_ref_pkg::sid_ref_job_t job;
  int axis;
  logic [15:0] counter;
  real error_id;
  real error_iq;
  real error_vd;
  real error_vq;
  string where;
  job = entry.job;
  axis = int'(job.axis);
  counter = data[127:112];
  where = $sformatf("axis %0d job %0d (issued at cycle %0d)", axis, counter, entry.cycle);

  // structure: axis, law, counter one past the previous, Park angle as issued
  if (data[97:96] != 2'(axis)) jsb_fail($sformatf("%s: record axis %0d", where, data[97:96]));
  if (data[99:98] != 2'(job.law)) begin
    jsb_fail($sformatf("%s: record law %0d, job law %0d", where, data[99:98], job.law));
  end
  if (jsb_counter_seen[axis] && counter != jsb_last_counter[axis] + 16'd1) begin
    jsb_fail($sformatf("%s: loop counter %0d follows %0d", where, counter,
                       jsb_last_counter[axis]));
  end
  if (!jsb_counter_seen[axis] && counter != 16'(jsb_issued[axis])) begin
    jsb_fail($sformatf("%s: first loop counter %0d after %0d control jobs", where, counter,
                       jsb_issued[axis]));
  end
  jsb_counter_seen[axis] = 1'b1;
  jsb_last_counter[axis] = counter;
  if (data[79:64] != jsb_q15_of_trig(job.sin_park) || data[95:80] != jsb_q15_of_trig(job.cos_park))
  begin
    jsb_fail($sformatf("%s: record Park pair %04h %04h, job %08h %08h", where, data[79:64],
                       data[95:80], job.sin_park, job.cos_park));
  end
  if (data[104] != job.restart) begin
    jsb_fail($sformatf("%s: record restart %0b, job %0b", where, data[104], job.restart));
  end
  if (data[111:105] != 7'h0) jsb_fail($sformatf("%s: record bits 111:105 %02h", where,
                                                 data[111:105]));

  // A job that a host reset crosses reads the reset values of the active set for the rest of
  // its program, and no model says which words it read before them. Its values are not
  // scored, nor those of hold jobs after it, until a restart clears the state it left.
  if (jsb_running_set_changed) begin
    if (!jsb_running_host_reset) begin
      jsb_fail($sformatf("%s: active set changed during the job without a host reset", where));
    end
    jsb_host_crossed[axis]++;
    jsb_state_lost[axis] = 1'b1;
    return;
  end
  if (jsb_state_lost[axis]) begin
    jsb_host_crossed[axis]++;
    return;
  end

  // values against the model
  result = jsb_model.run(job, entry.prm, entry.shadow);
  if (!result.modelled) begin
    jsb_unmodelled[axis]++;
    return;
  end
  error_id = sid_ref_pkg::q15_error(result.id, sid_q15_t'(data[15:0]));
  error_iq = sid_ref_pkg::q15_error(result.iq, sid_q15_t'(data[31:16]));
  error_vd = sid_ref_pkg::q15_error(result.vd, sid_q15_t'(data[47:32]));
  error_vq = sid_ref_pkg::q15_error(result.vq, sid_q15_t'(data[63:48]));
  if (error_id > jsb_worst_current) jsb_worst_current = error_id;
  if (error_iq > jsb_worst_current) jsb_worst_current = error_iq;
  if (error_vd > jsb_worst_voltage) jsb_worst_voltage = error_vd;
  if (error_vq > jsb_worst_voltage) jsb_worst_voltage = error_vq;
  if (error_id > JSB_LSB_CURRENT || error_iq > JSB_LSB_CURRENT || error_vd > JSB_LSB_VOLTAGE
      || error_vq > JSB_LSB_VOLTAGE) begin
    jsb_fail($sformatf(
             "%s: id %0d iq %0d vd %0d vq %0d, model %.1f %.1f %.1f %.1f (init %0b hold %0b restart %0b)",
             where, $signed(data[15:0]), $signed(data[31:16]), $signed(data[47:32]),
             $signed(data[63:48]), result.id * 32768.0, result.iq * 32768.0,
             result.vd * 32768.0, result.vq * 32768.0, job.init, job.hold, job.restart));
  end
  if (result.vref_valid != (jsb_vref_seen == 1)) begin
    jsb_fail($sformatf("%s: %0d voltage references written, model expects %0d", where,
                       jsb_vref_seen, result.vref_valid));
  end else if (result.vref_valid) begin
    if (sid_ref_pkg::q15_error(result.v_alpha, sid_q15_t'(jsb_vref_alpha)) > JSB_LSB_VOLTAGE
        || sid_ref_pkg::q15_error(result.v_beta, sid_q15_t'(jsb_vref_beta)) > JSB_LSB_VOLTAGE)
    begin
      jsb_fail($sformatf("%s: v_alpha %0d v_beta %0d, model %.1f %.1f", where,
                         $signed(jsb_vref_alpha), $signed(jsb_vref_beta), result.v_alpha * 32768.0,
                         result.v_beta * 32768.0));
    end
  end
  if (data[102] != job.init || data[103] != job.hold) begin
    jsb_fail($sformatf("%s: record init %0b hold %0b, job %0b %0b", where, data[102], data[103],
                       job.init, job.hold));
  end
  if (sid_ref_pkg::abs_real($sqrt(result.norm_d * result.norm_d + result.norm_q * result.norm_q)
      - sid_ref_pkg::prm_q15(entry.prm[PRM_VLIMIT])) > 1.0e-3 && data[100] != result.limited) begin
    jsb_fail($sformatf("%s: limit flag %0b, model %0b", where, data[100], result.limited));
  end
  if (sid_ref_pkg::abs_real(result.vdc - sid_ref_pkg::prm_q15(entry.prm[PRM_VDC_MIN])) > 1.0e-4
      && data[101] != result.guarded) begin
    jsb_fail($sformatf("%s: guard flag %0b, model %0b", where, data[101], result.guarded));
  end
  jsb_scored[axis]++;
  if (jsb_verbose) begin
    $display("%t jsb %s: id %.4f iq %.4f vd %.4f vq %.4f", $realtime, where, result.id,
             result.iq, result.vd, result.vq);
  end
endfunction

always @(negedge clk) begin
  // counter reads are answered with the value of their setup cycle
  if (psel && !penable && !pwrite && paddr >= REG_PM_COUNT_BASE
      && paddr < REG_PM_COUNT_BASE + PADDR_W'(4 * PM_COUNT_WORDS)) begin
    int index;
    index = int'(paddr - REG_PM_COUNT_BASE) / 4;
    jsb_en_read[index] = jsb_en_count[index];
    jsb_en_read_seen[index] = 1'b1;
  end
  if (rst_n !== 1'b1) begin
    foreach (jsb_en_count[i]) jsb_en_count[i] = 0;
  end else begin
    jsb_en_count[PM_COUNT_TOTAL]++;
    if (u_dut.pm.en_dp === 1'b1) jsb_en_count[PM_COUNT_DP]++;
    if (u_dut.pm.en_cordic === 1'b1) jsb_en_count[PM_COUNT_CORDIC]++;
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      if (u_dut.pm.en_filter[axis] === 1'b1) jsb_en_count[PM_COUNT_FILTER0+axis]++;
      if (u_dut.pm.en_axis[axis] === 1'b1) jsb_en_count[PM_COUNT_MOD0+axis]++;
    end
    if (u_dut.pm.en_res === 1'b1) jsb_en_count[PM_COUNT_RES]++;
    if (u_dut.pm.en_cap === 1'b1) begin
      jsb_en_count[PM_COUNT_CAP]++;
      if (u_dut.pm.parked === 1'b1) jsb_cap_enabled_parked++;
    end
  end

  // protection and apply events
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (rst_n === 1'b1 && u_dut.cfg.apply[axis] === 1'b1) jsb_apply_cycles[axis].push_back(cycle);
    if (u_dut.trip.tripped[axis] === 1'b1 && !jsb_tripped_q[axis]) begin
      jsb_trip_cycles[axis].push_back(cycle);
    end
  end
  jsb_tripped_q = u_dut.trip.tripped;

  if (rst_n !== 1'b1) begin
    // a core reset drops the running job and restarts every count
    if (jsb_on && (jsb_running_valid || jsb_issued[0] + jsb_issued[1] + jsb_issued[2]
        + jsb_issued[3] > 0)) begin
      jsb_epoch++;
    end
    jsb_running_valid = 1'b0;
    jsb_prm_wait = -1;
    if (jsb_on) begin
      jsb_model.reset();
      for (int axis = 0; axis < NUM_AXES; axis++) begin
        jsb_issued[axis] = 0;
        jsb_counter_seen[axis] = 1'b0;
        jsb_restart_due[axis] = 1'b1;
        jsb_state_lost[axis] = 1'b0;
      end
    end
  end else if (jsb_on) begin
    // sets of the running job, two cycles after its issue
    if (jsb_prm_wait == 0) begin
      jsb_running.prm = u_dut.cfg.prm[jsb_running.job.axis];
      jsb_running.shadow = u_dut.cfg.prm_shadow[jsb_running.job.axis];
      if (jsb_running.job.kind == JOB_PREPARE) begin
        void'(jsb_model.run(jsb_running.job, jsb_running.prm, jsb_running.shadow));
        jsb_prepare_jobs++;
      end
    end
    if (jsb_prm_wait >= 0) jsb_prm_wait--;

    // active set of the running control job after the snapshot
    if (jsb_running_valid && jsb_running.job.kind == JOB_CONTROL) begin
      if (presetn !== 1'b1) jsb_running_host_reset = 1'b1;
      if (jsb_prm_wait < 0 && u_dut.cfg.prm[jsb_running.job.axis] !== jsb_running.prm) begin
        jsb_running_set_changed = 1'b1;
      end
    end

    // voltage reference of the running job
    if (jsb_running_valid && jsb_running.job.kind == JOB_CONTROL
        && u_dut.vref.valid[jsb_running.job.axis] === 1'b1) begin
      jsb_vref_seen++;
      jsb_vref_alpha = u_dut.vref.v_alpha[jsb_running.job.axis];
      jsb_vref_beta = u_dut.vref.v_beta[jsb_running.job.axis];
    end

    // record of the running job
    if (u_dut.rec.valid === 1'b1) begin
      int axis;
      axis = int'(u_dut.rec.data[97:96]);
      if (!jsb_running_valid || jsb_running.job.kind != JOB_CONTROL || jsb_prm_wait >= 0) begin
        jsb_fail($sformatf("record for axis %0d without a running control job", axis));
      end else begin
        jsb_recorded[axis]++;
        jsb_board.add(u_dut.rec.data, cycle, jsb_epoch);
        jsb_score(jsb_running, u_dut.rec.data);
        jsb_running_scored = 1'b1;
      end
    end
    if (u_dut.job.done === 1'b1 && jsb_running_valid) begin
      if (jsb_running.job.kind == JOB_CONTROL && !jsb_running_scored) begin
        jsb_fail($sformatf("control job of axis %0d issued at %0d done without a record",
                           jsb_running.job.axis, jsb_running.cycle));
      end
      jsb_running_valid = 1'b0;
    end

    // a new job, accepted while the datapath is idle
    if (u_dut.job.issue === 1'b1 && u_dut.job.busy !== 1'b1) begin
      if (jsb_running_valid) begin
        jsb_fail($sformatf("job issued at %0d while the job of cycle %0d runs", cycle,
                           jsb_running.cycle));
      end
      jsb_running.cycle = cycle;
      jsb_running.job = jsb_job_now();
      jsb_running_valid = 1'b1;
      jsb_running_scored = 1'b0;
      jsb_running_set_changed = 1'b0;
      jsb_running_host_reset = 1'b0;
      jsb_vref_seen = 0;
      jsb_prm_wait = JSB_PRM_DELAY;
      if (jsb_running.job.kind == JOB_PREPARE) jsb_last_prepare = cycle;
      if (jsb_running.job.kind == JOB_CONTROL) begin
        int axis;
        axis = int'(jsb_running.job.axis);
        jsb_issued[axis]++;
        jsb_last_issue[axis] = cycle;
        if (jsb_running.job.hold) jsb_hold_jobs[axis]++;
        if (jsb_running.job.restart) jsb_restart_jobs[axis]++;

        if (jsb_restart_due[axis] && !jsb_running.job.hold) begin
          if (jsb_running.job.restart) jsb_reset_restarts[axis]++;
          else jsb_fail($sformatf("axis %0d: job issued at %0d after a reset has no restart", axis,
                                  cycle));
          jsb_restart_due[axis] = 1'b0;
        end
        if (jsb_running.job.restart) jsb_state_lost[axis] = 1'b0;
      end
    end

    // A host reset disables every axis, so the next job of each without hold is a restart. A
    // job picked in the reset cycle still issues in the cycle after it, so the rule starts a
    // cycle later.
    if (jsb_host_reset_q) begin
      for (int axis = 0; axis < NUM_AXES; axis++) jsb_restart_due[axis] = 1'b1;
    end
  end
  jsb_host_reset_q = presetn !== 1'b1;
end

// every issued control job of the masked axes has its record, and each was scored
task automatic jsb_report(input int axis_mask, input string label);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!axis_mask[axis]) continue;
    note($sformatf(
         "%s: axis %0d: %0d control jobs issued, %0d records, %0d scored against the model (%0d hold, %0d restart, %0d not modelled, %0d not scored across a host reset), %0d first jobs after a reset with restart",
         label, axis, jsb_issued[axis], jsb_recorded[axis], jsb_scored[axis],
         jsb_hold_jobs[axis], jsb_restart_jobs[axis], jsb_unmodelled[axis],
         jsb_host_crossed[axis], jsb_reset_restarts[axis]));
    check(jsb_recorded[axis] > 0, $sformatf("%s: axis %0d sent no record", label, axis));
  end
  note($sformatf("%s: %0d preparation jobs; worst model distance %.2f LSB current, %.2f LSB voltage; %0d scoreboard errors",
                 label, jsb_prepare_jobs, jsb_worst_current, jsb_worst_voltage, jsb_errors_seen));
endtask

// after resets: no record of the axis left unmodelled, only the jobs that host resets crossed
// (and the hold jobs after them) unscored, and a restart as the first job after each reset
function automatic void jsb_check_resets(input int axis, input int resets, input int crossed_least,
                                         input int crossed_most, input string label);
  check(jsb_unmodelled[axis] == 0, $sformatf("%s: axis %0d: %0d jobs not modelled", label, axis,
                                             jsb_unmodelled[axis]));
  check(jsb_host_crossed[axis] >= crossed_least && jsb_host_crossed[axis] <= crossed_most,
        $sformatf("%s: axis %0d: %0d jobs not scored across a host reset, %0d to %0d expected",
                  label, axis, jsb_host_crossed[axis], crossed_least, crossed_most));
  check(jsb_reset_restarts[axis] == resets, $sformatf(
        "%s: axis %0d: %0d first jobs after a reset checked as a restart, %0d resets", label, axis,
        jsb_reset_restarts[axis], resets));
endfunction

// gate pulse widths of every axis against the shortest pulse in force; a pulse that an
// override ends (trip, disable, park) is cut by protection and is not counted
bit pw_on[NUM_AXES];
int pw_min_pulse[NUM_AXES];
int pw_checked[NUM_AXES];
int pw_short[NUM_AXES];
int pw_narrowest[NUM_AXES];
longint pw_rise[NUM_GATES];
logic [NUM_GATES-1:0] pw_gate_q = '0;
logic [NUM_AXES-1:0] pw_override_q = '0;
logic [NUM_AXES-1:0] pw_override_qq = '0;

task automatic pw_start(input int axis, input int min_pulse);
  pw_min_pulse[axis] = min_pulse;
  pw_checked[axis] = 0;
  pw_short[axis] = 0;
  pw_narrowest[axis] = 32'h7fff_ffff;
  pw_on[axis] = 1'b1;
endtask

always @(negedge clk) begin
  for (int g = 0; g < NUM_GATES; g++) begin
    int axis;
    axis = g / GATES_PER_AXIS;
    if (gate[g] === 1'b1 && pw_gate_q[g] !== 1'b1) pw_rise[g] = cycle;
    if (gate[g] !== 1'b1 && pw_gate_q[g] === 1'b1 && pw_on[axis] && pw_rise[g] >= 0) begin
      int width;
      width = int'(cycle - pw_rise[g]);
      if (u_dut.trip.override[axis] !== 1'b1 && !pw_override_q[axis] && !pw_override_qq[axis])
      begin
        pw_checked[axis]++;
        if (width < pw_narrowest[axis]) pw_narrowest[axis] = width;
        if (width < pw_min_pulse[axis]) begin
          pw_short[axis]++;
          if (pw_short[axis] <= 5) begin
            note($sformatf("axis %0d gate %0d: pulse of %0d cycles ending at cycle %0d, minimum %0d",
                           axis, g % GATES_PER_AXIS, width, cycle, pw_min_pulse[axis]));
          end
        end
      end
    end
  end
  pw_gate_q = gate;
  pw_override_qq = pw_override_q;
  pw_override_q = u_dut.trip.override;
end

task automatic pw_stop(input int axis, input string label);
  pw_on[axis] = 1'b0;
  note($sformatf("%s: axis %0d: %0d gate pulses checked, narrowest %0d cycles, minimum %0d",
                 label, axis, pw_checked[axis], pw_narrowest[axis], pw_min_pulse[axis]));
  check(pw_short[axis] == 0, $sformatf("%s: axis %0d: %0d gate pulses shorter than %0d cycles",
                                       label, axis, pw_short[axis], pw_min_pulse[axis]));
endtask

initial begin
  jsb_clear();
  foreach (jsb_en_count[i]) begin
    jsb_en_count[i] = 0;
    jsb_en_read[i] = 0;
    jsb_en_read_seen[i] = 1'b0;
  end
  jsb_cap_enabled_parked = 0;
  for (int g = 0; g < NUM_GATES; g++) pw_rise[g] = -1;
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    pw_on[axis] = 1'b0;
    pw_min_pulse[axis] = 0;
  end
end

// pin to safe gates: the synchronizer's two cycles, the latch and the gate register, so a
// pin that settles in cycle c leaves every gate of the axis safe from cycle c + 4
localparam int TRIP_PIN_CYCLES = 4;
localparam int TRIP_BOUND = 10;

// safe-state watch per axis: high sides off from a cycle on, and low sides off too under
// the all-off state
bit ts_on[NUM_AXES];
longint ts_from[NUM_AXES];
bit ts_short[NUM_AXES];
int ts_bad[NUM_AXES];
longint ts_first_bad[NUM_AXES];
longint ts_safe_at[NUM_AXES];

// datapath enable of recent cycles, to tell whether a trip met a gated datapath
logic en_dp_history[longint];

always @(negedge clk) begin
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    logic [5:0] pins;
    bit safe;
    pins = gate[GATES_PER_AXIS*axis+:GATES_PER_AXIS];
    safe = !(pins[0] || pins[2] || pins[4]) && (ts_short[axis] || pins == 6'b0);
    if (ts_on[axis] && safe && ts_safe_at[axis] < 0) ts_safe_at[axis] = cycle;
    if (ts_on[axis] && !safe) ts_safe_at[axis] = -1;
    if (ts_on[axis] && cycle >= ts_from[axis] && !safe) begin
      if (ts_bad[axis] == 0) ts_first_bad[axis] = cycle;
      ts_bad[axis]++;
    end
  end
  en_dp_history[cycle] = u_dut.pm.en_dp;
  if (en_dp_history.exists(cycle - 4096)) en_dp_history.delete(cycle - 4096);
end

initial begin
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    ts_on[axis] = 1'b0;
    ts_short[axis] = 1'b0;
  end
end

task automatic ts_start(input int axis, input longint from, input bit short_state);
  ts_from[axis] = from;
  ts_short[axis] = short_state;
  ts_bad[axis] = 0;
  ts_first_bad[axis] = -1;
  ts_safe_at[axis] = -1;
  ts_on[axis] = 1'b1;
endtask

task automatic ts_stop(input int axis, input longint pin_cycle, input string label);
  ts_on[axis] = 1'b0;
  note($sformatf("%s: axis %0d gates safe %0d cycles after the pin (bound %0d, requirement %0d)",
                 label, axis, ts_safe_at[axis] - pin_cycle, TRIP_PIN_CYCLES, TRIP_BOUND));
  check(ts_bad[axis] == 0, $sformatf(
        "%s: axis %0d gates left the safe state in %0d cycles, first at cycle %0d (pin at %0d)",
        label, axis, ts_bad[axis], ts_first_bad[axis], pin_cycle));
  check(ts_safe_at[axis] >= 0 && ts_safe_at[axis] - pin_cycle <= TRIP_PIN_CYCLES, $sformatf(
        "%s: axis %0d safe state reached %0d cycles after the pin", label, axis,
        ts_safe_at[axis] - pin_cycle));
endtask

// driver fault on one leg, set in the middle of a cycle; returns that cycle
task automatic fault_pin(input int axis, input int leg, input logic level,
                         output longint pin_cycle);
  @(negedge clk);
  u_driver.set_fault(3 * axis + leg, level);
  pin_cycle = cycle;
endtask

// control jobs of an axis with their records, counted by the scoreboard
task automatic jsb_wait_records(input int axis, input int records, input int limit = 200000);
  int start;
  int waited;
  start  = jsb_recorded[axis];
  waited = 0;
  while (jsb_recorded[axis] < start + records) begin
    wait_cycles(20);
    waited += 20;
    if (waited > limit) begin
      check(1'b0, $sformatf("axis %0d: %0d records not seen in %0d cycles", axis, records,
                            limit));
      break;
    end
  end
endtask

// next control job issue of an axis after the present cycle
task automatic wait_issue(input int axis, output longint at);
  longint previous;
  previous = jsb_last_issue[axis];
  while (jsb_last_issue[axis] == previous) @(negedge clk);
  at = jsb_last_issue[axis];
endtask

task automatic rearm_axes(input int axis_mask);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) bus_write(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_REARM);
  end
endtask

// the set that the next control job of an axis reads, against an expected set
function automatic void check_job_set(input int axis, input sid_prm_words_t expected,
                                      input string label);
  check(jsb_running.prm == expected, $sformatf("%s: axis %0d job reads a set with KP_D %08h, committed %08h",
                                              label, axis, jsb_running.prm[PRM_KP_D],
                                              expected[PRM_KP_D]));
endfunction

task automatic corner_bring_up(input int axis_mask, input axis_setup_t setups[NUM_AXES]);
  jsb_start();
  bring_up(axis_mask, setups, 1'b0);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) u_driver.dead_high[axis] = setups[axis].dt_high;
    if (axis_mask[axis]) u_driver.dead_low[axis] = setups[axis].dt_low;
  end
endtask
