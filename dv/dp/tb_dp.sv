module tb_dp;
  import sid_pkg::*;
  import sid_ref_pkg::*;
  import sid_obs_ref_pkg::*;
  import tb_dp_pkg::*;

  // job timing, cycles after issue
  localparam int PI_LAST = 92;
  localparam int PI_VREF = 84;
  localparam int DEADBEAT_LAST = 118;
  localparam int DEADBEAT_VREF = 108;
  localparam int HYST_LAST = 91;
  localparam int HYST_VREF = 90;
  localparam int PREP_LAST = 16;
  localparam int PRM_FIRST_READ = 2;

  // Budgets of the deadbeat program, cycles after issue. Four deadbeat axes at 200 kHz give a job
  // every 500 cycles, so a 25% enable allows 125 cycles per job, three of them the drain after
  // done. The 160-cycle latency leaves the program 113 cycles to the reference beside the 47 that
  // the top-level latency test measures from the filter output to the issue and from the reference
  // to the compares.
  localparam int DEADBEAT_VREF_BUDGET = 113;
  localparam int DEADBEAT_BUSY_BUDGET = 122;
  localparam int PREP_BUSY_BUDGET = 16;
  localparam int JOB_CYCLES_MAX = 4 * PI_LAST;

  // derived coefficients follow coef_active within this many cycles
  localparam int COEF_SWITCH_CYCLES = 2;

  localparam real TOLERANCE_LSB = 2.0;
  localparam real COUNT_TOLERANCE = 1.0;
  localparam longint WATCHDOG_CYCLES = 20_000_000;
  localparam int MAX_REPORTS = 60;

  logic clk;
  logic rst_n;

  sid_cfg_if cfg_bus ();
  sid_pm_if pm_bus ();
  sid_job_if job_bus ();
  sid_vref_if vref_bus ();
  sid_switch_if switch_bus ();
  sid_record_if record_bus ();
  sid_obs_if obs_bus ();

  sid_dp dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cfg   (cfg_bus),
      .pm    (pm_bus),
      .job   (job_bus),
      .vref  (vref_bus),
      .sw    (switch_bus),
      .rec   (record_bus),
      .obs   (obs_bus)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // test state
  sid_ref_model model;
  string test_name;
  longint cycle;
  int errors;
  int reports;
  int accuracy_reports;
  int timing_reports;
  string job_context;
  string job_dump;
  logic request;
  logic request_last;
  logic reset_last;
  logic busy_last;
  sid_q15_t vref_alpha_last[NUM_AXES];
  sid_q15_t vref_beta_last[NUM_AXES];
  sid_hyst_ref_t iref_alpha_last[NUM_AXES];
  sid_hyst_ref_t iref_beta_last[NUM_AXES];
  sid_law_e vref_law_last[NUM_AXES];
  int stray_issues;
  real stray_rate;

  // cycles of the next job, counted from its issue, in which the job's axis is disabled
  int disable_from;
  int disable_length;

  // deadbeat jobs inside the circle since U was last set afresh (restart, limit, hysteresis, reset)
  int unlimited_run[NUM_AXES];
  bit stray_at_done;

  axis_setup_t setup[NUM_AXES];
  obs_fields_t obs_fields;
  sid_word_t status_seen[NUM_AXES][ST_DP_WORDS];

  // shadow sets and coefficient banks as driven by the testbench
  sid_prm_words_t shadow_set[NUM_AXES];
  logic [NUM_AXES-1:0] coef_active;
  int coef_switch_age[NUM_AXES];
  sid_coef_words_t coef_seen[NUM_AXES];

  // accuracy figures per law and field
  localparam int FIELDS = 6;
  string field_name[FIELDS] = '{"id", "iq", "vd", "vq", "v_alpha", "v_beta"};
  real max_error[FIELDS];
  real test_max_error[FIELDS];
  int test_over_count[FIELDS];
  int over_count[FIELDS];
  real law_max_error[4][FIELDS];
  int law_jobs[4];
  int law_limited[4];
  int law_unlimited[4];
  int law_restart[4];
  int vref_cycles[4][JOB_CYCLES_MAX+2];
  int done_cycles[4][JOB_CYCLES_MAX+2];
  int prep_done_cycles[JOB_CYCLES_MAX+2];
  int guarded_jobs;
  int init_jobs;
  int hold_jobs;
  int prepare_jobs;
  int unmodelled_jobs;
  int flag_skips;

  // figures of the random runs, copied at their end
  real random_max_error[FIELDS];
  bit coupled_job;
  int coupled_jobs;
  int coupled_limited;
  real coupled_max_error[FIELDS];
  bit hyst_tally;
  real hyst_max_error[FIELDS];
  real hyst_count_max_error;
  int hyst_count_checks;
  int random_over_count[FIELDS];
  int random_limited;
  int random_unlimited;

  // reporting

  function automatic void fail(string text);
    errors++;
    if (reports < MAX_REPORTS) $display("ERROR: cycle %0d: %s", cycle, text);
    else if (reports == MAX_REPORTS) $display("further errors not shown");
    reports++;
  endfunction

  function automatic void timing_fail(string text);
    errors++;
    if (timing_reports < MAX_REPORTS) $display("ERROR: cycle %0d: job timing: %s", cycle, text);
    timing_reports++;
  endfunction

  function automatic void check_q15(int law, int field, real expected, sid_q15_t seen,
                                    string where);
    real error;
    error = q15_error(expected, seen);
    if (error > max_error[field]) max_error[field] = error;
    if (error > test_max_error[field]) test_max_error[field] = error;
    if (error > law_max_error[law][field]) law_max_error[law][field] = error;
    if (coupled_job && error > coupled_max_error[field]) coupled_max_error[field] = error;
    if (hyst_tally && error > hyst_max_error[field]) hyst_max_error[field] = error;
    if (error > TOLERANCE_LSB) begin
      over_count[field]++;
      test_over_count[field]++;
      errors++;
      if (accuracy_reports < MAX_REPORTS)
        $display(
            "ERROR: cycle %0d: %s %s: expected %.3f LSB, seen %0d (error %.2f LSB); %s",
            cycle,
            where,
            field_name[field],
            expected * Q15_SCALE,
            seen,
            error,
            job_context
        );
      if (accuracy_reports < 3) $display("  job: %s", job_dump);
      accuracy_reports++;
    end
  endfunction

  // random helpers

  function automatic real uniform(real low, real high);
    return tb_dp_stimulus::uniform(low, high);
  endfunction

  function automatic real log_uniform(real low, real high);
    return tb_dp_stimulus::log_uniform(low, high);
  endfunction

  function automatic bit chance(real probability);
    return tb_dp_stimulus::chance(probability);
  endfunction

  function automatic sid_word_t random_word();
    return tb_dp_stimulus::random_word();
  endfunction

  function automatic sid_word_t coef_noisy(real value);
    return tb_dp_stimulus::coef_noisy(value);
  endfunction

  function automatic sid_word_t q15_noisy(real value);
    return tb_dp_stimulus::q15_noisy(value);
  endfunction

  function automatic string law_name(int law);
    case (law)
      LAW_PI: return "PI";
      LAW_DEADBEAT: return "deadbeat";
      LAW_HYST_VAR: return "hysteresis (variable)";
      default: return "hysteresis (limited)";
    endcase
  endfunction

  // clock and power manager model

  // Inputs of cycle c are driven at the falling edge inside c and outputs of c are read there.
  task automatic tick();
    @(negedge clk);
  endtask

  // reset and pick request as the design saw them at the last rising edge
  always @(posedge clk) begin
    reset_last   = rst_n;
    request_last = request;
  end

  // checks of every cycle, in one place so that the simulation build stays small
  bit monitor_on;

  always @(negedge clk) begin
    if (monitor_on) monitor_cycle();
  end

  function automatic void monitor_cycle();
    cycle++;
    pm_bus.isolate_dp = !reset_last || !(request_last || busy_last);
    busy_last = job_bus.busy;
    obs_monitor();
    for (int a = 0; a < NUM_AXES; a++) begin
      if (reset_last && vref_bus.valid[a] !== 1'b1 &&
          (vref_bus.v_alpha[a] !== vref_alpha_last[a] || vref_bus.v_beta[a] !== vref_beta_last[a] ||
           vref_bus.i_alpha_ref[a] !== iref_alpha_last[a] ||
           vref_bus.i_beta_ref[a] !== iref_beta_last[a] || vref_bus.law[a] !== vref_law_last[a]))
        fail($sformatf("voltage or current reference of axis %0d changed without valid", a));
      vref_alpha_last[a] = vref_bus.v_alpha[a];
      vref_beta_last[a]  = vref_bus.v_beta[a];
      iref_alpha_last[a] = vref_bus.i_alpha_ref[a];
      iref_beta_last[a]  = vref_bus.i_beta_ref[a];
      vref_law_last[a]   = vref_bus.law[a];
    end
    check_coef_stable();
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED tb_dp");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  endfunction

  // the readback moves only after coef_active moves or at reset
  function automatic void check_coef_stable();
    for (int a = 0; a < NUM_AXES; a++) begin
      if (coef_switch_age[a] < COEF_SWITCH_CYCLES) begin
        coef_switch_age[a]++;
      end else if (reset_last && cfg_bus.dp_coef[a] !== coef_seen[a]) begin
        fail($sformatf("derived coefficients of axis %0d changed without a bank switch", a));
      end
      coef_seen[a] = cfg_bus.dp_coef[a];
    end
  endfunction

  // the job's axis follows the disable window, the other axes toggle at random in it
  function automatic void drive_enables(int unsigned axis, int r);
    if (disable_from < 0) begin
      cfg_bus.axis_enable = '1;
    end else begin
      cfg_bus.axis_enable = NUM_AXES'($urandom);
      cfg_bus.axis_enable[axis] = r < disable_from || r >= disable_from + disable_length;
    end
  endfunction

  task automatic switch_bank(int unsigned axis);
    coef_active[axis] = !coef_active[axis];
    cfg_bus.coef_active = coef_active;
    coef_switch_age[axis] = 0;
  endtask

  // job fields hold random values outside the issue cycle
  task automatic scramble_job();
    job_bus.issue = 1'b0;
    job_bus.kind = sid_job_kind_e'($urandom_range(1));
    job_bus.axis = AXIS_W'($urandom);
    job_bus.law = sid_law_e'($urandom_range(3));
    job_bus.init = 1'($urandom);
    job_bus.hold = 1'($urandom);
    job_bus.restart = 1'($urandom);
    job_bus.coef_bank = 1'($urandom);
    job_bus.chunk = PREP_CHUNK_W'($urandom);
    job_bus.prep_active = 1'($urandom);
    for (int c = 0; c < CH_PER_AXIS; c++) job_bus.sample[c] = SAMPLE_W'($urandom);
    job_bus.sin_park = sid_trig_t'($urandom);
    job_bus.cos_park = sid_trig_t'($urandom);
    job_bus.sin_out = sid_trig_t'($urandom);
    job_bus.cos_out = sid_trig_t'($urandom);
    job_bus.omega = sid_omega_t'($urandom);
    job_bus.id_ref = sid_q15_t'($urandom);
    job_bus.iq_ref = sid_q15_t'($urandom);
    job_bus.observe = 1'($urandom);
    job_bus.reseed = 1'($urandom);
    job_bus.omega_obs = sid_omega_t'($urandom);
    job_bus.age = OBS_AGE_W'($urandom);
    for (int k = 0; k < NUM_LEGS; k++) job_bus.ontime_obs[k] = sid_period_t'($urandom);
  endtask

  task automatic drive_job(sid_ref_job_t job);
    job_bus.issue = 1'b1;
    job_bus.kind = job.kind;
    job_bus.axis = AXIS_W'(job.axis);
    job_bus.law = job.law;
    job_bus.init = job.init;
    job_bus.hold = job.hold;
    job_bus.restart = job.restart;
    job_bus.coef_bank = job.coef_bank;
    job_bus.chunk = PREP_CHUNK_W'(job.chunk);
    job_bus.prep_active = job.prep_active;
    job_bus.sample = job.sample;
    job_bus.sin_park = job.sin_park;
    job_bus.cos_park = job.cos_park;
    job_bus.sin_out = job.sin_out;
    job_bus.cos_out = job.cos_out;
    job_bus.omega = job.omega;
    job_bus.id_ref = job.id_ref;
    job_bus.iq_ref = job.iq_ref;
    job_bus.observe = obs_fields.observe;
    job_bus.reseed = obs_fields.reseed;
    job_bus.omega_obs = obs_fields.omega_obs;
    job_bus.age = obs_fields.age;
    job_bus.ontime_obs = obs_fields.ontime_obs;
  endtask

  // active words of the other axes hold random values during a job
  task automatic scramble_prm(int unsigned keep_axis);
    for (int a = 0; a < NUM_AXES; a++) begin
      if (a != keep_axis) begin
        for (int w = 0; w < PRM_WORDS; w++) cfg_bus.prm[a][w] = random_word();
      end
    end
  endtask

  // on-times of the axes whose job is not running
  task automatic scramble_ontime(int unsigned keep_axis);
    for (int a = 0; a < NUM_AXES; a++) begin
      if (a != keep_axis) begin
        for (int k = 0; k < NUM_LEGS; k++) switch_bus.ontime[a][k] = sid_period_t'($urandom);
      end
    end
  endtask

  // idle cycle checks
  task automatic check_idle();
    if (job_bus.busy !== 1'b0) fail("busy while idle");
    if (job_bus.done !== 1'b0) fail("done while idle");
    if (vref_bus.valid !== '0) fail("vref.valid while idle");
    if (record_bus.valid !== 1'b0) fail("rec.valid while idle");
    check_status_stable(NUM_AXES);
  endtask

  task automatic check_status_stable(int unsigned skip_axis);
    for (int a = 0; a < NUM_AXES; a++) begin
      if (a != skip_axis) begin
        for (int w = 0; w < ST_DP_WORDS; w++) begin
          if (cfg_bus.dp_status[a][w] !== status_seen[a][w])
            fail($sformatf(
                 "STATUS word %0d of axis %0d changed outside its update: %h, was %h",
                 ST_DP_FIRST + w,
                 a,
                 cfg_bus.dp_status[a][w],
                 status_seen[a][w]
                 ));
        end
      end
    end
  endtask

  task automatic idle_cycles(int count);
    repeat (count) begin
      tick();
      check_idle();
      scramble_job();
      scramble_ontime(NUM_AXES);
    end
  endtask

  // flags of STATUS word 54, bits [6:0] with the law
  function automatic logic [6:0] flags_of(sid_ref_job_t job, sid_ref_result_t result);
    return {job.restart, job.law, job.hold, job.init, result.guarded, result.limited};
  endfunction

  // the limit and guard decisions are left unchecked within a hair of their thresholds
  function automatic logic [6:0] flag_care(sid_ref_result_t result, sid_prm_words_t prm);
    logic [6:0] care;
    real magnitude;
    real radius;
    care = '1;
    radius = prm_q15(prm[PRM_VLIMIT]);
    magnitude = $sqrt(result.norm_d * result.norm_d + result.norm_q * result.norm_q);
    if (abs_real(magnitude - radius) < 1.0e-5 * radius) care[0] = 1'b0;
    if (abs_real(result.vdc - prm_q15(prm[PRM_VDC_MIN])) < pow2(-18)) care[1] = 1'b0;
    return care;
  endfunction

  // expected cycles of a program: vref.valid and done, zero where the spec gives no figure
  function automatic void program_timing(sid_ref_job_t job, output int vref_at, output int last);
    vref_at = 0;
    last = 0;
    if (job.kind == JOB_PREPARE) begin
      last = PREP_LAST;
    end else begin
      case (job.law)
        LAW_PI: begin
          vref_at = PI_VREF;
          last = PI_LAST;
        end
        LAW_DEADBEAT: begin
          vref_at = DEADBEAT_VREF;
          last = DEADBEAT_LAST;
        end
        default: begin
          vref_at = HYST_VREF;
          last = HYST_LAST;
        end
      endcase
    end
  endfunction

  // a deadbeat job needs its bank prepared from the active set
  function automatic void check_bank(sid_ref_job_t job, sid_prm_words_t prm);
    sid_prm_words_t source;
    if (job.kind != JOB_CONTROL || job.law == LAW_PI) return;
    if (!model.bank_valid[job.axis][job.coef_bank]) begin
      $fatal(1, "testbench: %s job on axis %0d with bank %0d not prepared", law_name(job.law),
             job.axis, job.coef_bank);
    end
    source = model.bank_set[job.axis][job.coef_bank];
    for (int w = PRM_R; w <= PRM_TS; w++) begin
      if (source[w] !== prm[w])
        $fatal(1, "testbench: bank %0d of axis %0d was prepared from another set", job.coef_bank,
               job.axis);
    end
    if (source[PRM_PERIOD][PERIOD_W-1:0] !== prm[PRM_PERIOD][PERIOD_W-1:0] ||
        source[PRM_MODE][3:2] !== prm[PRM_MODE][3:2])
      $fatal(1, "testbench: bank %0d of axis %0d was prepared for another interval",
             job.coef_bank, job.axis);
  endfunction

  // Jobs, resets and coefficient checks run through one call each: the simulator that measures
  // coverage inlines every call of a task with timing, and a copy per test makes its build slow.
  typedef enum int {
    SERVE_JOB,
    SERVE_RESET,
    SERVE_COEFFICIENTS
  } serve_e;

  serve_e server_command;
  sid_ref_job_t server_job;
  sid_prm_words_t server_prm;
  int server_lead;
  sid_ref_result_t server_result;
  bit server_request;
  bit server_done;

  initial begin
    server_request = 1'b0;
    server_done = 1'b0;
    forever begin
      wait (server_request);
      server_request = 1'b0;
      case (server_command)
        SERVE_JOB: run_job_body(server_job, server_prm, server_lead, server_result);
        SERVE_RESET: apply_reset_body(server_lead);
        default: check_coefficients_body(server_job.axis);
      endcase
      server_done = 1'b1;
    end
  end

  task automatic serve(serve_e command);
    server_command = command;
    server_done = 1'b0;
    server_request = 1'b1;
    wait (server_done);
  endtask

  task automatic run_job(sid_ref_job_t job, sid_prm_words_t prm, int lead,
                         output sid_ref_result_t result);
    server_job = job;
    server_prm = prm;
    server_lead = lead;
    serve(SERVE_JOB);
    result = server_result;
  endtask

  task automatic apply_reset(int length);
    server_lead = length;
    serve(SERVE_RESET);
  endtask

  task automatic check_coefficients(int unsigned axis);
    server_job.axis = axis;
    serve(SERVE_COEFFICIENTS);
  endtask

  // one job from issue to the cycle after done, every cycle checked
  task automatic run_job_body(sid_ref_job_t job, sid_prm_words_t prm, int lead,
                              output sid_ref_result_t result);
    int done_at;
    int vref_at;
    int record_at;
    int status_at;
    int expect_vref;
    int expect_last;
    int law;
    bit control;
    bit modelled;
    bit voltage_out;
    logic [6:0] care;
    logic [6:0] flags;
    logic [CAP_RECORD_W-1:0] record;
    sid_word_t word;
    sid_word_t sent;

    // pick cycles ahead of the issue
    request = 1'b1;
    for (int r = 0; r < lead; r++) begin
      tick();
      check_idle();
      scramble_job();
      scramble_ontime(NUM_AXES);
    end

    // issue cycle: the active words of the job's axis are stale until cycle 2
    check_bank(job, prm);
    result = model.run(job, prm, shadow_set[job.axis]);
    control = job.kind == JOB_CONTROL;
    law = control ? int'(job.law) : 0;
    modelled = control && result.modelled;
    voltage_out = modelled && (job.law == LAW_PI || job.law == LAW_DEADBEAT);
    program_timing(job, expect_vref, expect_last);
    if (control && disable_from >= 0 && disable_from < expect_vref) result.vref_valid = 1'b0;
    obs_issue(job, prm, result, expect_last);

    care = flag_care(result, prm);
    flags = flags_of(job, result);
    if (job.kind == JOB_CONTROL) begin
      if (job.restart || result.limited || job.law != LAW_DEADBEAT) unlimited_run[job.axis] = 0;
      else if (!job.hold) unlimited_run[job.axis]++;
    end
    job_context = $sformatf(
        "%s job, axis %0d init %0d hold %0d restart %0d, %0d unlimited deadbeat jobs in a row: V %.6f, unlimited |v| %.6f, |m| %.6f, limit %.6f, k %.6f, i1 %.6f %.6f",
        control ? law_name(law) : "preparation",
        job.axis,
        job.init,
        job.hold,
        job.restart,
        unlimited_run[job.axis],
        result.vdc_guarded,
        $sqrt(
            result.volt_d * result.volt_d + result.volt_q * result.volt_q
        ),
        $sqrt(
            result.norm_d * result.norm_d + result.norm_q * result.norm_q
        ),
        prm_q15(
            prm[PRM_VLIMIT]
        ),
        result.scale,
        result.next_id,
        result.next_iq
    );
    job_dump = $sformatf(
        "samples %0d %0d %0d %0d, sin/cos park %h %h, out %h %h, omega %h, refs %h %h, on-times %0d %0d %0d; U before %.9f %.9f, P before %.9f %.9f, share %.7f; words 17..24 %h %h %h %h %h %h %h %h",
        job.sample[0], job.sample[1], job.sample[2], job.sample[3], job.sin_park, job.cos_park,
        job.sin_out, job.cos_out, job.omega, job.id_ref, job.iq_ref, job.ontime[0], job.ontime[1],
        job.ontime[2], result.applied_in_d, result.applied_in_q, result.before_in_d,
        result.before_in_q, result.share, prm[17], prm[18], prm[19],
        prm[20], prm[21], prm[22], prm[23], prm[24]);
    drive_job(job);
    drive_enables(job.axis, 0);
    if (job.kind == JOB_PREPARE && job.prep_active) cfg_bus.prm[job.axis] = prm;
    else for (int w = 0; w < PRM_WORDS; w++) cfg_bus.prm[job.axis][w] = random_word();
    scramble_prm(job.axis);
    cfg_bus.prm_shadow = shadow_set;
    scramble_ontime(job.axis);
    for (int k = 0; k < NUM_LEGS; k++) switch_bus.ontime[job.axis][k] = sid_period_t'(job.ontime[k]);

    done_at = 0;
    vref_at = 0;
    record_at = 0;
    status_at = 0;
    sent = '0;
    record = '0;
    for (int r = 1; done_at == 0 || r <= done_at + 1; r++) begin
      tick();
      request = chance(0.2);
      scramble_job();
      scramble_ontime(NUM_AXES);
      if (job_bus.busy === 1'b1 && (job_bus.done === 1'b1 ? stray_at_done : chance(
              stray_rate
          ))) begin
        job_bus.issue = 1'b1;
        stray_issues++;
      end
      if (r == PRM_FIRST_READ) cfg_bus.prm[job.axis] = prm;
      drive_enables(job.axis, r);
      if (r > JOB_CYCLES_MAX) begin
        fail("job without done");
        break;
      end

      // handshake
      if (done_at == 0 && job_bus.busy !== 1'b1)
        fail($sformatf("busy low at cycle %0d of a job", r));
      if (done_at != 0 && job_bus.busy !== 1'b0) fail("busy high after done");
      if (job_bus.done === 1'b1 && done_at == 0) done_at = r;
      else if (job_bus.done !== 1'b0)
        fail($sformatf("done %b at cycle %0d of a job", job_bus.done, r));

      // voltage or current reference
      if (vref_bus.valid !== '0) begin
        if (!modelled || !result.vref_valid || vref_at != 0 ||
            vref_bus.valid !== (NUM_AXES'(1) << job.axis)) begin
          fail($sformatf("vref.valid %b at cycle %0d of a job", vref_bus.valid, r));
        end else begin
          vref_at = r;
          if (vref_bus.law[job.axis] !== job.law) fail("vref.law differs from job.law");
          sent = {vref_bus.v_beta[job.axis], vref_bus.v_alpha[job.axis]};
          check_q15(law, 4, result.v_alpha, vref_bus.v_alpha[job.axis], "vref");
          check_q15(law, 5, result.v_beta, vref_bus.v_beta[job.axis], "vref");
          if (!voltage_out) check_counts(result, vref_bus.i_alpha_ref[job.axis],
                                         vref_bus.i_beta_ref[job.axis]);
        end
      end
      if (vref_bus.valid[job.axis] === 1'b1 && voltage_out) begin
        if (vref_bus.i_alpha_ref[job.axis] !== iref_alpha_last[job.axis] ||
            vref_bus.i_beta_ref[job.axis] !== iref_beta_last[job.axis])
          fail("current reference moved with a voltage reference");
      end

      // record
      if (record_bus.valid !== 1'b0) begin
        if (!modelled || !result.record_valid || record_at != 0 || record_bus.valid !== 1'b1) begin
          fail($sformatf("rec.valid %b at cycle %0d of a job", record_bus.valid, r));
        end else begin
          record_at = r;
          record = record_bus.data;
          check_record(job, result, record, care, flags);
        end
      end

      // status: other axes never move, the job's axis once, at done
      check_status_stable(job.axis);
      for (int w = 0; w < ST_DP_WORDS; w++) begin
        if (cfg_bus.dp_status[job.axis][w] !== status_seen[job.axis][w]) begin
          if (!modelled || (status_at != 0 && status_at != r)) begin
            fail($sformatf(
                 "STATUS word %0d of axis %0d changed at cycle %0d of a job",
                 ST_DP_FIRST + w,
                 job.axis,
                 r
                 ));
          end
          status_at = r;
          status_seen[job.axis][w] = cfg_bus.dp_status[job.axis][w];
        end
      end
    end

    obs_done(job, done_at);

    // timing
    if (job.kind == JOB_PREPARE) begin
      prep_done_cycles[done_at]++;
      if (done_at > PREP_BUSY_BUDGET)
        timing_fail($sformatf("preparation chunk busy for %0d cycles", done_at));
      if (expect_last != 0 && done_at != expect_last)
        timing_fail($sformatf("done of a preparation chunk at cycle %0d", done_at));
    end else if (modelled) begin
      if (result.vref_valid) vref_cycles[law][vref_at]++;
      done_cycles[law][done_at]++;
      if (result.vref_valid && vref_at == 0) timing_fail("no vref.valid");
      if (result.vref_valid && expect_vref != 0 && vref_at != expect_vref)
        timing_fail($sformatf("vref.valid at cycle %0d", vref_at));
      if (expect_last != 0 && done_at != expect_last)
        timing_fail($sformatf("done at cycle %0d", done_at));
      // the observer's length is held to its budget by the length test
      if (job.law == LAW_DEADBEAT && !obs_fields.observe) begin
        if (result.vref_valid && vref_at > DEADBEAT_VREF_BUDGET)
          timing_fail($sformatf("deadbeat vref.valid at cycle %0d, budget %0d", vref_at,
                                DEADBEAT_VREF_BUDGET));
        if (done_at > DEADBEAT_BUSY_BUDGET)
          timing_fail($sformatf("deadbeat job busy for %0d cycles, budget %0d", done_at,
                                DEADBEAT_BUSY_BUDGET));
      end
      if (record_at != done_at)
        timing_fail($sformatf("rec.valid at cycle %0d, done at %0d", record_at, done_at));
      if (status_at != done_at && status_at != done_at + 1)
        timing_fail($sformatf("STATUS update at cycle %0d, done at %0d", status_at, done_at));
    end else begin
      unmodelled_jobs++;
    end

    // status content
    if (modelled) begin
      if (care != '1) flag_skips++;
      for (int w = 0; w < 4; w++) begin
        word = status_seen[job.axis][w];
        if (word !== sid_word_t'($signed(word[15:0])))
          fail($sformatf("STATUS word %0d not sign-extended: %h", ST_DP_FIRST + w, word));
        if (word[15:0] !== record[16*w+:16])
          fail($sformatf(
               "STATUS word %0d %h differs from the record %h",
               ST_DP_FIRST + w,
               word[15:0],
               record[16*w+:16]
               ));
      end
      begin
        word = status_seen[job.axis][4];
        if (job.hold || !result.vref_valid) begin
          check_q15(law, 4, result.v_alpha, word[15:0], "status");
          check_q15(law, 5, result.v_beta, word[31:16], "status");
        end else if (word !== sent) begin
          fail($sformatf("STATUS word 52 %h differs from the reference sent %h", word, sent));
        end
      end
      word = status_seen[job.axis][5];
      if (abs_real(wide_value(word) - result.vdc_guarded) > 4.0 * pow2(-20))
        fail($sformatf("STATUS word 53 %h, expected %f", word, result.vdc_guarded));
      word = status_seen[job.axis][6];
      if ((word[6:0] & care) !== (flags & care) || word[31:7] !== '0)
        fail($sformatf("STATUS word 54 %h, expected flags %b", word, flags));
      word = status_seen[job.axis][7];
      if (word !== sid_word_t'(result.next.jobs))
        fail($sformatf("STATUS word 55 %0d, expected %0d", word, result.next.jobs));
    end

    // counts
    if (job.kind == JOB_PREPARE) begin
      prepare_jobs++;
    end else if (modelled) begin
      law_jobs[law]++;
      if (result.limited) law_limited[law]++;
      else law_unlimited[law]++;
      if (job.restart) law_restart[law]++;
      if (result.guarded) guarded_jobs++;
      if (job.init) init_jobs++;
      if (job.hold) hold_jobs++;
    end
  endtask

  // comparator counts of the hysteresis references
  real count_max_error;
  int count_checks;

  function automatic void check_counts(sid_ref_result_t result, sid_hyst_ref_t alpha,
                                       sid_hyst_ref_t beta);
    real error[2];
    error[0] = abs_real(real'(alpha) - real'(result.iref_alpha));
    error[1] = abs_real(real'(beta) - real'(result.iref_beta));
    count_checks++;
    if (hyst_tally) hyst_count_checks++;
    for (int k = 0; k < 2; k++) begin
      if (error[k] > count_max_error) count_max_error = error[k];
      if (hyst_tally && error[k] > hyst_count_max_error) hyst_count_max_error = error[k];
      if (error[k] > COUNT_TOLERANCE) begin
        errors++;
        if (accuracy_reports < MAX_REPORTS)
          $display("ERROR: cycle %0d: vref.i_%s_ref %0d, expected %0d (exact %.3f); %s", cycle,
                   k == 0 ? "alpha" : "beta", k == 0 ? alpha : beta,
                   k == 0 ? result.iref_alpha : result.iref_beta,
                   k == 0 ? result.iref_alpha_exact : result.iref_beta_exact, job_context);
        accuracy_reports++;
      end
    end
  endfunction

  task automatic check_record(sid_ref_job_t job, sid_ref_result_t result,
                              logic [CAP_RECORD_W-1:0] record, logic [6:0] care,
                              logic [6:0] flags);
    int law;
    law = int'(job.law);
    check_q15(law, 0, result.id, record[15:0], "record");
    check_q15(law, 1, result.iq, record[31:16], "record");
    check_q15(law, 2, result.vd, record[47:32], "record");
    check_q15(law, 3, result.vq, record[63:48], "record");
    if (record[79:64] !== q15_encode(trig_value(job.sin_park)))
      fail($sformatf(
           "record sine %h, expected %h", record[79:64], q15_encode(trig_value(job.sin_park))));
    if (record[95:80] !== q15_encode(trig_value(job.cos_park)))
      fail($sformatf(
           "record cosine %h, expected %h", record[95:80], q15_encode(trig_value(job.cos_park))));
    if (record[97:96] !== AXIS_W'(job.axis)) fail("record axis");
    if (record[99:98] !== job.law) fail("record law");
    if ((record[103:100] & care[3:0]) !== (flags[3:0] & care[3:0]))
      fail($sformatf("record flags %b, expected %b", record[103:100], flags[3:0]));
    if (record[104] !== job.restart) fail("record restart bit");
    if (record[111:105] !== '0) fail("record bits [111:105] not zero");
    if (record[127:112] !== 16'(result.next.jobs))
      fail($sformatf(
           "record loop counter %0d, expected %0d", record[127:112], 16'(result.next.jobs)));
  endtask

  // core reset for a number of cycles, checked in every cycle
  task automatic apply_reset_body(int length);
    rst_n = 1'b0;
    for (int r = 0; r < length; r++) begin
      tick();
      scramble_job();
      scramble_ontime(NUM_AXES);
      check_reset_outputs(r == length - 1);
    end
    rst_n = 1'b1;
    model.reset();
    foreach (status_seen[a, w]) status_seen[a][w] = '0;
    foreach (unlimited_run[a]) unlimited_run[a] = 0;
    foreach (coef_seen[a]) coef_seen[a] = cfg_bus.dp_coef[a];

    // the scheduler's bank bits reset with the datapath
    coef_active = '0;
    cfg_bus.coef_active = coef_active;
  endtask

  task automatic check_reset_outputs(bit full);
    if (job_bus.busy !== 1'b0 || job_bus.done !== 1'b0) fail("busy or done during reset");
    if (vref_bus.valid !== '0 || record_bus.valid !== 1'b0) fail("valid during reset");
    if (full) begin
      if (record_bus.data !== '0) fail("record not cleared by reset");
      for (int a = 0; a < NUM_AXES; a++) begin
        if (vref_bus.v_alpha[a] !== '0 || vref_bus.v_beta[a] !== '0)
          fail($sformatf("voltage reference of axis %0d not cleared by reset", a));
        if (vref_bus.i_alpha_ref[a] !== '0 || vref_bus.i_beta_ref[a] !== '0)
          fail($sformatf("current reference of axis %0d not cleared by reset", a));
        if (cfg_bus.dp_coef[a] !== '0)
          fail($sformatf("derived coefficients of axis %0d not cleared by reset", a));
        for (int w = 0; w < ST_DP_WORDS; w++) begin
          if (cfg_bus.dp_status[a][w] !== '0)
            fail($sformatf("STATUS word %0d of axis %0d not cleared by reset", ST_DP_FIRST + w, a));
        end
      end
    end
  endtask

  // stimulus

  function automatic sid_ref_job_t empty_job(int unsigned axis);
    return tb_dp_stimulus::empty_job(axis);
  endfunction

  function automatic axis_setup_t draw_setup();
    return tb_dp_stimulus::draw_setup();
  endfunction

  function automatic void draw_machine(ref axis_setup_t s);
    s = tb_dp_stimulus::draw_machine(s);
  endfunction

  function automatic void operating_point(ref sid_ref_job_t job, input axis_setup_t s, real id,
                                          real iq, real turns, real vdc, real speed_pu);
    job = tb_dp_stimulus::operating_point(job, s, id, iq, turns, vdc, speed_pu);
  endfunction

  // preparation of one axis: every chunk in order into the inactive bank, then the switch
  task automatic prepare_axis(int unsigned axis, sid_prm_words_t prm, bit from_active = 1'b0);
    sid_ref_result_t result;
    sid_ref_job_t job;
    for (int c = 0; c < PREP_CHUNKS; c++) begin
      job = empty_job(axis);
      job.kind = JOB_PREPARE;
      job.chunk = c;
      job.coef_bank = !coef_active[axis];
      job.prep_active = from_active;
      if (!from_active) shadow_set[axis] = prm;
      else for (int w = 0; w < PRM_WORDS; w++) shadow_set[axis][w] = random_word();
      run_job(job, prm, $urandom_range(2), result);
    end
    switch_bank(axis);
  endtask

  // errors of a test by kind
  int timing_mark;
  int accuracy_mark;
  int other_mark;

  function automatic void report_directed(string name, int errors_before);
    if (errors == errors_before) begin
      $display("directed: %s: ok", name);
    end else begin
      $display("directed: %s: FAILED (%0d timing, %0d accuracy, %0d other)", name,
               timing_reports - timing_mark, accuracy_reports - accuracy_mark,
               reports - other_mark);
    end
    $display("  max error in LSB: id %.3f, iq %.3f, vd %.3f, vq %.3f, v_alpha %.3f, v_beta %.3f",
             test_max_error[0], test_max_error[1], test_max_error[2], test_max_error[3],
             test_max_error[4], test_max_error[5]);
    foreach (test_max_error[k]) test_max_error[k] = 0.0;
    foreach (test_over_count[k]) test_over_count[k] = 0;
    timing_mark = timing_reports;
    accuracy_mark = accuracy_reports;
    other_mark = reports;
  endfunction

  // figures of the run so far
  task automatic report_summary();
    for (int law = 0; law < 4; law++) begin
      if (law_jobs[law] != 0) begin
        $display(
            "%s jobs checked %0d: %0d on the voltage circle, %0d inside it, %0d restart",
            law_name(law), law_jobs[law], law_limited[law], law_unlimited[law], law_restart[law]);
        $display(
            "%s max error in LSB: id %.3f, iq %.3f, vd %.3f, vq %.3f, v_alpha %.3f, v_beta %.3f",
            law_name(law), law_max_error[law][0], law_max_error[law][1], law_max_error[law][2],
            law_max_error[law][3], law_max_error[law][4], law_max_error[law][5]);
      end
      for (int k = 0; k <= JOB_CYCLES_MAX + 1; k++)
        if (vref_cycles[law][k] != 0)
          $display("%s: cycles from issue to vref.valid: %0d in %0d jobs", law_name(law), k,
                   vref_cycles[law][k]);
      for (int k = 0; k <= JOB_CYCLES_MAX + 1; k++)
        if (done_cycles[law][k] != 0)
          $display("%s: busy cycles (issue to done): %0d in %0d jobs", law_name(law), k,
                   done_cycles[law][k]);
    end
    foreach (prep_done_cycles[k])
      if (prep_done_cycles[k] != 0)
        $display("preparation: busy cycles per chunk: %0d in %0d chunks", k, prep_done_cycles[k]);
    $display("timing errors %0d, accuracy errors %0d, other errors %0d", timing_reports,
             accuracy_reports, reports);
    $display("%0d guarded, %0d init, %0d hold, %0d preparation chunks, %0d unmodelled jobs",
             guarded_jobs, init_jobs, hold_jobs, prepare_jobs, unmodelled_jobs);
    $display("flag checks waived at a threshold: %0d", flag_skips);
    if (count_checks != 0)
      $display("hysteresis references: %0d checked, max error %.3f counts", count_checks,
               count_max_error);
    foreach (max_error[k])
      $display(
          "all tests: %s max error %.3f LSB, %0d over %.0f LSB",
          field_name[k],
          max_error[k],
          over_count[k],
          TOLERANCE_LSB
      );
  endtask

  `include "tb_dp_pi_tests.svh"
  `include "tb_dp_deadbeat_tests.svh"
  `include "tb_dp_prepare_tests.svh"
  `include "tb_dp_law_tests.svh"
  `include "tb_dp_hyst_tests.svh"
  `include "tb_dp_obs_tests.svh"
  `include "tb_dp_disable_tests.svh"

  initial begin
    int seed;
    int unsigned discard;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "pi";
    discard = $urandom(seed);
    model = new();
    errors = 0;
    reports = 0;
    accuracy_reports = 0;
    timing_reports = 0;
    timing_mark = 0;
    accuracy_mark = 0;
    other_mark = 0;
    foreach (vref_cycles[l, k]) vref_cycles[l][k] = 0;
    foreach (done_cycles[l, k]) done_cycles[l][k] = 0;
    foreach (prep_done_cycles[k]) prep_done_cycles[k] = 0;
    foreach (law_max_error[l, k]) law_max_error[l][k] = 0.0;
    foreach (law_jobs[l]) begin
      law_jobs[l] = 0;
      law_limited[l] = 0;
      law_unlimited[l] = 0;
      law_restart[l] = 0;
    end
    cycle = 0;
    obs_fields = '{default: 0};
    obs_job_running = 1'b0;
    obs_entries = 0;
    obs_dropped = 0;
    entry_drop_next = 1'b0;
    obs_checked = 0;
    obs_restarts = 0;
    obs_reseeds = 0;
    obs_holds = 0;
    obs_plain_jobs = 0;
    obs_max_phi = 0.0;
    foreach (obs_range[k]) obs_range[k] = 0.0;
    foreach (obs_max_error[k]) begin
      obs_max_error[k] = 0.0;
      obs_test_max_error[k] = 0.0;
      obs_over[k] = 0;
    end
    foreach (entry_max_error[k]) begin
      entry_max_error[k] = 0.0;
      entry_test_max_error[k] = 0.0;
      entry_over[k] = 0;
    end
    foreach (obs_length_seen[l, v]) obs_length_seen[l][v] = 0;
    request = 1'b0;
    request_last = 1'b0;
    reset_last = 1'b0;
    monitor_on = 1'b1;
    busy_last = 1'b0;
    stray_issues = 0;
    stray_rate = 0.0;
    stray_at_done = 1'b0;
    disable_from = -1;
    disable_length = 0;
    cfg_bus.axis_enable = '1;
    foreach (max_error[k]) max_error[k] = 0.0;
    foreach (test_max_error[k]) test_max_error[k] = 0.0;
    foreach (test_over_count[k]) test_over_count[k] = 0;
    foreach (over_count[k]) over_count[k] = 0;
    foreach (random_max_error[k]) random_max_error[k] = 0.0;
    foreach (coupled_max_error[k]) coupled_max_error[k] = 0.0;
    coupled_job = 1'b0;
    coupled_jobs = 0;
    foreach (hyst_max_error[k]) hyst_max_error[k] = 0.0;
    hyst_tally = 1'b0;
    hyst_count_max_error = 0.0;
    hyst_count_checks = 0;
    coupled_limited = 0;
    foreach (random_over_count[k]) random_over_count[k] = 0;
    foreach (status_seen[a, w]) status_seen[a][w] = '0;
    foreach (shadow_set[a]) shadow_set[a] = '0;
    foreach (unlimited_run[a]) unlimited_run[a] = 0;
    count_max_error = 0.0;
    count_checks = 0;
    foreach (coef_max_error[w]) begin
      coef_max_error[w] = 0.0;
      coef_max_ratio[w] = 0.0;
    end
    coef_checks = 0;
    obs_words_out_of_range = 0;
    coef_out_of_range = 0;
    foreach (coef_switch_age[a]) coef_switch_age[a] = 0;
    coef_active = '0;
    pm_bus.isolate_dp = 1'b1;
    switch_bus.valid = '0;
    switch_bus.hyst_active = '0;
    foreach (switch_bus.state[a]) switch_bus.state[a] = '0;
    foreach (cfg_bus.cfg[a]) cfg_bus.cfg[a] = '0;
    foreach (cfg_bus.prm[a]) cfg_bus.prm[a] = '0;
    cfg_bus.prm_shadow = shadow_set;
    cfg_bus.coef_active = coef_active;
    scramble_job();
    scramble_ontime(NUM_AXES);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);

    case (test_name)
      "pi": run_pi_tests();
      "deadbeat": run_deadbeat_tests();
      "prepare": run_prepare_tests();
      "law": run_law_tests();
      "hyst_ref": run_hyst_tests();
      "obs_pi": test_obs_random(LAW_PI);
      "obs_deadbeat": test_obs_random(LAW_DEADBEAT);
      "obs_hyst": test_obs_random(LAW_HYST_VAR);
      "obs_length": test_obs_length();
      "disable": test_disable();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    report_summary();
    report_observer();

    if (errors == 0) begin
      $display("TEST PASSED tb_dp %s", test_name);
    end else begin
      $display("TEST FAILED tb_dp %s", test_name);
      $error("%0d errors", errors);
      $fatal(1, "tb_dp failed");
    end
    $finish;
  end

endmodule
