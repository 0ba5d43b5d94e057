module tb_dp;
  import sid_pkg::*;
  import sid_ref_pkg::*;

  // job timing, cycles after issue
  localparam int PI_LAST = 92;
  localparam int PI_VREF = 84;
  localparam int SHORT_LAST = 4;
  localparam int PRM_FIRST_READ = 2;

  localparam int RANDOM_JOBS = 10000;
  localparam int INSIDE_JOBS = 150;
  localparam real TOLERANCE_LSB = 2.0;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int MAX_REPORTS = 20;

  // limits of the random operating points
  localparam real QUANTITY_BOUND = 2.4;
  localparam real TWO_PI = 6.283185307179586;

  logic clk;
  logic rst_n;

  sid_cfg_if cfg_bus ();
  sid_pm_if pm_bus ();
  sid_job_if job_bus ();
  sid_vref_if vref_bus ();
  sid_switch_if switch_bus ();
  sid_record_if record_bus ();

  sid_dp dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cfg   (cfg_bus),
      .pm    (pm_bus),
      .job   (job_bus),
      .vref  (vref_bus),
      .sw    (switch_bus),
      .rec   (record_bus)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // test state
  sid_ref_model model;
  longint cycle;
  int errors;
  int reports;
  int accuracy_reports;
  int timing_reports;
  int vref_cycles[4*PI_LAST+2];
  int done_cycles[4*PI_LAST+2];
  string job_context;
  logic request;
  logic request_last;
  logic reset_last;
  logic busy_last;
  sid_q15_t vref_alpha_last[NUM_AXES];
  sid_q15_t vref_beta_last[NUM_AXES];
  sid_law_e vref_law_last[NUM_AXES];
  int stray_issues;
  real stray_rate;
  bit stray_at_done;

  // per-axis settings behind the parameter words
  typedef struct {
    sid_prm_words_t prm;
    real gain[CH_PER_AXIS];
    longint offset[CH_PER_AXIS];
    longint full_scale;
  } axis_setup_t;

  axis_setup_t setup[NUM_AXES];
  sid_word_t status_seen[NUM_AXES][ST_DP_WORDS];

  // accuracy figures
  string field_name[6] = '{"id", "iq", "vd", "vq", "v_alpha", "v_beta"};
  real max_error[6];
  real test_max_error[6];
  int test_over_count[6];
  real random_max_error[6];
  int random_over_count[6];
  int random_limited;
  int random_unlimited;
  int over_count[6];
  int checked_jobs;
  int limited_jobs;
  int unlimited_jobs;
  int guarded_jobs;
  int init_jobs;
  int hold_jobs;
  int prepare_jobs;
  int flag_skips;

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

  function automatic void check_q15(int field, real expected, sid_q15_t seen, string where);
    real error;
    error = q15_error(expected, seen);
    if (error > max_error[field]) max_error[field] = error;
    if (error > test_max_error[field]) test_max_error[field] = error;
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
      accuracy_reports++;
    end
  endfunction

  // random helpers

  function automatic real uniform(real low, real high);
    return low + (high - low) * (real'($urandom) / 4294967296.0);
  endfunction

  function automatic bit chance(real probability);
    return uniform(0.0, 1.0) < probability;
  endfunction

  function automatic sid_word_t random_word();
    return sid_word_t'($urandom);
  endfunction

  // coefficient with random bits outside its fields
  function automatic sid_word_t coef_noisy(real value);
    sid_word_t word;
    word = coef_encode(value);
    return word | (random_word() & 32'hC0FC_0000);
  endfunction

  function automatic sid_word_t q15_noisy(real value);
    return q15_word(value) | (random_word() & 32'hFFFF_0000);
  endfunction

  // clock and power manager model

  // Inputs of cycle c are driven at the falling edge inside c and outputs of c are read there.
  task automatic tick();
    request_last = request;
    reset_last   = rst_n;
    @(negedge clk);
    cycle++;
    pm_bus.isolate_dp = !reset_last || !(request_last || busy_last);
    busy_last = job_bus.busy;
    if (pm_bus.dp_busy !== job_bus.busy) fail("pm.dp_busy differs from job.busy");
    for (int a = 0; a < NUM_AXES; a++) begin
      if (reset_last && vref_bus.valid[a] !== 1'b1 &&
          (vref_bus.v_alpha[a] !== vref_alpha_last[a] || vref_bus.v_beta[a] !== vref_beta_last[a] ||
           vref_bus.law[a] !== vref_law_last[a]))
        fail($sformatf("voltage reference of axis %0d changed without valid", a));
      vref_alpha_last[a] = vref_bus.v_alpha[a];
      vref_beta_last[a]  = vref_bus.v_beta[a];
      vref_law_last[a]   = vref_bus.law[a];
    end
    for (int a = 0; a < NUM_AXES; a++) begin
      if (vref_bus.i_alpha_ref[a] !== '0 || vref_bus.i_beta_ref[a] !== '0)
        fail($sformatf("current reference of axis %0d not zero", a));
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED tb_dp");
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  endtask

  // job fields hold random values outside the issue cycle
  task automatic scramble_job();
    job_bus.issue = 1'b0;
    job_bus.kind  = sid_job_kind_e'($urandom_range(1));
    job_bus.axis  = AXIS_W'($urandom);
    job_bus.law   = sid_law_e'($urandom_range(3));
    job_bus.init  = 1'($urandom);
    job_bus.hold  = 1'($urandom);
    for (int c = 0; c < CH_PER_AXIS; c++) job_bus.sample[c] = SAMPLE_W'($urandom);
    job_bus.sin_park = sid_trig_t'($urandom);
    job_bus.cos_park = sid_trig_t'($urandom);
    job_bus.sin_out = sid_trig_t'($urandom);
    job_bus.cos_out = sid_trig_t'($urandom);
    job_bus.omega = sid_omega_t'($urandom);
    job_bus.id_ref = sid_q15_t'($urandom);
    job_bus.iq_ref = sid_q15_t'($urandom);
    for (int c = 0; c < NUM_LEGS; c++) begin
      for (int a = 0; a < NUM_AXES; a++) switch_bus.ontime[a][c] = sid_period_t'($urandom);
    end
    switch_bus.ontime_valid = '0;
  endtask

  task automatic drive_job(sid_ref_job_t job);
    job_bus.issue = 1'b1;
    job_bus.kind = job.kind;
    job_bus.axis = AXIS_W'(job.axis);
    job_bus.law = job.law;
    job_bus.init = job.init;
    job_bus.hold = job.hold;
    job_bus.sample = job.sample;
    job_bus.sin_park = job.sin_park;
    job_bus.cos_park = job.cos_park;
    job_bus.sin_out = job.sin_out;
    job_bus.cos_out = job.cos_out;
    job_bus.omega = job.omega;
    job_bus.id_ref = job.id_ref;
    job_bus.iq_ref = job.iq_ref;
  endtask

  // active words of the other axes hold random values during a job
  task automatic scramble_prm(int unsigned keep_axis);
    for (int a = 0; a < NUM_AXES; a++) begin
      if (a != keep_axis) begin
        for (int w = 0; w < PRM_WORDS; w++) cfg_bus.prm[a][w] = random_word();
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
    end
  endtask

  // flags of STATUS word 54, bits [3:0]
  function automatic logic [3:0] flags_of(sid_ref_job_t job, sid_ref_result_t result);
    return {job.hold, job.init, result.guarded, result.limited};
  endfunction

  // the limit and guard decisions are left unchecked within a hair of their thresholds
  function automatic logic [3:0] flag_care(sid_ref_result_t result, sid_prm_words_t prm);
    logic [3:0] care;
    real magnitude;
    real radius;
    care = 4'b1111;
    radius = prm_q15(prm[PRM_VLIMIT]);
    magnitude = $sqrt(result.norm_d * result.norm_d + result.norm_q * result.norm_q);
    if (abs_real(magnitude - radius) < 1.0e-5 * radius) care[0] = 1'b0;
    if (abs_real(result.vdc - prm_q15(prm[PRM_VDC_MIN])) < pow2(-18)) care[1] = 1'b0;
    return care;
  endfunction

  // one job from issue to the cycle after done, every cycle checked
  task automatic run_job(sid_ref_job_t job, sid_prm_words_t prm, int lead,
                         output sid_ref_result_t result);
    int done_at;
    int vref_at;
    int record_at;
    int status_at;
    bit pi_job;
    logic [3:0] care;
    logic [3:0] flags;
    logic [CAP_RECORD_W-1:0] record;
    sid_word_t word;
    sid_word_t sent;

    // pick cycles ahead of the issue
    request = 1'b1;
    for (int r = 0; r < lead; r++) begin
      tick();
      check_idle();
      scramble_job();
    end

    // issue cycle: the active words of the job's axis are stale until cycle 2
    result = model.run(job, prm);
    pi_job = (job.kind == JOB_CONTROL) && (job.law == LAW_PI);

    if (!result.modelled && pi_job) fail("model does not cover a PI job");
    care = flag_care(result, prm);
    flags = flags_of(job, result);
    job_context = $sformatf(
        "axis %0d init %0d hold %0d: V %.6f, unlimited |v| %.6f, |m| %.6f, limit %.6f, k %.6f, I %.6f %.6f",
        job.axis,
        job.init,
        job.hold,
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
        result.next.integ_d,
        result.next.integ_q
    );
    drive_job(job);
    for (int w = 0; w < PRM_WORDS; w++) cfg_bus.prm[job.axis][w] = random_word();
    scramble_prm(job.axis);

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
      if (job_bus.busy === 1'b1 && (job_bus.done === 1'b1 ? stray_at_done : chance(
              stray_rate
          ))) begin
        job_bus.issue = 1'b1;
        stray_issues++;
      end
      if (r == PRM_FIRST_READ) cfg_bus.prm[job.axis] = prm;
      if (r > 4 * PI_LAST) begin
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

      // voltage reference
      if (vref_bus.valid !== '0) begin
        if (!pi_job || job.hold || vref_at != 0 ||
            vref_bus.valid !== (NUM_AXES'(1) << job.axis)) begin
          fail($sformatf("vref.valid %b at cycle %0d of a job", vref_bus.valid, r));
        end else begin
          vref_at = r;
          sent = {vref_bus.v_beta[job.axis], vref_bus.v_alpha[job.axis]};
          if (vref_bus.law[job.axis] !== job.law) fail("vref.law differs from job.law");
          check_q15(4, result.v_alpha, vref_bus.v_alpha[job.axis], "vref");
          check_q15(5, result.v_beta, vref_bus.v_beta[job.axis], "vref");
        end
      end

      // record
      if (record_bus.valid !== 1'b0) begin
        if (!pi_job || record_at != 0 || record_bus.valid !== 1'b1) begin
          fail($sformatf("rec.valid %b at cycle %0d of a job", record_bus.valid, r));
        end else begin
          record_at = r;
          record = record_bus.data;
          check_q15(0, result.id, record[15:0], "record");
          check_q15(1, result.iq, record[31:16], "record");
          check_q15(2, result.vd, record[47:32], "record");
          check_q15(3, result.vq, record[63:48], "record");
          if (record[79:64] !== q15_encode(trig_value(job.sin_park)))
            fail($sformatf(
                 "record sine %h, expected %h", record[79:64], q15_encode(trig_value(job.sin_park))
                 ));
          if (record[95:80] !== q15_encode(trig_value(job.cos_park)))
            fail(
                $sformatf(
                "record cosine %h, expected %h", record[95:80], q15_encode(trig_value(job.cos_park))
                ));
          if (record[97:96] !== AXIS_W'(job.axis)) fail("record axis");
          if (record[99:98] !== job.law) fail("record law");
          if ((record[103:100] & care) !== (flags & care))
            fail($sformatf("record flags %b, expected %b", record[103:100], flags));
          if (record[111:104] !== '0) fail("record bits [111:104] not zero");
          if (record[127:112] !== 16'(result.next.jobs))
            fail($sformatf(
                 "record job count %0d, expected %0d", record[127:112], 16'(result.next.jobs)));
        end
      end

      // status: other axes never move, the job's axis once, at done
      check_status_stable(job.axis);
      for (int w = 0; w < ST_DP_WORDS; w++) begin
        if (cfg_bus.dp_status[job.axis][w] !== status_seen[job.axis][w]) begin
          if (!pi_job || (status_at != 0 && status_at != r)) begin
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

    // timing
    if (pi_job) begin
      if (!job.hold) vref_cycles[vref_at]++;
      done_cycles[done_at]++;
      if (!job.hold && vref_at != PI_VREF)
        timing_fail($sformatf("vref.valid at cycle %0d", vref_at));
      if (done_at != PI_LAST) timing_fail($sformatf("done at cycle %0d", done_at));
      if (record_at != done_at)
        timing_fail($sformatf("rec.valid at cycle %0d, done at %0d", record_at, done_at));
      if (status_at != done_at && status_at != done_at + 1)
        timing_fail($sformatf("STATUS update at cycle %0d, done at %0d", status_at, done_at));
    end else if (done_at != SHORT_LAST) begin
      timing_fail($sformatf("done of a short job at cycle %0d", done_at));
    end

    // status content
    if (pi_job) begin
      if (care != 4'b1111) flag_skips++;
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
      word = status_seen[job.axis][4];
      if (job.hold) begin
        check_q15(4, result.v_alpha, word[15:0], "status");
        check_q15(5, result.v_beta, word[31:16], "status");
      end else if (word !== sent) begin
        fail($sformatf("STATUS word 52 %h differs from the reference sent %h", word, sent));
      end
      word = status_seen[job.axis][5];
      if (abs_real(wide_value(word) - result.vdc_guarded) > 4.0 * pow2(-20))
        fail($sformatf("STATUS word 53 %h, expected %f", word, result.vdc_guarded));
      word = status_seen[job.axis][6];
      if ((word[3:0] & care) !== (flags & care) || word[5:4] !== job.law || word[31:6] !== '0)
        fail($sformatf("STATUS word 54 %h, expected flags %b", word, flags));
      word = status_seen[job.axis][7];
      if (word !== sid_word_t'(result.next.jobs))
        fail($sformatf("STATUS word 55 %0d, expected %0d", word, result.next.jobs));
    end

    // counts
    if (pi_job) begin
      checked_jobs++;
      if (result.limited) limited_jobs++;
      else unlimited_jobs++;
      if (result.guarded) guarded_jobs++;
      if (job.init) init_jobs++;
      if (job.hold) hold_jobs++;
    end else begin
      prepare_jobs++;
    end
  endtask

  // core reset for a number of cycles, checked in every cycle
  task automatic apply_reset(int length);
    rst_n = 1'b0;
    for (int r = 0; r < length; r++) begin
      tick();
      scramble_job();
      check_reset_outputs(r == length - 1);
    end
    rst_n = 1'b1;
    model.reset();
    foreach (status_seen[a, w]) status_seen[a][w] = '0;
  endtask

  task automatic check_reset_outputs(bit full);
    if (job_bus.busy !== 1'b0 || job_bus.done !== 1'b0) fail("busy or done during reset");
    if (vref_bus.valid !== '0 || record_bus.valid !== 1'b0) fail("valid during reset");
    if (full) begin
      if (record_bus.data !== '0) fail("record not cleared by reset");
      for (int a = 0; a < NUM_AXES; a++) begin
        if (vref_bus.v_alpha[a] !== '0 || vref_bus.v_beta[a] !== '0)
          fail($sformatf("voltage reference of axis %0d not cleared by reset", a));
        for (int w = 0; w < ST_DP_WORDS; w++) begin
          if (cfg_bus.dp_status[a][w] !== '0)
            fail($sformatf("STATUS word %0d of axis %0d not cleared by reset", ST_DP_FIRST + w, a));
        end
      end
    end
  endtask

  // stimulus

  function automatic sid_ref_job_t empty_job(int unsigned axis);
    sid_ref_job_t job;
    job = '{default: 0, kind: JOB_CONTROL, law: LAW_PI};
    job.axis = axis;
    return job;
  endfunction

  // realistic parameter set of one axis
  function automatic axis_setup_t draw_setup();
    axis_setup_t s;
    int osr;
    real scale;
    sid_prm_mode_t mode;
    real frequency;

    osr = 16 << $urandom_range(4);
    s.full_scale = longint'(osr) * osr * osr / 2;
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      scale = (c == VDC_CH) ? uniform(1.5, 2.5) : uniform(1.25, 2.5);
      s.prm[PRM_GAIN0+c] = coef_noisy(scale / real'(s.full_scale));
      s.gain[c] = coef_value(s.prm[PRM_GAIN0+c]);
      s.offset[c] = longint'($floor(uniform(-0.02, 0.02) * real'(s.full_scale)));
      s.prm[PRM_OFFSET0+c] = (sid_word_t'(s.offset[c]) & 32'h01FF_FFFF) |
          (random_word() & 32'hFE00_0000);
    end

    mode = sid_prm_mode_t'(random_word());
    mode.law = LAW_PI;
    mode.ff_enable = chance(0.75);
    s.prm[PRM_MODE] = sid_word_t'(mode);
    s.prm[PRM_PERIOD] = random_word();
    s.prm[PRM_TIMER] = random_word();
    s.prm[PRM_VLIMIT] = q15_noisy(uniform(0.45, 0.98));
    s.prm[PRM_KP_D] = coef_noisy(uniform(0.3, 2.5));
    s.prm[PRM_KI_D] = coef_noisy(uniform(0.002, 0.3));
    s.prm[PRM_KP_Q] = coef_noisy(uniform(0.3, 2.5));
    s.prm[PRM_KI_Q] = coef_noisy(uniform(0.002, 0.3));
    s.prm[PRM_KB] = coef_noisy(uniform(0.05, 1.0));
    s.prm[PRM_R] = coef_noisy(uniform(0.005, 0.1));
    s.prm[PRM_LD] = coef_noisy(uniform(0.05, 0.8));
    s.prm[PRM_LQ] = coef_noisy(uniform(0.05, 0.8));
    s.prm[PRM_PSI] = coef_noisy(uniform(0.4, 1.0));
    s.prm[PRM_TS] = coef_noisy(uniform(0.005, 0.1));
    frequency = uniform(100.0, 3000.0);
    s.prm[PRM_WSCALE] = coef_noisy(400.0e6 / frequency);
    s.prm[PRM_VDC_MIN] = q15_noisy(uniform(0.3, 0.45));
    for (int w = PRM_VDC_MIN + 1; w < PRM_WORDS; w++) s.prm[w] = random_word();
    return s;
  endfunction

  function automatic sid_sample_t to_sample(axis_setup_t s, int c, real value);
    real raw;
    raw = $floor(value / s.gain[c] + 0.5) + real'(s.offset[c]);
    raw = clamp(raw, -real'(s.full_scale), real'(s.full_scale) - 1.0);
    return sid_sample_t'(longint'(raw));
  endfunction

  // samples, pairs and speed of one operating point
  function automatic void operating_point(ref sid_ref_job_t job, input axis_setup_t s, real id,
                                          real iq, real turns, real vdc, real speed_pu);
    real park;
    real out;
    real i_alpha;
    real i_beta;
    real zero;
    park = TWO_PI * turns;
    out = park + TWO_PI * uniform(-0.05, 0.05);
    i_alpha = id * $cos(park) - iq * $sin(park);
    i_beta = id * $sin(park) + iq * $cos(park);
    zero = uniform(-0.05, 0.05);
    job.sample[0] = to_sample(s, 0, i_alpha + zero);
    job.sample[1] = to_sample(s, 1, -0.5 * i_alpha + 0.5 * SQRT3 * i_beta + zero);
    job.sample[2] = to_sample(s, 2, -0.5 * i_alpha - 0.5 * SQRT3 * i_beta + zero);
    job.sample[VDC_CH] = to_sample(s, VDC_CH, vdc);
    job.sin_park = trig_encode($sin(park));
    job.cos_park = trig_encode($cos(park));
    job.sin_out = trig_encode($sin(out));
    job.cos_out = trig_encode($cos(out));
    job.omega = omega_encode(speed_pu / coef_value(s.prm[PRM_WSCALE]));
  endfunction

  // every quantity of the law inside the format with margin
  function automatic bit in_bounds(sid_ref_result_t r);
    return $sqrt(r.volt_d * r.volt_d + r.volt_q * r.volt_q) <= QUANTITY_BOUND &&
        $sqrt(r.norm_d * r.norm_d + r.norm_q * r.norm_q) <= QUANTITY_BOUND &&
        abs_real(r.next.integ_d) <= QUANTITY_BOUND && abs_real(r.next.integ_q) <= QUANTITY_BOUND;
  endfunction

  // references that put the unlimited voltage at a target, as a fraction of the dc link
  function automatic bit aim(ref sid_ref_job_t job, input sid_prm_words_t prm, real target_d,
                             real target_q);
    sid_ref_result_t probe;
    real error_d;
    real error_q;
    real ref_d;
    real ref_q;
    job.id_ref = '0;
    job.iq_ref = '0;
    probe = model.predict(job, prm);
    error_d =
        (target_d * probe.vdc_guarded - (probe.prop_d - coef_value(prm[PRM_KP_D]) * probe.error_d) -
         model.state[job.axis].integ_d) / coef_value(prm[PRM_KP_D]);
    error_q =
        (target_q * probe.vdc_guarded - (probe.prop_q - coef_value(prm[PRM_KP_Q]) * probe.error_q) -
         model.state[job.axis].integ_q) / coef_value(prm[PRM_KP_Q]);
    ref_d = probe.id + error_d;
    ref_q = probe.iq + error_q;
    if (ref_d < -1.0 || ref_d > 0.9999 || ref_q < -1.0 || ref_q > 0.9999) return 1'b0;
    job.id_ref = q15_encode(ref_d);
    job.iq_ref = q15_encode(ref_q);
    return in_bounds(model.predict(job, prm));
  endfunction

  // one random PI job on a random axis
  function automatic sid_ref_job_t draw_job(int unsigned axis);
    sid_ref_job_t job;
    real magnitude;
    real direction;
    real radius;
    real vdc;
    real vdc_min;
    real id;
    real iq;
    bit ok;
    axis_setup_t s;

    s = setup[axis];
    radius = prm_q15(s.prm[PRM_VLIMIT]);
    vdc_min = prm_q15(s.prm[PRM_VDC_MIN]);
    for (int attempt = 0; attempt < 100; attempt++) begin
      job = empty_job(axis);
      magnitude = $sqrt(uniform(0.0, 1.0));
      direction = uniform(0.0, TWO_PI);
      id = magnitude * $cos(direction);
      iq = magnitude * $sin(direction);
      vdc = chance(0.05) ? uniform(-0.2, vdc_min) : uniform(0.5, 1.2);
      operating_point(job, s, id, iq, uniform(0.0, 1.0), vdc, uniform(-1.2, 1.2));

      if (chance(0.04)) begin
        job.init = 1'b1;
        job.id_ref = q15_encode(uniform(-1.0, 0.99));
        job.iq_ref = q15_encode(uniform(-1.0, 0.99));
        ok = in_bounds(model.predict(job, s.prm));
      end else if (chance(0.04)) begin
        job.hold = 1'b1;
        job.id_ref = q15_encode(uniform(-1.0, 0.99));
        job.iq_ref = q15_encode(uniform(-1.0, 0.99));
        ok = in_bounds(model.predict(job, s.prm));
      end else begin
        if (chance(0.55)) magnitude = radius * 0.97 * $sqrt(uniform(0.0, 1.0));
        else magnitude = radius * uniform(1.03, 2.2);
        direction = uniform(0.0, TWO_PI);
        ok = aim(job, s.prm, magnitude * $cos(direction), magnitude * $sin(direction));
      end
      if (ok) return job;
    end
    $fatal(1, "no operating point inside the format for axis %0d", axis);
    return job;
  endfunction

  // directed tests

  // fixed parameter set with round values
  function automatic axis_setup_t plain_setup();
    axis_setup_t   s;
    sid_prm_mode_t mode;
    s.prm = '0;
    s.full_scale = 64'd1 << 23;
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      s.prm[PRM_GAIN0+c] = coef_encode(2.0 / real'(s.full_scale));
      s.gain[c] = coef_value(s.prm[PRM_GAIN0+c]);
      s.offset[c] = 0;
    end
    mode = '0;
    mode.law = LAW_PI;
    mode.ff_enable = 1'b1;
    s.prm[PRM_MODE] = sid_word_t'(mode);
    s.prm[PRM_VLIMIT] = q15_word(0.55);
    s.prm[PRM_KP_D] = coef_encode(1.0);
    s.prm[PRM_KI_D] = coef_encode(0.1);
    s.prm[PRM_KP_Q] = coef_encode(1.0);
    s.prm[PRM_KI_Q] = coef_encode(0.1);
    s.prm[PRM_KB] = coef_encode(0.5);
    s.prm[PRM_LD] = coef_encode(0.3);
    s.prm[PRM_LQ] = coef_encode(0.4);
    s.prm[PRM_PSI] = coef_encode(0.8);
    s.prm[PRM_WSCALE] = coef_encode(400.0e6 / 1000.0);
    s.prm[PRM_VDC_MIN] = q15_word(0.4);
    return s;
  endfunction

  function automatic sid_ref_job_t plain_job(int unsigned axis, axis_setup_t s, real id, real iq,
                                             real id_ref, real iq_ref, real vdc);
    sid_ref_job_t job;
    job = empty_job(axis);
    operating_point(job, s, id, iq, 0.125, vdc, 0.3);
    job.id_ref = q15_encode(id_ref);
    job.iq_ref = q15_encode(iq_ref);
    return job;
  endfunction

  task automatic test_after_reset();
    sid_ref_result_t result;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = plain_setup();
    apply_reset(4);
    run_job(plain_job(2, s, 0.2, -0.1, 0.0, 0.3, 1.0), s.prm, 0, result);
    report_directed("issue in the first cycle after reset", errors_before);
  endtask

  task automatic test_short_jobs();
    sid_ref_result_t result;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = plain_setup();
    run_job(plain_job(1, s, 0.1, 0.2, 0.0, 0.4, 0.9), s.prm, 1, result);
    job = plain_job(1, s, 0.5, 0.5, -0.5, 0.9, 0.9);
    job.kind = JOB_PREPARE;
    run_job(job, s.prm, 0, result);
    job.kind = JOB_CONTROL;
    for (int law = LAW_DEADBEAT; law <= LAW_HYST_LIM; law++) begin
      job.law = sid_law_e'(law);
      run_job(job, s.prm, 0, result);
    end
    run_job(plain_job(1, s, 0.1, 0.2, 0.0, 0.4, 0.9), s.prm, 2, result);
    report_directed("preparation and other-law jobs: 4 cycles, no output, state kept",
                    errors_before);
  endtask

  task automatic test_init();
    sid_ref_result_t result;
    sid_ref_result_t previous;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = plain_setup();
    s.prm[PRM_VLIMIT] = q15_word(0.9);
    for (int k = 0; k < 6; k++)
      run_job(plain_job(3, s, 0.1, 0.2, 0.05, 0.35, 1.0), s.prm, 0, previous);

    // changed error, same dc link: output equals the last applied voltage
    job = plain_job(3, s, -0.4, 0.6, 0.3, -0.2, 1.0);
    job.init = 1'b1;
    run_job(job, s.prm, 0, result);
    if (abs_real(result.vd - previous.vd) > 1.0e-9 || abs_real(result.vq - previous.vq) > 1.0e-9)
      fail("model: init output differs from the last applied voltage");
    if (q15_error(
            previous.vd, status_seen[3][2][15:0]
        ) > TOLERANCE_LSB || q15_error(
            previous.vq, status_seen[3][3][15:0]
        ) > TOLERANCE_LSB)
      fail("init job output is not the last applied voltage");

    // unchanged error afterwards moves the output by the integral step only
    run_job(plain_job(3, s, -0.4, 0.6, 0.3, -0.2, 1.0), s.prm, 0, result);

    // lower dc link: the preload is limited by the circle at the present voltage
    s.prm[PRM_VLIMIT] = q15_word(0.5);
    job = plain_job(3, s, 0.0, 0.0, 0.0, 0.0, 0.6);
    job.init = 1'b1;
    run_job(job, s.prm, 0, result);
    run_job(plain_job(3, s, 0.0, 0.0, 0.0, 0.0, 0.6), s.prm, 0, result);
    report_directed("init: bumpless preload from the last applied voltage", errors_before);
  endtask

  task automatic test_hold();
    sid_ref_result_t result;
    sid_ref_result_t applied;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = plain_setup();
    for (int k = 0; k < 4; k++)
      run_job(plain_job(0, s, 0.1, 0.1, 0.2, 0.5, 0.8), s.prm, 0, applied);
    for (int k = 0; k < 5; k++) begin
      job = plain_job(0, s, uniform(-0.8, 0.8), uniform(-0.8, 0.8), uniform(-0.9, 0.9),
                      uniform(-0.9, 0.9), 0.8);
      job.hold = 1'b1;
      run_job(job, s.prm, k % 2, result);
      if (q15_error(
              applied.vd, status_seen[0][2][15:0]
          ) > TOLERANCE_LSB || q15_error(
              applied.vq, status_seen[0][3][15:0]
          ) > TOLERANCE_LSB)
        fail("hold job does not reproduce the preload");
    end
    job = plain_job(0, s, 0.3, -0.3, 0.0, 0.0, 0.8);
    job.init = 1'b1;
    run_job(job, s.prm, 0, result);
    if (q15_error(
            applied.vd, status_seen[0][2][15:0]
        ) > TOLERANCE_LSB || q15_error(
            applied.vq, status_seen[0][3][15:0]
        ) > TOLERANCE_LSB)
      fail("init job after hold does not start from the last applied voltage");
    report_directed("hold: no reference, integrators and last voltage kept", errors_before);
  endtask

  // constant error into the circle, then reversed; returns saturated jobs after the reversal
  task automatic windup_run(real back_gain, int push, output int recovery);
    sid_ref_result_t result;
    axis_setup_t s;
    s = plain_setup();
    s.prm[PRM_KB] = coef_encode(back_gain);
    s.prm[PRM_KI_Q] = coef_encode(0.08);
    apply_reset(2);
    for (int k = 0; k < push; k++) begin
      run_job(plain_job(2, s, 0.0, 0.0, 0.0, 0.9, 1.0), s.prm, 0, result);
      if (!status_seen[2][6][0]) fail("saturated job without the limit flag");
    end
    recovery = -1;
    for (int k = 0; k < 30; k++) begin
      run_job(plain_job(2, s, 0.0, 0.3, 0.0, 0.0, 1.0), s.prm, 0, result);
      if (recovery < 0 && $signed(status_seen[2][3]) < 0.9 * 0.55 * Q15_SCALE) recovery = k;
    end
  endtask

  task automatic test_windup();
    int with_back;
    int without_back;
    int errors_before;
    errors_before = errors;
    windup_run(0.5, 40, with_back);
    windup_run(0.0, 15, without_back);
    $display(
        "anti-windup: jobs on the limit after the error reversal: %0d with Kb = 0.5, %0d with Kb = 0",
        with_back, without_back);
    if (with_back != 0) fail("back-calculation does not leave the limit at once");
    if (without_back <= with_back + 5) fail("no windup seen without back-calculation");
    report_directed("anti-windup over 40 saturated jobs", errors_before);
  endtask

  // inside the circle k is one, so the back-calculation gain must not change any output
  task automatic inside_run(real back_gain, output sid_q15_t volts[2][INSIDE_JOBS]);
    sid_ref_result_t result;
    axis_setup_t s;
    s = plain_setup();
    s.prm[PRM_KB] = coef_encode(back_gain);
    s.prm[PRM_VLIMIT] = q15_word(0.98);
    apply_reset(2);
    for (int k = 0; k < INSIDE_JOBS; k++) begin
      run_job(plain_job(0, s, 0.0, 0.0, 0.01, -0.01, 0.5), s.prm, 0, result);
      if (result.limited) fail("inside-circle run reached the limit");
      volts[0][k] = status_seen[0][2][15:0];
      volts[1][k] = status_seen[0][3][15:0];
    end
  endtask

  task automatic test_inside_circle();
    sid_q15_t with_back[2][INSIDE_JOBS];
    sid_q15_t without_back[2][INSIDE_JOBS];
    int difference;
    int first;
    int errors_before;
    errors_before = errors;
    inside_run(0.0, without_back);
    inside_run(0.5, with_back);
    difference = 0;
    first = -1;
    for (int k = 0; k < INSIDE_JOBS; k++) begin
      for (int x = 0; x < 2; x++) begin
        if (with_back[x][k] != without_back[x][k]) begin
          if (first < 0) first = k;
          if (int'(with_back[x][k]) - int'(without_back[x][k]) > difference)
            difference = int'(with_back[x][k]) - int'(without_back[x][k]);
          if (int'(without_back[x][k]) - int'(with_back[x][k]) > difference)
            difference = int'(without_back[x][k]) - int'(with_back[x][k]);
        end
      end
    end
    $display(
        "inside the circle, Kb = 0.5 against Kb = 0: outputs differ by up to %0d LSB, first at job %0d",
        difference, first);
    if (difference != 0) fail("back-calculation moves the integrators while the limit is inactive");
    report_directed($sformatf("%0d jobs inside the circle, back-calculation idle", INSIDE_JOBS),
                    errors_before);
  endtask

  // an issue while busy is high is ignored, done cycle included
  task automatic stray_run(real rate, bit at_done, string name);
    sid_ref_result_t result;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = plain_setup();
    stray_issues = 0;
    stray_rate = rate;
    stray_at_done = at_done;
    for (int k = 0; k < 12; k++) begin
      run_job(plain_job(
              k % NUM_AXES,
              s,
              uniform(
                  -0.5, 0.5
              ),
              uniform(
                  -0.5, 0.5
              ),
              uniform(
                  -0.5, 0.5
              ),
              uniform(
                  -0.5, 0.5
              ),
              0.9
              ), s.prm, 0, result);
    end
    stray_rate = 0.0;
    stray_at_done = 1'b0;
    report_directed($sformatf("%s (%0d stray issues)", name, stray_issues), errors_before);
    apply_reset(2);
  endtask

  task automatic test_stray_issue();
    stray_run(0.1, 1'b0, "issue while busy ignored, cycles before done");
    stray_run(0.0, 1'b1, "issue while busy ignored, done cycle");
  endtask

  task automatic test_guard();
    sid_ref_result_t result;
    axis_setup_t s;
    int errors_before;
    real values[5] = '{0.2, -0.3, 0.0, 0.399, 0.41};
    errors_before = errors;
    s = plain_setup();
    foreach (values[k]) begin
      run_job(plain_job(1, s, 0.2, 0.3, 0.1, 0.5, values[k]), s.prm, 0, result);
      if (status_seen[1][6][1] !== (values[k] < 0.4)) fail("guard flag");
    end
    report_directed("dc-link guard", errors_before);
  endtask

  task automatic test_current_saturation();
    sid_ref_result_t result;
    axis_setup_t s;
    int errors_before;
    errors_before = errors;
    s = plain_setup();
    run_job(plain_job(0, s, 1.2, -1.2, 0.5, -0.5, 1.0), s.prm, 0, result);
    if (status_seen[0][0][15:0] !== 16'sd32767 || status_seen[0][1][15:0] !== -16'sd32768)
      fail("currents beyond one are not saturated in Q1.15");
    report_directed("currents beyond one saturate", errors_before);
  endtask

  task automatic test_reset_in_job();
    sid_ref_result_t result;
    sid_ref_job_t job;
    axis_setup_t s;
    int errors_before;
    int points[6] = '{1, 2, 40, PI_VREF - 1, PI_VREF, PI_LAST - 1};
    errors_before = errors;
    s = plain_setup();
    foreach (points[k]) begin
      for (int j = 0; j < 3; j++)
      run_job(plain_job(j, s, 0.2, 0.1, 0.4, 0.6, 0.9), s.prm, 0, result);

      // issue, then reset asserted in cycle points[k]
      request = 1'b1;
      job = plain_job(k % NUM_AXES, s, 0.1, 0.1, 0.5, 0.5, 0.9);
      drive_job(job);
      for (int r = 1; r < points[k]; r++) begin
        tick();
        scramble_job();
        if (r == PRM_FIRST_READ) cfg_bus.prm[job.axis] = s.prm;
        if (vref_bus.valid !== '0 && r != PI_VREF) fail("vref.valid before the reset");
      end
      tick();
      scramble_job();
      request = 1'b0;
      apply_reset(1 + k % 3);

      // state cleared: an init job starts from zero volts
      job = plain_job(k % NUM_AXES, s, 0.4, -0.2, 0.1, 0.2, 0.9);
      job.init = 1'b1;
      run_job(job, s.prm, 0, result);
      if (q15_error(
              0.0, status_seen[k%NUM_AXES][2][15:0]
          ) > TOLERANCE_LSB || q15_error(
              0.0, status_seen[k%NUM_AXES][3][15:0]
          ) > TOLERANCE_LSB)
        fail("voltage state not cleared by reset");
      if (status_seen[k%NUM_AXES][7] !== 32'd1) fail("job count not cleared by reset");
    end
    report_directed("core reset in mid-job", errors_before);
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
    foreach (vref_cycles[k])
      if (vref_cycles[k] != 0)
        $display("cycles from issue to vref.valid: %0d in %0d PI jobs", k, vref_cycles[k]);
    foreach (done_cycles[k])
      if (done_cycles[k] != 0)
        $display("cycles from issue to done: %0d in %0d PI jobs", k, done_cycles[k]);
    $display("timing errors %0d, accuracy errors %0d, other errors %0d", timing_reports,
             accuracy_reports, reports);
    $display(
        "PI jobs checked %0d: %0d on the voltage circle, %0d inside it, %0d guarded, %0d init, %0d hold; %0d preparation or other-law jobs",
        checked_jobs, limited_jobs, unlimited_jobs, guarded_jobs, init_jobs, hold_jobs,
        prepare_jobs);
    $display("flag checks waived at a threshold: %0d", flag_skips);
    $display("random PI jobs: %0d on the voltage circle, %0d inside it", random_limited,
             random_unlimited);
    foreach (random_max_error[k])
      $display(
          "random PI jobs: %s max error %.3f LSB, %0d over %.0f LSB",
          field_name[k],
          random_max_error[k],
          random_over_count[k],
          TOLERANCE_LSB
      );
    foreach (max_error[k])
      $display(
          "all tests: %s max error %.3f LSB, %0d over %.0f LSB",
          field_name[k],
          max_error[k],
          over_count[k],
          TOLERANCE_LSB
      );
  endtask

  // random jobs

  task automatic test_random();
    sid_ref_result_t result;
    sid_ref_job_t job;
    int unsigned axis;
    int errors_before;
    int limited_before;
    int unlimited_before;
    errors_before = errors;
    limited_before = limited_jobs;
    unlimited_before = unlimited_jobs;
    apply_reset(3);
    foreach (setup[a]) setup[a] = draw_setup();
    for (int n = 0; n < RANDOM_JOBS; n++) begin
      axis = $urandom_range(NUM_AXES - 1);
      if (chance(0.02)) setup[axis] = draw_setup();
      if (chance(0.05)) begin
        job = empty_job($urandom_range(NUM_AXES - 1));
        job.kind = JOB_PREPARE;
        run_job(job, setup[job.axis].prm, $urandom_range(2), result);
      end
      job = draw_job(axis);
      run_job(job, setup[axis].prm, chance(0.3) ? 0 : $urandom_range(1, 3), result);
    end
    random_max_error = test_max_error;
    random_over_count = test_over_count;
    random_limited = limited_jobs - limited_before;
    random_unlimited = unlimited_jobs - unlimited_before;
    report_directed($sformatf("%0d random PI jobs", RANDOM_JOBS), errors_before);
  endtask

  initial begin
    int seed;
    int unsigned discard;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    discard = $urandom(seed);
    model = new();
    errors = 0;
    reports = 0;
    accuracy_reports = 0;
    timing_reports = 0;
    timing_mark = 0;
    accuracy_mark = 0;
    other_mark = 0;
    foreach (vref_cycles[k]) vref_cycles[k] = 0;
    foreach (done_cycles[k]) done_cycles[k] = 0;
    cycle = 0;
    request = 1'b0;
    busy_last = 1'b0;
    stray_issues = 0;
    stray_rate = 0.0;
    foreach (max_error[k]) max_error[k] = 0.0;
    foreach (test_max_error[k]) test_max_error[k] = 0.0;
    foreach (test_over_count[k]) test_over_count[k] = 0;
    foreach (over_count[k]) over_count[k] = 0;
    foreach (status_seen[a, w]) status_seen[a][w] = '0;
    pm_bus.isolate_dp = 1'b1;
    switch_bus.ontime_valid = '0;
    foreach (cfg_bus.cfg[a]) cfg_bus.cfg[a] = '0;
    foreach (cfg_bus.prm[a]) cfg_bus.prm[a] = '0;
    scramble_job();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);

    test_after_reset();
    test_short_jobs();
    test_init();
    test_hold();
    test_windup();
    test_inside_circle();
    test_guard();
    test_current_saturation();
    test_reset_in_job();
    test_random();
    report_summary();
    test_stray_issue();

    if (errors == 0) begin
      $display("TEST PASSED tb_dp");
    end else begin
      $display("TEST FAILED tb_dp");
      $error("%0d errors", errors);
      $fatal(1, "tb_dp failed");
    end
    $finish;
  end

endmodule
