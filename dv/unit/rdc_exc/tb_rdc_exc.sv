module tb_rdc_exc;
  import sid_pkg::*;

  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam logic [RES_AMPL_W-1:0] AMPL_CLAMP = 16'h6666;
  localparam real FULL_SCALE = 32768.0;
  localparam real PI = 3.14159265358979;

  // Sinc3 of the bit stream against sinc3 of the ideal values one tick earlier (the signal
  // transfer of a second-order loop is one tick of delay). The difference is the filtered noise
  // (1 - z^-1)^2 E plus the value error. The filter times (1 - z^-1)^2 has an l1 norm of 4 / R^2,
  // and the quantizer error E stays below 13 of full scale for every amplitude up to the clamp
  // (the quantizer input of an ideal second-order loop peaks near 10 at 0.8), so the noise part
  // is below 52 / R^2. The value error is at most 2^-9.
  localparam int DECIMATION = 256;
  localparam real MEAN_TOLERANCE = 52.0 / (DECIMATION * DECIMATION) + 1.0 / 512.0;

  typedef struct {
    int res;
    longint cycle;
    logic positive;
  } stamp_t;

  typedef struct {
    int res;
    longint cycle;
    logic [31:0] stamp;
    logic positive;
    logic old_set;
  } mark_t;

  logic clk;
  longint cycle;
  int errors;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(input string text);
    errors++;
    if (errors < 40) $error("cycle %0d: %s", cycle, text);
  endtask

  // requests from the test tasks, taken at the next clock edge
  logic tb_rst_n;
  logic [NUM_RES-1:0] tb_res_on;
  logic [RES_AMPL_W-1:0] tb_ampl;
  logic [DIV_W-1:0] tb_div;
  int tb_commit_count;
  logic [RES_PERIOD_W-1:0] tb_period_shadow;
  sid_word_t tb_set_shadow[NUM_RES];

  // environment registers: resets, host, bank divider and the resolver domain's clock gate
  logic rst_n;
  logic [NUM_RES-1:0] res_on;
  logic [RES_AMPL_W-1:0] ampl;
  logic [RES_PERIOD_W-1:0] period;
  logic [RES_PERIOD_W-1:0] period_shadow;
  sid_word_t set_active[NUM_RES];
  sid_word_t set_shadow[NUM_RES];
  logic pending;
  int commit_taken;
  logic [DIV_W-1:0] div;
  int div_count;
  logic tick;
  logic en_q;
  logic en;
  logic clk_res;

  logic apply;
  logic running;
  logic [31:0] time_now;
  logic [NUM_RES-1:0] mark;
  logic [31:0] mark_stamp[NUM_RES];
  logic [NUM_RES-1:0] mark_positive;
  logic exc;
  logic exc_en;

  always @(posedge clk) begin
    cycle  <= cycle + 1;
    rst_n  <= tb_rst_n;
    res_on <= tb_res_on;
    ampl   <= tb_ampl;

    // the power manager's enable register, set by reset
    en_q   <= !rst_n || (res_on != '0);

    if (!rst_n || (div_count == int'(div) - 1)) begin
      div_count <= 0;
      div <= tb_div;
    end else begin
      div_count <= div_count + 1;
    end

    // the running excitation applies a commit, the host applies it while no resolver is on
    if (apply || (pending && (res_on == '0))) begin
      period <= period_shadow;
      set_active <= set_shadow;
      pending <= 1'b0;
    end else if (tb_commit_count != commit_taken) begin
      period_shadow <= tb_period_shadow;
      set_shadow <= tb_set_shadow;
      pending <= 1'b1;
      commit_taken <= tb_commit_count;
    end
  end

  assign tick = div_count == 0;
  assign en   = en_q || !rst_n;

  sid_clock_gate u_gate (
      .clk_i(clk),
      .en_i(en),
      .test_en_i(1'b0),
      .clk_o(clk_res)
  );

  sid_rdc_exc u_dut (
      .clk_i(clk_res),
      .rst_ni(rst_n),
      .res_on_i(res_on),
      .tick_i(tick),
      .div_i(div),
      .ampl_i(ampl),
      .period_i(period),
      .period_shadow_i(period_shadow),
      .set_i(set_active),
      .set_shadow_i(set_shadow),
      .commit_pending_i(pending),
      .apply_o(apply),
      .running_o(running),
      .time_o(time_now),
      .mark_o(mark),
      .mark_stamp_o(mark_stamp),
      .mark_positive_o(mark_positive),
      .exc_o(exc),
      .exc_en_o(exc_en)
  );

  // reference model of the specification, one step per cycle at the falling edge
  logic model_valid;
  logic m_running;
  longint m_x;
  logic [31:0] m_time;
  logic m_apply_prev;
  logic m_exc_prev;
  logic m_exc_free;
  logic m_exc_zero;
  stamp_t m_stamps[$];
  mark_t m_marks[$];
  longint m_apply_cycle;
  int marks_seen[NUM_RES];
  int marks_old_set;
  int stamps_skipped;
  int applies_seen;
  int apply_period_check;
  longint running_cycles;

  // bit stream of the current segment and the ideal value at each tick
  real seg_bits[$];
  real seg_ideal[$];
  logic bit_due;
  real mean_error_max;
  int mean_points;
  real value_error_max;
  longint value_points;
  int ampl_settle;
  logic [RES_AMPL_W-1:0] ampl_seen;

  function automatic int osr_of(input sid_word_t word);
    return int'(word[RES_SET_OSR_LSB+:9]);
  endfunction

  function automatic int delay_of(input sid_word_t word);
    return int'(word[RES_SET_DELAY_LSB+:RES_DELAY_W]);
  endfunction

  function automatic real ideal_value(input longint x, input longint p);
    real amplitude;
    amplitude = real'((ampl > AMPL_CLAMP) ? AMPL_CLAMP : ampl) / FULL_SCALE;
    return amplitude * $sin(2.0 * PI * real'(x) / real'(p));
  endfunction

  function automatic logic mark_pending_after(input int r, input longint now);
    foreach (m_marks[i]) begin
      if (m_marks[i].res == r && m_marks[i].cycle > now) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic model_cycle();
    longint p;
    logic apply_exp;
    logic peak_positive;
    logic peak_negative;
    logic [NUM_RES-1:0] mark_exp;
    logic [31:0] stamp_exp[NUM_RES];
    logic [NUM_RES-1:0] positive_exp;
    logic clocked;
    stamp_t kept_stamps[$];
    mark_t kept_marks[$];

    p = longint'(period);
    clocked = en;
    if (bit_due) begin
      seg_bits.push_back(exc ? 1.0 : -1.0);
      bit_due = 1'b0;
    end

    // outputs of this cycle
    apply_exp = m_running && (m_x == p / 4) && pending && !m_apply_prev;
    if (!model_valid) begin
      if (clocked && !rst_n) model_reset();
      return;
    end
    if (running !== m_running) fail($sformatf("running %b, expected %b", running, m_running));
    if (exc_en !== m_running) fail($sformatf("exc_en %b, expected %b", exc_en, m_running));
    if (time_now !== m_time) fail($sformatf("time %0d, expected %0d", time_now, m_time));
    if (apply !== apply_exp) begin
      fail($sformatf("apply %b, expected %b (X %0d, P %0d)", apply, apply_exp, m_x, p));
    end
    if (m_exc_zero && exc !== 1'b0) fail("excitation bit not 0 while stopped");
    if (!m_exc_zero && !m_exc_free && exc !== m_exc_prev) fail("excitation bit changed off a tick");
    if (!m_running && exc !== 1'b0) fail("excitation bit while not running");
    // the excitation value against AMPL x sin(2 pi X / P), at most 2^-9 of full scale apart
    if (m_running && ampl_settle == 0) begin
      real error;
      error = real'(u_dut.value_q) / FULL_SCALE - ideal_value(m_x, p);
      if (error < 0.0) error = -error;
      if (error > value_error_max) value_error_max = error;
      if (error > 1.0 / 512.0) begin
        fail($sformatf(
             "excitation value %0d, expected %f (X %0d, P %0d)",
             u_dut.value_q,
             ideal_value(
                 m_x, p
             ) * FULL_SCALE,
             m_x,
             p
             ));
      end
      value_points++;
    end
    if (ampl != ampl_seen) ampl_settle = 8;
    else if (ampl_settle > 0) ampl_settle--;
    ampl_seen = ampl;

    if (apply_exp) begin
      if (applies_seen > 0 && m_apply_cycle >= 0 && apply_period_check > 0) begin
        if (cycle - m_apply_cycle != apply_period_check + 1) begin
          fail($sformatf(
               "apply %0d cycles after the last, expected %0d",
               cycle - m_apply_cycle,
               apply_period_check + 1
               ));
        end
        apply_period_check = 0;
      end
      applies_seen++;
      m_apply_cycle = cycle;
    end

    // peaks take stamps, stamps place marks
    peak_positive = m_running && (m_x == p / 4) && !apply_exp;
    peak_negative = m_running && (m_x == p / 4 + p / 2);
    if (peak_positive || peak_negative) begin
      for (int r = 0; r < NUM_RES; r++) begin
        if (res_on[r]) begin
          m_stamps.push_back('{res: r, cycle: cycle + delay_of(set_active[r]),
                             positive: peak_positive});
        end
      end
    end
    foreach (m_stamps[i]) begin
      if (m_stamps[i].cycle == cycle && res_on[m_stamps[i].res]) begin
        int r;
        longint group;
        r = m_stamps[i].res;
        group = (3 * longint'(osr_of(set_active[r])) * longint'(div)) / 2;
        if (mark_pending_after(r, cycle)) begin
          stamps_skipped++;
        end else begin
          m_marks.push_back('{res: r, cycle: cycle + group, stamp: m_time,
                            positive: m_stamps[i].positive, old_set: 1'b0});
        end
      end else if (m_stamps[i].cycle > cycle) begin
        kept_stamps.push_back(m_stamps[i]);
      end
    end
    m_stamps = kept_stamps;

    mark_exp = '0;
    foreach (m_marks[i]) begin
      if (m_marks[i].cycle == cycle) begin
        mark_exp[m_marks[i].res] = 1'b1;
        stamp_exp[m_marks[i].res] = m_marks[i].stamp;
        positive_exp[m_marks[i].res] = m_marks[i].positive;
        if (m_marks[i].old_set) marks_old_set++;
      end else begin
        kept_marks.push_back(m_marks[i]);
      end
    end
    m_marks = kept_marks;
    if (mark !== mark_exp) fail($sformatf("mark %b, expected %b", mark, mark_exp));
    for (int r = 0; r < NUM_RES; r++) begin
      if (mark_exp[r] && mark[r]) begin
        marks_seen[r]++;
        if (mark_stamp[r] !== stamp_exp[r]) begin
          fail($sformatf("resolver %0d: stamp %0d, expected %0d", r, mark_stamp[r], stamp_exp[r]));
        end
        if (mark_positive[r] !== positive_exp[r]) begin
          fail($sformatf(
               "resolver %0d: positive %b, expected %b", r, mark_positive[r], positive_exp[r]));
        end
      end
    end

    // every stamp and mark still due at an apply belongs to the old set
    if (apply_exp) begin
      foreach (m_marks[i]) m_marks[i].old_set = 1'b1;
    end

    // the edge at the end of this cycle
    m_exc_prev = exc;
    m_exc_free = 1'b0;
    m_exc_zero = 1'b0;
    if (!clocked) return;
    if (!rst_n) begin
      model_reset();
      return;
    end
    m_time = m_time + 1;
    if (m_running) running_cycles++;
    if (m_running && tick) begin
      m_exc_free = 1'b1;
      bit_due = 1'b1;
      seg_ideal.push_back(ideal_value(m_x, p));
    end
    for (int r = 0; r < NUM_RES; r++) begin
      if (!res_on[r]) begin
        kept_stamps.delete();
        foreach (m_stamps[i]) if (m_stamps[i].res != r) kept_stamps.push_back(m_stamps[i]);
        m_stamps = kept_stamps;
        kept_marks.delete();
        foreach (m_marks[i]) if (m_marks[i].res != r) kept_marks.push_back(m_marks[i]);
        m_marks = kept_marks;
      end
    end
    if (res_on == '0) begin
      m_exc_zero = 1'b1;
      m_exc_free = 1'b0;
      bit_due = 1'b0;
      if (seg_ideal.size() > seg_bits.size()) void'(seg_ideal.pop_back());
      end_segment();
    end
    m_apply_prev = apply_exp;
    if (!m_running) m_x = 0;
    else if (apply_exp) m_x = longint'(period_shadow) / 4;
    else if (m_x == p - 1) m_x = 0;
    else m_x++;
    m_running = res_on != '0;
  endtask

  task automatic model_reset();
    m_running = 1'b0;
    m_x = 0;
    m_time = '0;
    m_apply_prev = 1'b0;
    m_exc_prev = 1'b0;
    m_exc_free = 1'b0;
    m_exc_zero = 1'b1;
    m_apply_cycle = -1;
    bit_due = 1'b0;
    m_stamps.delete();
    m_marks.delete();
    model_valid = 1'b1;
    end_segment();
  endtask

  // sinc3 of both sequences, compared wherever the filter is full
  task automatic end_segment();
    real stage_bits [3][$];
    real stage_ideal[3][$];
    int  length;
    length = (seg_bits.size() < seg_ideal.size()) ? seg_bits.size() : seg_ideal.size();
    if (length > 3 * DECIMATION + 1) begin
      real sum_bits [3];
      real sum_ideal[3];
      real out_bits [$];
      real out_ideal[$];
      real in_bits  [$];
      real in_ideal [$];
      for (int n = 1; n < length; n++) begin
        in_bits.push_back(seg_bits[n]);
        in_ideal.push_back(seg_ideal[n-1]);
      end
      out_bits  = in_bits;
      out_ideal = in_ideal;
      for (int stage = 0; stage < 3; stage++) begin
        real next_bits [$];
        real next_ideal[$];
        sum_bits[stage]  = 0.0;
        sum_ideal[stage] = 0.0;
        foreach (out_bits[n]) begin
          sum_bits[stage] += out_bits[n];
          sum_ideal[stage] += out_ideal[n];
          if (n >= DECIMATION) begin
            sum_bits[stage] -= out_bits[n-DECIMATION];
            sum_ideal[stage] -= out_ideal[n-DECIMATION];
          end
          next_bits.push_back(sum_bits[stage] / DECIMATION);
          next_ideal.push_back(sum_ideal[stage] / DECIMATION);
        end
        out_bits  = next_bits;
        out_ideal = next_ideal;
      end
      for (int n = 3 * DECIMATION; n < out_bits.size(); n++) begin
        real difference;
        difference = out_bits[n] - out_ideal[n];
        if (difference < 0.0) difference = -difference;
        if (difference > mean_error_max) mean_error_max = difference;
        if (difference > MEAN_TOLERANCE) begin
          fail($sformatf(
               "bit stream mean %f, expected %f at tick %0d of the segment",
               out_bits[n],
               out_ideal[n],
               n
               ));
          break;
        end
        mean_points++;
      end
    end
    seg_bits.delete();
    seg_ideal.delete();
  endtask

  always @(negedge clk) begin
    model_cycle();
  end

  task automatic wait_cycles(input longint count);
    repeat (count) @(negedge clk);
  endtask

  function automatic sid_word_t set_word(input int osr, input int delay);
    sid_word_t word;
    word = '0;
    word[RES_SET_OSR_LSB+:9] = 9'(osr);
    word[RES_SET_DELAY_LSB+:RES_DELAY_W] = RES_DELAY_W'(delay);
    return word;
  endfunction

  task automatic commit(input int new_period);
    tb_period_shadow = RES_PERIOD_W'(new_period);
    tb_commit_count++;
    wait_cycles(2);
  endtask

  task automatic wait_applied();
    int limit;
    limit = 0;
    while ((pending || tb_commit_count != commit_taken) && limit < 200_000) begin
      wait_cycles(1);
      limit++;
    end
    if (limit >= 200_000) fail("commit never applied");
  endtask

  task automatic core_reset(input int length);
    tb_rst_n = 1'b0;
    wait_cycles(length);
    tb_rst_n = 1'b1;
    wait_cycles(1);
  endtask

  task automatic set_divider(input int value);
    tb_div = DIV_W'(value);
  endtask

  task automatic run_periods(input real count);
    wait_cycles(longint'(count * real'(period)));
  endtask

  task automatic all_off();
    tb_res_on = '0;
    wait_cycles(6);
    if (exc_en !== 1'b0 || exc !== 1'b0) fail("pins not 0 with every resolver off");
  endtask

  // marks for several sets, dividers and resolvers on and off
  task automatic test_marks();
    int marks_before;
    set_divider(20);
    for (int r = 0; r < NUM_RES; r++) tb_set_shadow[r] = set_word(16 + 30 * r, 700 * r);
    commit(40000);
    wait_applied();
    tb_res_on = 8'b0000_0111;
    run_periods(1.3);

    // a resolver joins in the middle of a period, another leaves
    tb_res_on = 8'b0001_1101;
    run_periods(1.1);

    // a new divider changes the group delay from the next stamp on
    set_divider(25);
    run_periods(0.7);
    set_divider(16);
    run_periods(1.0);
    all_off();

    // the extremes of the ranges at 20 kHz: D of 0 and P/4 - 1, OSR of 16 and 256
    set_divider(25);
    tb_set_shadow[0] = set_word(16, 0);
    tb_set_shadow[1] = set_word(256, 0);
    tb_set_shadow[2] = set_word(256, 4999);
    tb_set_shadow[3] = set_word(16, 4999);
    tb_set_shadow[6] = set_word(125, 1234);
    tb_set_shadow[7] = set_word(250, 17);
    commit(20000);
    wait_applied();
    tb_res_on = 8'b1100_1111;
    run_periods(2.2);

    // every divider step at 5 kHz
    all_off();
    for (int r = 0; r < NUM_RES; r++) tb_set_shadow[r] = set_word(250 - 29 * r, 19999 - 2500 * r);
    commit(80000);
    wait_applied();
    tb_res_on = '1;
    marks_before = marks_seen[0];
    for (int d = 16; d <= 40; d += 8) begin
      set_divider(d);
      run_periods(0.45);
    end
    if (marks_seen[0] - marks_before < 3) fail("too few marks at 5 kHz");
    all_off();
  endtask

  // applies while running, with stamps and marks on both sides of the apply
  task automatic test_apply();
    int applies_before;
    int old_before;
    int skipped_before;
    set_divider(16);
    for (int r = 0; r < NUM_RES; r++) tb_set_shadow[r] = set_word(200, 4000 + r);
    commit(20000);
    wait_applied();
    tb_res_on = 8'b0011_0011;
    run_periods(1.6);

    // G = 4800 and D = 4999: the mark of the negative peak before the apply comes after it
    applies_before = applies_seen;
    old_before = marks_old_set;
    tb_set_shadow[0] = set_word(200, 4999);
    tb_set_shadow[1] = set_word(250, 4999);
    commit(20000);
    wait_applied();
    run_periods(0.7);
    tb_set_shadow[0] = set_word(100, 4000);
    tb_set_shadow[1] = set_word(40, 4998);
    tb_set_shadow[4] = set_word(64, 10);
    commit(40000);
    wait_applied();
    run_periods(1.2);
    if (applies_seen != applies_before + 2) fail("apply count");
    if (marks_old_set == old_before) fail("no mark of the old set after an apply");

    // a commit just after an apply waits a whole period of the new set
    commit(40002);
    wait_applied();
    apply_period_check = 40002;
    commit(20002);
    wait_applied();
    if (apply_period_check != 0) fail("apply period not checked");
    apply_period_check = 20002;
    commit(80000);
    wait_applied();
    if (apply_period_check != 0) fail("apply period not checked");
    run_periods(0.8);

    // a commit that changes nothing still waits for the peak
    commit(80000);
    wait_applied();
    run_periods(0.6);

    // a shorter D after the apply brings the next stamp before the old mark, which is kept
    skipped_before = stamps_skipped;
    for (int r = 0; r < NUM_RES; r++) tb_set_shadow[r] = set_word(256, 4999);
    set_divider(25);
    commit(20000);
    wait_applied();
    run_periods(1.1);
    for (int r = 0; r < NUM_RES; r++) tb_set_shadow[r] = set_word(256, 0);
    commit(20000);
    wait_applied();
    run_periods(1.2);
    if (stamps_skipped == skipped_before) fail("no stamp met a pending mark");
    all_off();

    // a commit while stopped is applied by the host, the run starts on the new set
    for (int r = 0; r < NUM_RES; r++) tb_set_shadow[r] = set_word(32, 100 * r);
    set_divider(20);
    commit(30000);
    wait_applied();
    tb_res_on = 8'b1000_0001;
    run_periods(1.3);
    all_off();
  endtask

  // pins during reset, after the last resolver turns off and across short gaps
  task automatic test_pins();
    set_divider(16);
    for (int r = 0; r < NUM_RES; r++) tb_set_shadow[r] = set_word(100, 50 * r);
    commit(20000);
    wait_applied();
    tb_ampl = 16'h4000;
    wait_cycles(20);
    if (exc_en !== 1'b0 || exc !== 1'b0) fail("pins not 0 before any resolver is on");
    tb_res_on = 8'b0000_0100;
    wait_cycles(7000);
    if (exc_en !== 1'b1) fail("excitation not running");

    // core reset with a resolver on: stopped from the first reset edge, restarts with X = 0
    core_reset(5);
    wait_cycles(8000);
    tb_rst_n = 1'b0;
    wait_cycles(1);
    tb_rst_n = 1'b1;
    wait_cycles(12000);

    // off for a single cycle
    tb_res_on = '0;
    wait_cycles(1);
    tb_res_on = 8'b0000_0100;
    wait_cycles(9000);

    // off for two cycles, the clock is gated in between
    tb_res_on = '0;
    wait_cycles(2);
    tb_res_on = 8'b0010_0000;
    wait_cycles(15000);
    tb_res_on = 8'b0010_0001;
    wait_cycles(100);
    tb_res_on = 8'b0000_0001;
    wait_cycles(11000);
    all_off();
    wait_cycles(500);

    // reset while stopped
    core_reset(3);
    wait_cycles(50);
    if (exc_en !== 1'b0 || exc !== 1'b0) fail("pins not 0 after a reset while stopped");
  endtask

  // mean of the bit stream for several amplitudes, periods and dividers
  task automatic test_mean();
    int points_before;
    points_before = mean_points;
    for (int r = 0; r < NUM_RES; r++) tb_set_shadow[r] = set_word(100, 0);

    set_divider(16);
    commit(20000);
    wait_applied();
    tb_ampl   = 16'h4000;
    tb_res_on = 8'b0000_0001;
    run_periods(3.0);
    all_off();

    tb_ampl   = 16'h6666;
    tb_res_on = 8'b0000_0001;
    run_periods(3.0);
    all_off();

    // above the clamp: the excitation is 0.8 of full scale and the loop stays stable
    tb_ampl   = 16'hFFFF;
    tb_res_on = 8'b0000_0001;
    run_periods(8.0);
    all_off();

    set_divider(40);
    commit(80000);
    wait_applied();
    tb_ampl   = 16'h7FFF;
    tb_res_on = 8'b0000_0001;
    run_periods(2.5);
    all_off();

    set_divider(25);
    commit(20002);
    wait_applied();
    tb_ampl   = 16'h0100;
    tb_res_on = 8'b0000_0001;
    run_periods(2.0);
    all_off();

    tb_ampl   = 16'h0000;
    tb_res_on = 8'b0000_0001;
    run_periods(1.5);
    all_off();

    // a clamped excitation through an apply to a shorter period
    set_divider(16);
    tb_ampl = 16'hFFFF;
    commit(40000);
    wait_applied();
    tb_res_on = 8'b0000_0001;
    run_periods(1.3);
    commit(20000);
    wait_applied();
    run_periods(3.0);
    commit(20002);
    wait_applied();
    run_periods(1.2);
    commit(40002);
    wait_applied();
    run_periods(1.2);
    all_off();
    if (mean_points - points_before < 1000) fail("too few filtered points");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    model_valid = 1'b0;
    m_running = 1'b0;
    m_x = 0;
    m_time = '0;
    m_apply_prev = 1'b0;
    m_exc_prev = 1'b0;
    m_exc_free = 1'b0;
    m_exc_zero = 1'b1;
    bit_due = 1'b0;
    mean_error_max = 0.0;
    mean_points = 0;
    value_error_max = 0.0;
    value_points = 0;
    ampl_settle = 0;
    ampl_seen = '0;
    marks_old_set = 0;
    stamps_skipped = 0;
    applies_seen = 0;
    apply_period_check = 0;
    m_apply_cycle = -1;
    running_cycles = 0;
    foreach (marks_seen[r]) marks_seen[r] = 0;

    // host reset values
    tb_rst_n = 1'b0;
    tb_res_on = '0;
    tb_ampl = '0;
    tb_div = DIV_W'(20);
    tb_commit_count = 0;
    tb_period_shadow = RES_PERIOD_W'(RES_PERIOD_RESET);
    for (int r = 0; r < NUM_RES; r++) tb_set_shadow[r] = RES_SET_RESET;
    commit_taken = 0;
    pending = 1'b0;
    period = RES_PERIOD_W'(RES_PERIOD_RESET);
    period_shadow = RES_PERIOD_W'(RES_PERIOD_RESET);
    for (int r = 0; r < NUM_RES; r++) begin
      set_active[r] = RES_SET_RESET;
      set_shadow[r] = RES_SET_RESET;
    end
    div_count = 0;
    div = DIV_W'(20);
    en_q = 1'b1;
    rst_n = 1'b0;
    res_on = '0;
    ampl = '0;

    wait_cycles(4);
    tb_rst_n = 1'b1;
    wait_cycles(2);
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";

    if (test_name == "rdc_exc_marks" || test_name == "all") test_marks();
    if (test_name == "rdc_exc_apply" || test_name == "all") test_apply();
    if (test_name == "rdc_exc_pins" || test_name == "all") test_pins();
    if (test_name == "rdc_exc_mean" || test_name == "all") test_mean();
    wait_cycles(10);

    if (running_cycles == 0) fail("the excitation never ran");
    $display("%s: marks per resolver %p, %0d of the old set, %0d skipped, %0d applies", test_name,
             marks_seen, marks_old_set, stamps_skipped, applies_seen);
    $display("%s: %0d filtered points, largest mean error %f (tolerance %f)", test_name,
             mean_points, mean_error_max, MEAN_TOLERANCE);
    $display("%s: %0d values, largest value error %f of full scale", test_name, value_points,
             value_error_max);
    if (errors == 0) begin
      $display("TEST PASSED tb_rdc_exc %s", test_name);
    end else begin
      $display("TEST FAILED tb_rdc_exc %s (%0d errors)", test_name, errors);
      $error("tb_rdc_exc failed");
    end
    $finish;
  end

  initial begin
    wait (cycle >= WATCHDOG_CYCLES);
    $display("TEST FAILED tb_rdc_exc (watchdog at cycle %0d)", cycle);
    $error("watchdog");
    $finish;
  end

endmodule
