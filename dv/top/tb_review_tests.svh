// gates of axis 0 checked in every cycle against one pattern
bit gate_watch_on = 1'b0;
logic [5:0] gate_watch_value = '0;
int gate_watch_bad = 0;
longint gate_watch_first = -1;

// first cycle with any gate of axis 0 on, from a mark on
bit gate_on_armed = 1'b0;
longint gate_on_first = -1;

// last change of the encoder model's count on axis 0
longint enc_last_count = 0;
longint enc_change_cycle = 0;

always @(posedge clk) begin
  if (gate_watch_on && gate[5:0] !== gate_watch_value) begin
    if (gate_watch_bad == 0) gate_watch_first = cycle;
    gate_watch_bad++;
  end
  if (gate_on_armed && gate_on_first < 0 && gate[5:0] != 6'b0) gate_on_first = cycle;
end

always @(posedge clk) begin
  longint count;
  enc_count(0, count);
  if (count != enc_last_count) begin
    enc_last_count   = count;
    enc_change_cycle = cycle;
  end
end

task automatic gate_watch_start(input logic [5:0] value);
  gate_watch_value = value;
  gate_watch_bad = 0;
  gate_watch_first = -1;
  gate_watch_on = 1'b1;
endtask

task automatic gate_watch_stop(input string label);
  gate_watch_on = 1'b0;
  check(gate_watch_bad == 0, $sformatf(
        "gates of axis 0 differ from %b in %0d cycles %s, first at cycle %0d",
        gate_watch_value,
        gate_watch_bad,
        label,
        gate_watch_first
        ));
endtask

task automatic wait_gates(input logic [5:0] value, input int limit, output int cycles);
  cycles = 0;
  while (gate[5:0] !== value && cycles <= limit) begin
    @(posedge clk);
    cycles++;
  end
endtask

// turns of an angle difference wrapped into -1/2 to 1/2
function automatic real wrap_turns(input real turns);
  return turns - $floor(turns + 0.5);
endfunction

// angle of a vector in turns
function automatic real turns_of(input real x, input real y);
  return $atan2(y, x) / 6.283185307179586;
endfunction

// rotor stopped at low speed: the angles of every job stay within one count of the
// last edge, and the speed falls as one count per time since that edge, then to zero
// at the timeout. The Park angle of a job is measured from its samples and reported
// currents, the output angle from its reported voltages.
task automatic test_angle_stop();
  localparam int POLES = 7;
  localparam int GLITCH = 2;
  localparam int LATENCY = GLITCH + 7;
  localparam int TIMEOUT = 150_000;
  localparam int ADVANCE = 1500;
  localparam int DELAY = 1500;
  // 60 rpm with time compressed a hundred times
  localparam real SCALE = 100.0;
  localparam longint COUNT32 = 64'd7 << 20;
  localparam longint COUNT40 = 64'd7 << 28;
  localparam real COUNT_TURNS = 7.0 / 4096.0;
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  logic [31:0] position;
  logic [31:0] theta;
  logic [31:0] omega;
  logic [31:0] flags;
  logic [31:0] count;
  logic [31:0] words[8];
  logic [31:0] samples[CH_PER_AXIS];
  longint base;
  longint moved;
  longint stop_cycle;
  longint edge_cycle;
  longint since;
  real count_cycles;
  real expected;
  real park_low;
  real park_high;
  real out_high;
  int polls;
  int capped;
  int out_checked;
  foreach (setups[i]) setups[i] = default_setup();
  setups[0].event_delay = DELAY;
  watchdog_limit = 1_000_000;
  plant_settle();
  g_axis[0].u_plant.pole_pairs = POLES;
  g_axis[0].u_enc.pole_pairs = POLES;
  g_axis[0].u_plant.flux = 0.0;
  loop_prologue(4'b0001);
  setup_axis(0, setups[0]);
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 3), 32'(GLITCH));
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 5), 32'd3 | (32'(TIMEOUT) << 8));
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 6), 32'(ADVANCE));

  // the pole-pair change restarts the position at the rotor's present count
  enc_count(0, base);
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 1), 32'(POLES));
  wait_cycles(300);
  bus_read(status_addr(0, ST_ENC_FIRST + 4), flags);
  check(flags[0] && !flags[1], $sformatf("ENC_FLAGS %08h after the pole-pair change", flags));
  bus_read(status_addr(0, ST_ENC_FIRST + 7), data);
  check(data == 32'(COUNT32), $sformatf("EINC_HIGH %08h, expected %08h", data, COUNT32));

  // current loop on, one mechanical turn per second, scaled
  start_axes(4'b0001);
  wait_running(0, 30000);
  set_reference(0, 0.0, 0.1);
  count_cycles = 400.0e6 / (SCALE * 4096.0);
  plant_set_speed(0, SCALE);
  wait_cycles(int'(40.5 * count_cycles));
  bus_read(status_addr(0, ST_ENC_FIRST + 3), omega);
  expected = real'(COUNT40) / count_cycles;
  note($sformatf("running: omega %0d, expected %.0f", $signed(omega), expected));
  check(magnitude_of(real'($signed(omega)) - expected) < 0.03 * expected, $sformatf(
        "omega %0d at speed, expected %.0f", $signed(omega), expected));

  // mechanical stop
  plant_set_speed(0, 0.0);
  stop_cycle = cycle;
  wait_cycles(20);
  edge_cycle = enc_change_cycle + 1 + GLITCH + 4;
  note($sformatf("last edge %0d cycles before the stop", stop_cycle - enc_change_cycle));
  polls = 0;
  capped = 0;
  out_checked = 0;
  park_low = 1.0;
  park_high = -1.0;
  out_high = -1.0;
  bus_read(status_addr(0, ST_DP_FIRST + 7), count);
  while (cycle - stop_cycle < 400_000) begin
    longint lead;
    longint vertex_lead;
    longint speed;
    real edge_turns;
    real phase[3];
    real i_alpha;
    real i_beta;
    real i_d;
    real i_q;
    real park_lead;

    // one job: samples, currents and voltages
    read_next_job(count, 5000, count, words);
    for (int c = 0; c < 3; c++) begin
      bus_read(status_addr(0, ST_SDM_FIRST + 4 + c), samples[c]);
      phase[c] = real'($signed(samples[c]));
    end
    bus_read(status_addr(0, ST_DP_FIRST + 7), data);
    bus_read(status_addr(0, ST_ENC_FIRST + 0), position);
    bus_read(status_addr(0, ST_ENC_FIRST + 2), theta);
    bus_read(status_addr(0, ST_ENC_FIRST + 3), omega);
    bus_read(status_addr(0, ST_ENC_FIRST + 4), flags);
    since = cycle - 4 - edge_cycle;
    polls++;
    enc_count(0, moved);
    moved -= base;
    check(longint'(position[23:0]) == moved % 4096, $sformatf(
          "position %0d, encoder moved %0d counts", position[23:0], moved));
    edge_turns = real'(position[23:0]) * COUNT_TURNS;

    // Park angle of the job: samples against the reported currents
    if (data == count && since > 2 * int'(count_cycles)) begin
      i_alpha = 2.0 / 3.0 * phase[0] - 1.0 / 3.0 * (phase[1] + phase[2]);
      i_beta = (phase[1] - phase[2]) / sid_ref_pkg::SQRT3;
      i_d = from_q15(words[0][15:0]);
      i_q = from_q15(words[1][15:0]);
      park_lead = turns_of(i_alpha, i_beta) - turns_of(i_d, i_q) - edge_turns;
      park_lead = wrap_turns(park_lead) / COUNT_TURNS;
      if (park_lead < park_low) park_low = park_lead;
      if (park_lead > park_high) park_high = park_lead;
      check(park_lead >= -1.1 && park_lead <= 1.1, $sformatf(
            "job %0d, %0d cycles after the last edge: Park angle %.3f counts from it",
            count,
            since,
            park_lead
            ));

      // output angle, from the voltages once their rotation resolves a fraction of a count
      if (since > ADVANCE + LATENCY + 200) begin
        real md;
        real mq;
        real v_alpha;
        real v_beta;
        real out_lead;
        md = from_q15(words[2][15:0]);
        mq = from_q15(words[3][15:0]);
        if ($sqrt(md * md + mq * mq) > 0.006) begin
          v_alpha  = from_q15(words[4][15:0]);
          v_beta   = from_q15(words[4][31:16]);
          out_lead = turns_of(v_alpha, v_beta) - turns_of(md, mq) - edge_turns;
          out_lead = wrap_turns(out_lead) / COUNT_TURNS;
          out_checked++;
          if (out_lead > out_high) out_high = out_lead;
          check(out_lead >= -1.1 && out_lead <= 2.3, $sformatf(
                "job %0d, %0d cycles after the last edge: output angle %.3f counts from it",
                count,
                since,
                out_lead
                ));
        end
      end
    end

    // live angle against the angle of the last edge (offset 0, forward counts only)
    lead = longint'(32'(theta - 32'(longint'(position[23:0]) * COUNT32)));
    check(
        lead >= 0 && lead <= COUNT32, $sformatf(
        "%0d cycles after the last edge theta leads it by %0d (one count %0d)", since, lead, COUNT32
        ));
    speed = longint'($signed(omega));
    vertex_lead = lead + ((speed * (LATENCY - DELAY) + 128) >>> 8);
    check(vertex_lead >= -COUNT32 && vertex_lead <= COUNT32, $sformatf(
          "%0d cycles after the last edge the vertex angle leads it by %0d", since, vertex_lead));

    // speed: capped at one count per time since the edge, zero after the timeout
    if (since > TIMEOUT + 300) begin
      check(omega == 0 && flags[3], $sformatf(
            "%0d cycles after the last edge: omega %0d, STOPPED %0b (timeout %0d)",
            since,
            $signed(
                omega
            ),
            flags[3],
            TIMEOUT
            ));
    end else if (since < TIMEOUT - 300 && since > 4 * int'(count_cycles)) begin
      longint high;
      longint low;
      high = COUNT40 / (since - 300);
      low  = COUNT40 / (since + 20) - 1;
      capped++;
      check(!flags[3], $sformatf("STOPPED set %0d cycles after the last edge", since));
      check(speed >= low && speed <= high, $sformatf(
            "%0d cycles after the last edge omega %0d, the cap gives %0d to %0d",
            since,
            speed,
            low,
            high
            ));
    end
  end
  note($sformatf(
       "%0d jobs polled, %0d on the falling speed; Park angle %.3f to %.3f counts, output angle up to %.3f counts (%0d checked) past the last edge",
       polls,
       capped,
       park_low,
       park_high,
       out_high,
       out_checked
       ));
  check(capped > 20, "too few polls between the stop and the timeout");
  check(park_high > park_low, "no Park angle measured after the stop");
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h", data));
endtask

// core reset alone with a latched overcurrent and a pending commit
task automatic test_core_reset_trip();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  logic pending;
  longint start;
  foreach (setups[i]) setups[i] = default_setup();
  jsb_start();
  bring_up(4'b0001, setups);
  set_reference(0, 0.0, 0.1);
  wait_jobs(0, 5);
  stop_monitor();

  // overcurrent on phase a, latched, then the current is gone
  bus_write(cfg_addr(0, CFG_SDM_FIRST + 4), {16'(-1229), 16'(1229)});
  plant_freeze(0, 1'b1);
  plant_set_angle(0, 0.0);
  plant_set_currents(0, 0.75 * CURRENT_FULL_SCALE, 0.0);
  start = cycle;
  do begin
    bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  end while (!data[CAUSE_CMP_HIGH0] && cycle - start < 5000);
  check(data[CAUSE_CMP_HIGH0], $sformatf("latched causes %05h without CMP_HIGH0", data));
  plant_settle();
  g_axis[0].u_plant.i_d = 0.0;
  wait_cycles(2000);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data[CAUSE_CMP_HIGH0], $sformatf("CMP_HIGH0 not held latched (%05h)", data));
  bus_read(axis_addr(0, AX_CTRL), data);
  check(data[AX_CTRL_ENABLE], "axis not enabled before the reset");
  check(gate[5:0] == 6'b0, "gates on under the trip");

  // slow preparation keeps a commit pending into the reset
  bus_write(cfg_addr(0, CFG_SCHED_FIRST + 0), 32'd15 << 8);
  bus_write(shadow_addr(0, PRM_KP_Q), coef_word(1.1));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  bus_read(axis_addr(0, AX_CMD), data);
  pending = data[AX_CMD_COMMIT];
  @(posedge clk);
  gate_watch_start(6'b0);
  rst_n <= 1'b0;
  check(pending, "commit no longer pending at the reset");
  wait_cycles(8);
  plant_set_angle(0, 0.0);
  plant_freeze(0, 1'b0);
  rst_n <= 1'b1;
  wait_cycles(300);

  // enable and commit cleared, reset cause latched alone
  bus_read(axis_addr(0, AX_CTRL), data);
  check(data == 32'h0000_00f0, $sformatf("AX_CTRL %08h after the core reset", data));
  bus_read(axis_addr(0, AX_CMD), data);
  check(!data[AX_CMD_COMMIT], "commit still pending after the core reset");
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == (32'h1 << CAUSE_RESET), $sformatf("latched causes %05h after the core reset", data
        ));
  bus_read(status_addr(0, ST_PROT_FIRST + 2), data);
  check(data[0] && data[1], $sformatf("PROT_STATE %08h after the core reset", data));
  bus_read(active_addr(0, PRM_KP_Q), data);
  check(data == coef_word(1.3), $sformatf("active KP_Q %08h: the dropped commit was applied", data
        ));

  // enable alone, then the commit: still no gate
  set_reference(0, 0.0, 0.0);
  position_rotors(2000.0, 4000);
  bus_write(axis_addr(0, AX_CTRL), (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB));
  wait_cycles(8000);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == (32'h1 << CAUSE_RESET), $sformatf("latched causes %05h after the enable", data));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  bus_read(active_addr(0, PRM_KP_Q), data);
  check(data == coef_word(1.1), $sformatf("active KP_Q %08h after the commit", data));
  wait_cycles(8000);
  gate_watch_stop("from the core reset to the re-arm");
  check(u_driver.violations(0) == 0, "gate driver violations through the reset");

  // re-arm: the gates come back with fresh compares
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_running(0, 30000);
  wait_cycles(6000);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h after the re-arm", data));
  u_driver.clear_counts();
  wait_cycles(4000);
  check(u_driver.on_cycles[0] + u_driver.on_cycles[1] > 0, "no gate switches after the re-arm");
  check(u_driver.violations(0) == 0, "gate driver violations after the re-arm");

  jsb_report(4'b0001, "core reset under a trip");
  jsb_check_resets(0, 1, 0, 0, "core reset under a trip");
endtask

// a committed set that breaks lock, then a correcting set applied without a job
task automatic test_lock_break_commit();
  axis_setup_t setup;
  logic [31:0] data;
  logic [31:0] losses_before;
  logic [31:0] lost_before;
  logic [31:0] transfers_before;
  logic [31:0] applies_before;
  logic [31:0] jobs_before;
  logic [31:0] jobs_after;
  longint start;
  longint transfer_cycle;
  setup = default_setup();
  setup.osr = 25;
  setup.event_delay = 600;
  loop_prologue(4'b0001);
  bus_write(REG_SDM_DIV, 32'd16);
  setup_axis(0, setup);
  wait_cycles(300);
  position_rotors(2000.0, 4000);
  start_axes(4'b0001);
  ->monitor_go;
  wait_running(0, 30000);
  set_reference(0, 0.0, 0.1);
  wait_jobs(0, 10);
  stop_monitor();
  bus_read(status_addr(0, ST_SDM_FIRST + 0), data);
  check(data[17], $sformatf("SDM_STATE %08h: not locked at 5 decimations per event", data));
  bus_read(status_addr(0, ST_SDM_FIRST + 2), losses_before);
  bus_read(status_addr(0, ST_PWM_FIRST + 4), lost_before);

  // PERIOD 1100 gives 5.5 decimations per event
  bus_write(shadow_addr(0, PRM_PERIOD), 32'd1100);
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0);
  start = cycle;
  do begin
    bus_read(status_addr(0, ST_PWM_FIRST + 4), data);
  end while (data[31:16] == lost_before[31:16] && cycle - start < 20000);
  check(data[31:16] != lost_before[31:16], "no lock loss after PERIOD 1100");
  wait_cycles(200);
  gate_watch_start(6'b0);
  bus_read(status_addr(0, ST_PWM_FIRST + 1), data);
  check(data[15:0] == 1100, $sformatf("P in use %0d after PERIOD 1100", data[15:0]));
  bus_read(status_addr(0, ST_SCHED_FIRST + 0), jobs_before);
  wait_cycles(6 * 2200);
  bus_read(status_addr(0, ST_SCHED_FIRST + 0), jobs_after);
  check(jobs_after == jobs_before, $sformatf("%0d jobs issued out of lock", jobs_after - jobs_before
        ));
  bus_read(status_addr(0, ST_SDM_FIRST + 2), data);
  note($sformatf("%0d lock losses at PERIOD 1100", data[15:0] - losses_before[15:0]));
  check(data[15:0] - losses_before[15:0] >= 5, $sformatf(
        "only %0d lock losses in six events", data[15:0] - losses_before[15:0]));
  bus_read(status_addr(0, ST_PWM_FIRST + 0), data);
  check(!data[17], $sformatf("PWM_CARRIER %08h: running out of lock", data));

  // the correcting set: the shadow is free and the commit applies without a job
  bus_read(status_addr(0, ST_SCHED_FIRST + 4), applies_before);
  bus_read(status_addr(0, ST_PWM_FIRST + 4), transfers_before);
  bus_write(shadow_addr(0, PRM_PERIOD), 32'd1000);
  gate_watch_stop("out of lock");
  gate_on_first = -1;
  gate_on_armed = 1'b1;
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT);
  wait_commit_bus(0, 10000);
  bus_read(status_addr(0, ST_SCHED_FIRST + 4), data);
  check(data[31:16] == applies_before[31:16] + 1, $sformatf(
        "applies without a job went from %0d to %0d", applies_before[31:16], data[31:16]));

  // gates stay off until the first fresh compares load
  start = cycle;
  transfer_cycle = -1;
  while (cycle - start < 60000) begin
    bus_read(status_addr(0, ST_PWM_FIRST + 4), data);
    if (data[15:0] != transfers_before[15:0]) begin
      transfer_cycle = cycle;
      break;
    end
  end
  check(transfer_cycle >= 0, "no compares loaded after the correcting set");
  wait_cycles(3000);
  gate_on_armed = 1'b0;
  note($sformatf("first transfer polled at %0d, first gate on at %0d", transfer_cycle, gate_on_first
       ));
  check(gate_on_first >= 0, "gates never came back");
  check(gate_on_first < 0 || gate_on_first >= transfer_cycle - 6, $sformatf(
        "a gate was on at cycle %0d, before the first load at %0d", gate_on_first, transfer_cycle));
  bus_read(status_addr(0, ST_PWM_FIRST + 1), data);
  check(data[15:0] == 1000 && data[31:16] == 1000, $sformatf("PWM_PERIOD %08h", data));
  bus_read(status_addr(0, ST_PWM_FIRST + 0), data);
  check(data[17], $sformatf("PWM_CARRIER %08h: not running after the correcting set", data));
  bus_read(status_addr(0, ST_SDM_FIRST + 0), data);
  check(data[17], $sformatf("SDM_STATE %08h: not locked after the correcting set", data));
  bus_read(status_addr(0, ST_SCHED_FIRST + 0), jobs_before);
  wait_cycles(10 * 2000);
  bus_read(status_addr(0, ST_SCHED_FIRST + 0), jobs_after);
  check(jobs_after - jobs_before >= 9, $sformatf(
        "%0d jobs in ten periods after the correcting set", jobs_after - jobs_before));
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h", data));
  check(u_driver.violations(0) == 0, "gate driver violations");
endtask

// datapath words of one finished job, read while no other job finished
task automatic read_next_job(input logic [31:0] after, input int limit, output logic [31:0] count,
                             output logic [31:0] words[8]);
  logic [31:0] again;
  longint start;
  start = cycle;
  forever begin
    bus_read(status_addr(0, ST_DP_FIRST + 7), count);
    if (count != after) begin
      for (int word = 0; word < 7; word++)
      bus_read(status_addr(0, ST_DP_FIRST + word), words[word]);
      bus_read(status_addr(0, ST_DP_FIRST + 7), again);
      if (again == count) break;
      after = again;
    end
    if (cycle - start > limit) begin
      check(1'b0, $sformatf("no job finished in %0d cycles", limit));
      break;
    end
  end
  words[7] = count;
endtask

// the first job after a release restarts from rest: no voltage is applied before its
// compares load, so it gives the proportional term of its error alone (feedforward is
// off in these tests). From that job on the loop is held to the settling of a step
// from rest in top_pi_step. The job monitor must be stopped.
task automatic settle_after_release(input real id_ref, input real iq_ref, input real kp,
                                    input real radius, input logic [31:0] after,
                                    input string label);
  logic [31:0] count;
  logic [31:0] words[8];
  int hold_jobs;
  int inside_from;
  real volts;
  real expect_d;
  real expect_q;
  real magnitude;
  hold_jobs = 0;
  count = after;
  do begin
    read_next_job(count, 10000, count, words);
    if (words[6][3]) hold_jobs++;
  end while (words[6][3] && hold_jobs < 8);
  check(!words[6][3] && words[6][2] && words[6][6], $sformatf(
        "%s: first job after the release has flags %02h", label, words[6][6:0]));
  volts = sid_ref_pkg::wide_value(words[5]);
  expect_d = kp * (id_ref - from_q15(words[0][15:0])) / volts;
  expect_q = kp * (iq_ref - from_q15(words[1][15:0])) / volts;
  magnitude = $sqrt(expect_d * expect_d + expect_q * expect_q);
  if (magnitude > radius) begin
    expect_d = expect_d * radius / magnitude;
    expect_q = expect_q * radius / magnitude;
  end
  note($sformatf(
       "%s: first job after the release: vd %.5f vq %.5f flags %02h, from rest %.5f %.5f",
       label,
       from_q15(words[2][15:0]),
       from_q15(words[3][15:0]),
       words[6][6:0],
       expect_d,
       expect_q
       ));
  check(magnitude_of(from_q15(words[2][15:0]) - expect_d) * 32768.0 <= 4.0 && magnitude_of(
        from_q15(words[3][15:0]) - expect_q) * 32768.0 <= 4.0, $sformatf(
        "%s: first job after the release does not start from rest", label));

  // the jobs of the settling interval, each one after the other
  inside_from = -1;
  for (int job = 1; job < PI_SETTLE_SAMPLES; job++) begin
    logic [31:0] previous;
    real error;
    previous = count;
    read_next_job(count, 10000, count, words);
    check(count == previous + 1, $sformatf("%s: job %0d read after job %0d", label, count, previous
          ));
    error = $sqrt((from_q15(words[0][15:0]) - id_ref) ** 2 + (from_q15(words[1][15:0]) - iq_ref) ** 2);
    if (error > PI_SETTLE_BAND) inside_from = -1;
    else if (inside_from < 0) inside_from = job;
  end
  note($sformatf(
       "%s: reported current inside %.4f of the reference from sample %0d after the release on (bound %0d)",
       label,
       PI_SETTLE_BAND,
       inside_from,
       PI_SETTLE_SAMPLES
       ));
  sb_last_status[0] = words;
  check_current(0, id_ref, iq_ref, PI_SETTLE_BAND, {label, ", settling of a step from rest"});
endtask

// a tripped axis runs hold jobs, and the re-armed loop restarts from rest
task automatic test_windup_hold();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] count;
  logic [31:0] words[8];
  logic [31:0] data;
  real u_d;
  real u_q;
  real volts;
  real d;
  real q;
  foreach (setups[i]) setups[i] = default_setup();
  setups[0].kp = 2.0;
  setups[0].ki = 0.02;
  plant_settle();
  g_axis[0].u_plant.resistance = 0.02 * VOLTAGE_BASE / CURRENT_BASE;
  watchdog_limit = 1_000_000;
  bring_up(4'b0001, setups);
  set_reference(0, 0.0, 0.1);
  wait_jobs(0, 40);
  check_current(0, 0.0, 0.1, 0.0125, "before the trip");

  // the last job before the trip gives the applied voltage
  bus_read(status_addr(0, ST_DP_FIRST + 7), count);
  read_next_job(count, 5000, count, words);
  u_driver.set_fault(0, 1'b1);
  volts = sid_ref_pkg::wide_value(words[5]);
  u_d   = from_q15(words[2][15:0]) * volts;
  u_q   = from_q15(words[3][15:0]) * volts;
  check(!words[6][3], "job before the trip has hold");
  note($sformatf("applied before the trip: vd %.5f vq %.5f of V %.4f", u_d, u_q, volts));

  // many samples with the gates off and the current gone
  wait_jobs(0, 100, 400000);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data[CAUSE_DRV_FAULT0], $sformatf("latched causes %05h without the driver fault", data));
  check(sb_last_status[0][6][3], "jobs under the trip run without hold");
  plant_currents(0, d, q);
  note($sformatf("iq %.4f while tripped", q / CURRENT_BASE));
  check(q / CURRENT_BASE < 0.02, "current did not decay while tripped");
  stop_monitor();

  // re-arm: the first job without hold starts from rest and the loop settles
  u_driver.set_fault(0, 1'b0);
  wait_cycles(10);
  bus_read(status_addr(0, ST_DP_FIRST + 7), count);
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  settle_after_release(0.0, 0.1, setups[0].kp, setups[0].vlimit, count, "after the re-arm");
  wait_cycles(20000);
  plant_currents(0, d, q);
  note($sformatf("iq %.4f after the re-arm", q / CURRENT_BASE));
  check(q / CURRENT_BASE < 0.1 + PI_SETTLE_BAND, "current overshoots after the re-arm");
endtask

// a latched low-side short outlasts disable and park, and a scope-all trip shorts a parked axis
task automatic test_short_hold();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  logic [31:0] ctrl_on;
  int cycles;
  int dt_low;
  foreach (setups[i]) setups[i] = default_setup();
  dt_low = setups[0].dt_low;
  bring_up(4'b0001, setups);
  set_reference(0, 0.0, 0.05);
  wait_jobs(0, 3);
  stop_monitor();
  ctrl_on = (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB) | (32'h1 << AX_CTRL_SAFE);
  bus_write(axis_addr(0, AX_CTRL), ctrl_on);

  // trip into the short, the pin then released
  u_driver.set_fault(0, 1'b1);
  wait_gates(6'b101010, dt_low + 20, cycles);
  check(gate[5:0] == 6'b101010, $sformatf("gates %b after the driver fault", gate[5:0]));
  u_driver.set_fault(0, 1'b0);
  wait_cycles(10);

  // disable, safe-state bit cleared too: the stored short holds
  gate_watch_start(6'b101010);
  bus_write(axis_addr(0, AX_CTRL), 32'hf << AX_CTRL_CH_EN_LSB);
  wait_cycles(6000);
  bus_read(status_addr(0, ST_PROT_FIRST + 2), data);
  check(data[0] && data[1] && data[2], $sformatf("PROT_STATE %08h disabled under the short", data));
  gate_watch_stop("after the disable");
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_gates(6'b0, 10, cycles);
  check_stays_safe(1'b0, 300, "disabled after the re-arm");

  // the same under park
  bus_write(axis_addr(0, AX_CTRL), ctrl_on);
  wait_running(0, 30000);
  u_driver.set_fault(0, 1'b1);
  wait_gates(6'b101010, dt_low + 20, cycles);
  check(gate[5:0] == 6'b101010, $sformatf("gates %b after the second driver fault", gate[5:0]));
  u_driver.set_fault(0, 1'b0);
  wait_cycles(10);
  gate_watch_start(6'b101010);
  bus_write(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK);
  wait_cycles(400);
  bus_read(REG_GLB_STATUS, data);
  check(data[0] && data[3:2] == 2, $sformatf("GLB_STATUS %08h after the park request", data));
  wait_cycles(6000);
  gate_watch_stop("parked under the short");
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_gates(6'b0, 10, cycles);
  check_stays_safe(1'b0, 300, "parked after the re-arm");
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h after the re-arm", data));

  // axis 1 driver fault with scope all: the parked axis 0 goes to its short
  bus_write(cfg_addr(1, CFG_PROT_FIRST + 0), 32'h7 << CAUSE_DRV_FAULT0);
  bus_write(cfg_addr(1, CFG_PROT_FIRST + 1), 32'h7 << CAUSE_DRV_FAULT0);
  u_driver.set_fault(3, 1'b1);
  wait_gates(6'b101010, dt_low + 20, cycles);
  note($sformatf("parked axis 0 in its short %0d cycles after the axis 1 driver fault", cycles));
  check(gate[5:0] == 6'b101010, $sformatf("parked axis 0 gates %b under a scope-all trip", gate[5:0]
        ));
  gate_watch_start(6'b101010);
  wait_cycles(3000);
  bus_read(status_addr(0, ST_PROT_FIRST + 2), data);
  check(data[0] && data[2] && data[5], $sformatf("PROT_STATE %08h under the axis 1 trip", data));
  gate_watch_stop("parked under the axis 1 trip");
  u_driver.set_fault(3, 1'b0);
  wait_cycles(10);
  bus_write(axis_addr(1, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_gates(6'b0, 10, cycles);
  check_stays_safe(1'b0, 300, "parked after the axis 1 re-arm");

  // leave park, the loop comes back
  bus_write(REG_GLB_CTRL, 32'h0);
  wait_running(0, 30000);
  check(u_driver.violations(0) == 0, "gate driver violations");
endtask

// asynchronous mode at 20 kHz: sampling stays at the zero vertex, the timer runs the jobs
task automatic test_async_vertex();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] data;
  logic [31:0] first[2];
  logic [31:0] last[2];
  logic [31:0] carrier;
  logic [31:0] jobs_before;
  logic [31:0] jobs_after;
  logic [31:0] skipped;
  logic [31:0] losses;
  longint start;
  longint elapsed;
  int samples;
  int off_vertex;
  foreach (setups[i]) setups[i] = default_setup();
  setups[0].period = 10000;
  setups[0].async_enable = 1'b1;
  setups[0].timer = 4400;
  setups[0].load_mode = LOAD_IMMEDIATE;
  setups[0].kp = 0.3;
  setups[0].ki = 0.002;
  setups[0].kb = 0.002;
  watchdog_limit = 1_500_000;
  loop_prologue(4'b0001);
  setup_axis(0, setups[0]);
  wait_cycles(300);
  position_rotors(2000.0, 4000);
  start_axes(4'b0001);
  ->monitor_go;
  wait_running(0, 200000);

  // missed-deadline trip from here on; the start-up events before the samples settled
  // were skipped. A turning rotor makes every sample differ from the one before.
  bus_write(cfg_addr(0, CFG_SCHED_FIRST + 0), 32'd3);
  plant_set_speed(0, 25.0);
  set_reference(0, 0.0, 0.05);
  wait_jobs(0, 20);
  stop_monitor();
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), skipped);
  bus_read(status_addr(0, ST_SDM_FIRST + 2), losses);
  bus_read(status_addr(0, ST_SDM_FIRST + 4), last[0]);
  bus_read(status_addr(0, ST_SDM_FIRST + 7), last[1]);
  bus_read(status_addr(0, ST_SCHED_FIRST + 0), jobs_before);
  start = cycle;
  samples = 0;
  off_vertex = 0;

  // a new filter output shows at the carrier value of the event delay plus the decimation
  while (cycle - start < 60 * 4400) begin
    bus_read(status_addr(0, ST_SDM_FIRST + 4), first[0]);
    bus_read(status_addr(0, ST_SDM_FIRST + 7), first[1]);
    bus_read(status_addr(0, ST_PWM_FIRST + 0), carrier);
    if (first[0] != last[0] || first[1] != last[1]) begin
      samples++;
      if (!(carrier[16] && carrier[15:0] >= setups[0].event_delay
            && carrier[15:0] <= setups[0].event_delay + 80)) begin
        off_vertex++;
        note($sformatf("sample seen at carrier %0d (rising %0b)", carrier[15:0], carrier[16]));
      end
      last = first;
    end
  end
  elapsed = cycle - start;
  bus_read(status_addr(0, ST_SCHED_FIRST + 0), jobs_after);
  note($sformatf(
       "%0d samples and %0d jobs in %0d cycles", samples, jobs_after - jobs_before, elapsed));
  check(off_vertex == 0, $sformatf("%0d samples away from the zero vertex", off_vertex));
  check(magnitude_of(real'(samples) - real'(elapsed) / 20000.0) <= 1.0, $sformatf(
        "%0d samples in %0d cycles, one per 20000 expected", samples, elapsed));
  check(magnitude_of(real'(jobs_after - jobs_before) - real'(elapsed) / 4400.0) <= 1.5, $sformatf(
        "%0d jobs in %0d cycles, one per 4400 expected", jobs_after - jobs_before, elapsed));

  // no overrun, skip, lock loss or missed-deadline trip
  bus_read(status_addr(0, ST_SCHED_FIRST + 1), data);
  check(data == 0, $sformatf("SCHED_OVERRUN %08h", data));
  bus_read(status_addr(0, ST_SCHED_FIRST + 2), data);
  check(data[15:0] == skipped[15:0] && data[31:16] == 0, $sformatf(
        "SCHED_SKIPPED %08h, %08h before", data, skipped));
  bus_read(status_addr(0, ST_SDM_FIRST + 2), data);
  check(data[15:0] == losses[15:0], $sformatf("%0d lock losses", data[15:0] - losses[15:0]));
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h", data));
  bus_read(status_addr(0, ST_PWM_FIRST + 0), data);
  check(data[17], "gates not running");
  report_latency(4'b0001);
endtask
