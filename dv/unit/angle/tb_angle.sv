module tb_angle;
  timeunit 1ns; timeprecision 1ps;
  import sid_pkg::*;

  localparam int WATCHDOG_CYCLES = 600000;
  localparam int HISTORY = 512;
  localparam int BUSY_TAIL = 12;
  localparam int ENC_CPR = CFG_ENC_FIRST + 0;
  localparam int ENC_POLES = CFG_ENC_FIRST + 1;
  localparam int ENC_OFFSET = CFG_ENC_FIRST + 2;
  localparam int ENC_FILTER = CFG_ENC_FIRST + 3;
  localparam int ENC_INDEX = CFG_ENC_FIRST + 4;
  localparam int ENC_SPEED = CFG_ENC_FIRST + 5;
  localparam int ENC_ADVANCE = CFG_ENC_FIRST + 6;
  localparam int PWM_DELAY = CFG_PWM_FIRST + 1;
  localparam int ST_POSITION = 0;
  localparam int ST_INDEX_POS = 1;
  localparam int ST_THETA = 2;
  localparam int ST_OMEGA = 3;
  localparam int ST_FLAGS = 4;
  localparam int ST_ERRORS = 5;
  localparam int ST_INDEX_DEV = 6;
  localparam int ST_EINC = 7;
  localparam int INDEX_CHECK = 1 << 24;
  localparam int INDEX_RESET = 1 << 25;
  localparam int ILLEGAL_CHECK = 1 << 26;
  localparam int HALL_CHECK = 1 << 27;
  localparam real TURN = 4294967296.0;

  logic clk;
  logic rst_n;
  logic [NUM_AXES-1:0] enc_a;
  logic [NUM_AXES-1:0] enc_b;
  logic [NUM_AXES-1:0] enc_z;
  logic [3*NUM_AXES-1:0] hall;
  logic ready;

  sid_cfg_if cfg ();
  sid_event_if events ();
  sid_angle_if angle ();
  sid_fault_if fault ();
  sid_res_if res ();
  sid_pm_if pm ();

  initial begin
    clk = 1'b0;
    forever #1.25 clk = !clk;
  end

  sid_angle u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .enc_a_i(enc_a),
      .enc_b_i(enc_b),
      .enc_z_i(enc_z),
      .hall_i(hall),
      .cfg(cfg.angle),
      .events(events.angle),
      .angle(angle.angle),
      .fault(fault.angle),
      .res(res.angle),
      .pm(pm.unit)
  );

  assign angle.req_ready = ready;

  int errors;
  int cycle;
  real true_error_max;
  real theta_error_max;
  bit check_theta[NUM_AXES];
  bit aligned[NUM_AXES];
  longint count_origin[NUM_AXES];
  int model_poles[NUM_AXES];

  task automatic fail(input string message);
    errors++;
    if (errors < 40) $error("%s", message);
  endtask

  function automatic longint modulo(input longint value, input longint base);
    longint result;
    result = value % base;
    if (result < 0) result += base;
    return result;
  endfunction

  function automatic longint floor_div(input longint value, input longint base);
    return (value - modulo(value, base)) / base;
  endfunction

  // expected increment, 2^-56 turn per count
  function automatic longint unsigned einc_ref(input int cpr, input int poles);
    longint unsigned numerator;
    if (poles == 0 || 4 * poles > cpr) return 0;
    numerator = longint'(poles) << 56;
    return numerator / longint'(cpr);
  endfunction

  // expected speed of a window, 2^-40 turn per cycle
  function automatic longint omega_ref(input longint unsigned einc, input int shift,
                                       input longint period);
    longint unsigned quotient;
    quotient = (einc << shift) / longint'(period);
    quotient = quotient >> 16;
    if (quotient > 64'h7FFF_FFFF) quotient = 64'h7FFF_FFFF;
    return longint'(quotient);
  endfunction

  // encoder model: position in units of 1/den counts, speed num/den counts per cycle
  longint position_num[NUM_AXES];
  longint speed_num[NUM_AXES];
  longint speed_den[NUM_AXES];
  int model_cpr[NUM_AXES];
  longint count_history[NUM_AXES][HISTORY];
  real place_history[NUM_AXES][HISTORY];
  longint edge_cycle[NUM_AXES];
  bit override_pins[NUM_AXES];
  bit hall_model[NUM_AXES];
  int step;

  function automatic longint model_count(input int n);
    return floor_div(position_num[n], speed_den[n]);
  endfunction

  function automatic logic [1:0] quadrature(input longint count);
    case (modulo(
        count, 4
    ))
      0: return 2'b00;
      1: return 2'b01;
      2: return 2'b11;
      default: return 2'b10;
    endcase
  endfunction

  function automatic logic [2:0] hall_code(input int sector);
    case (sector)
      0: return 3'b001;
      1: return 3'b011;
      2: return 3'b010;
      3: return 3'b110;
      4: return 3'b100;
      default: return 3'b101;
    endcase
  endfunction

  always @(negedge clk) begin
    step <= step + 1;
    for (int n = 0; n < NUM_AXES; n++) begin
      longint previous;
      logic [1:0] pins;
      previous = model_count(n);
      position_num[n] += speed_num[n];
      if (model_count(n) != previous) edge_cycle[n] = step;
      count_history[n][step%HISTORY] = model_count(n);
      place_history[n][step%HISTORY] = real'(position_num[n]) / real'(speed_den[n]);
      if (!override_pins[n]) begin
        pins = quadrature(model_count(n));
        enc_a[n] = pins[0];
        enc_b[n] = pins[1];
        enc_z[n] = (modulo(model_count(n), model_cpr[n]) == 0);
      end
      if (hall_model[n]) hall[3*n+:3] = hall_code(int'(modulo(model_count(n), 6)));
    end
  end

  // position against the model, GLITCH + 4 edges late
  bit check_position[NUM_AXES];
  longint count_reference[NUM_AXES];
  int glitch[NUM_AXES];
  int position_checks;

  always @(negedge clk) begin
    #0.1;
    for (int n = 0; n < NUM_AXES; n++) begin
      if (check_position[n]) begin
        longint expected;
        expected =
            modulo(count_history[n][(step-5-glitch[n])%HISTORY] - count_reference[n], model_cpr[n]);
        position_checks++;
        if (cfg.enc_status[n][ST_POSITION] != 32'(expected)) begin
          fail($sformatf(
               "axis %0d cycle %0d: position %0d, expected %0d",
               n,
               step,
               cfg.enc_status[n][ST_POSITION],
               expected
               ));
        end
      end
    end
  end

  always @(negedge clk) begin
    #0.2;
    for (int n = 0; n < NUM_AXES; n++) begin
      if (check_theta[n]) begin
        real error;
        real limit;
        error = angle_error(
          n,
          cfg.enc_status[n][ST_THETA],
          true_angle(
            n, place_history[n][(step-1-7-glitch[n])%HISTORY])
        );
        if (error < 0) error = -error;
        if (error > theta_error_max) theta_error_max = error;
        limit = 1.0 + 2.0 * real'(speed_num[n] < 0 ? -speed_num[n] : speed_num[n]) / real'(speed_den[n]);
        if (error > limit)
          fail($sformatf(
               "axis %0d cycle %0d: theta 0x%08h is %0.3f counts from the model",
               n,
               step,
               cfg.enc_status[n][ST_THETA],
               error
               ));
      end
    end
  end

  int index_events[NUM_AXES];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int n = 0; n < NUM_AXES; n++) begin
      if (cfg.evt_index[n]) index_events[n]++;
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED tb_angle");
      $finish;
    end
  end

  // event angles and requests
  longint vertex_expected[NUM_AXES];
  longint park_expected[NUM_AXES];
  longint out_expected[NUM_AXES];
  bit park_waiting[NUM_AXES];
  bit out_waiting[NUM_AXES];
  int event_count[NUM_AXES];
  int tag_expected[NUM_AXES];
  longint park_by_tag[NUM_AXES][4];
  longint out_by_tag[NUM_AXES][4];
  bit replace_allowed;
  int stale_requests;
  int job_cycle[NUM_AXES];
  int park_latency_max;
  int out_latency_max;
  int park_latency_last[NUM_AXES];
  int out_latency_last[NUM_AXES];
  int last_work_cycle;
  int requests_checked;
  bit hold_valid;
  logic [AXIS_W-1:0] hold_axis;
  sid_pair_e hold_pair;
  sid_angle_t hold_angle;

  real vertex_true[NUM_AXES];
  real park_true[NUM_AXES];
  real out_true[NUM_AXES];

  // electrical angle of the model, turns in 0..1, aligned to the unit's position zero
  function automatic real true_angle(input int n, input real place);
    real turns;
    turns = real'(model_poles[n]) * (place - real'(count_origin[n])) / real'(model_cpr[n]) +
        real'(cfg.cfg[n][ENC_OFFSET]) / TURN;
    return turns - $floor(turns);
  endfunction

  // error in counts of the axis
  function automatic real angle_error(input int n, input sid_angle_t value, input real expected);
    real difference;
    difference = real'(value) / TURN - expected;
    difference = difference - $floor(difference + 0.5);
    return difference * real'(model_cpr[n]) / real'(model_poles[n]);
  endfunction

  task automatic compare_true(input int n, input string name, input sid_angle_t value,
                              input real expected);
    real error;
    real limit;
    if (!aligned[n]) return;
    error = angle_error(n, value, expected);
    if (error < 0) error = -error;
    if (error > true_error_max) true_error_max = error;
    limit = 0.5 + 2.0 * real'(speed_num[n] < 0 ? -speed_num[n] : speed_num[n]) / real'(speed_den[n]);
    if (error > limit)
      fail($sformatf(
           "axis %0d: %s angle 0x%08h is %0.3f counts from the model", n, name, value, error));
  endtask

  // a resolver angle stands for its own cycle
  function automatic longint pin_latency(input int n);
    return (cfg.res_source[n] || cfg.sensorless[n]) ? 0 : longint'(glitch[n] + 7);
  endfunction

  function automatic longint project(input longint theta, input longint omega,
                                     input longint cycles);
    return modulo(theta + ((omega * cycles + 128) >>> 8), 64'h1_0000_0000);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        park_waiting[n] = 1'b0;
        out_waiting[n]  = 1'b0;
        event_count[n]  = 0;
      end
      hold_valid = 1'b0;
    end else begin
      // Busy runs from a job event to the acceptance of the last request it needs. A vertex
      // alone leaves no request and is not counted.
      begin
        bit work;
        work = !pm.parked && (events.job_event != '0);
        for (int n = 0; n < NUM_AXES; n++) work = work || park_waiting[n] || out_waiting[n];
        if (work) last_work_cycle = cycle;
        if (work && angle.busy !== 1'b1) fail($sformatf("cycle %0d: busy low with work", cycle));
        if (angle.busy !== 1'b0 && cycle - last_work_cycle > BUSY_TAIL)
          fail($sformatf("cycle %0d: busy %0d cycles after the last work", cycle,
                         cycle - last_work_cycle));
      end

      // valid requests hold until accepted
      if (hold_valid) begin
        if (!angle.req_valid || angle.req_axis != hold_axis || angle.req_pair != hold_pair ||
            angle.req_angle != hold_angle) begin
          fail("request changed before it was accepted");
        end
      end
      hold_valid = angle.req_valid && !ready;
      hold_axis  = angle.req_axis;
      hold_pair  = angle.req_pair;
      hold_angle = angle.req_angle;

      if (angle.req_valid && ready) begin
        int n;
        n = int'(angle.req_axis);
        requests_checked++;
        // a request of a replaced event keeps that event's tag and angle
        if (replace_allowed && (int'(angle.req_tag) != tag_expected[n])) begin
          longint expected;
          expected = (angle.req_pair == PAIR_PARK) ? park_by_tag[n][angle.req_tag] :
              out_by_tag[n][angle.req_tag];
          stale_requests++;
          if (angle.req_angle != 32'(expected))
            fail($sformatf(
                 "axis %0d: request with tag %0d has angle 0x%08h, that event's is 0x%08h",
                 n,
                 angle.req_tag,
                 angle.req_angle,
                 32'(expected)
                 ));
        end else if (int'(angle.req_tag) != tag_expected[n]) begin
          fail($sformatf(
               "axis %0d: request tag %0d, expected %0d", n, angle.req_tag, tag_expected[n]));
        end else if (angle.req_pair == PAIR_PARK) begin
          if (!park_waiting[n]) fail($sformatf("axis %0d: PAIR_PARK without a job", n));
          else if (angle.req_angle != 32'(park_expected[n]))
            fail($sformatf(
                 "axis %0d: PAIR_PARK angle 0x%08h, expected 0x%08h",
                 n,
                 angle.req_angle,
                 32'(park_expected[n])
                 ));
          if (cycle - job_cycle[n] > park_latency_max) park_latency_max = cycle - job_cycle[n];
          park_latency_last[n] = cycle - job_cycle[n];
          compare_true(n, "vertex", angle.req_angle, park_true[n]);
          park_waiting[n] = 1'b0;
        end else begin
          if (!out_waiting[n]) fail($sformatf("axis %0d: PAIR_OUT without a job", n));
          else if (angle.req_angle != 32'(out_expected[n]))
            fail($sformatf(
                 "axis %0d: PAIR_OUT angle 0x%08h, expected 0x%08h",
                 n,
                 angle.req_angle,
                 32'(out_expected[n])
                 ));
          if (cycle - job_cycle[n] > out_latency_max) out_latency_max = cycle - job_cycle[n];
          out_latency_last[n] = cycle - job_cycle[n];
          compare_true(n, "output", angle.req_angle, out_true[n]);
          out_waiting[n] = 1'b0;
        end
      end

      for (int n = 0; n < NUM_AXES; n++) begin
        longint theta;
        longint omega;
        theta = longint'(cfg.enc_status[n][ST_THETA]);
        omega = longint'(angle.omega[n]);
        // events in park start nothing, but a job event still takes a tag
        if (events.job_event[n] && pm.parked) event_count[n]++;
        if (events.sample_event[n] && !pm.parked) begin
          vertex_expected[n] =
              project(theta, omega, pin_latency(n) - longint'(cfg.cfg[n][PWM_DELAY][15:0]));
          vertex_true[n] =
              true_angle(n, place_history[n][(step-1-int'(cfg.cfg[n][PWM_DELAY][15:0]))%HISTORY]);
        end
        if (events.job_event[n] && !pm.parked) begin
          if ((park_waiting[n] || out_waiting[n]) && !replace_allowed)
            fail($sformatf("axis %0d: job before the last requests", n));
          park_expected[n] = vertex_expected[n];
          out_expected[n] =
              project(theta, omega, longint'(cfg.cfg[n][ENC_ADVANCE][15:0]) + pin_latency(n));
          park_true[n] = vertex_true[n];
          out_true[n] = true_angle(
            n,
            place_history[n][(step - 1) % HISTORY] +
                                   real'(speed_num[n]) / real'(speed_den[n]) * real'(cfg.cfg[n][ENC_ADVANCE][15:0])
          );
          park_waiting[n] = 1'b1;
          out_waiting[n] = 1'b1;
          job_cycle[n] = cycle;
          tag_expected[n] = event_count[n] % 4;
          park_by_tag[n][tag_expected[n]] = park_expected[n];
          out_by_tag[n][tag_expected[n]] = out_expected[n];
          event_count[n]++;
        end
      end
    end
  end

  // helpers
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_speed(input int n, input longint num, input longint den);
    longint count;
    count = model_count(n);
    speed_den[n] = den;
    position_num[n] = count * den + den / 2;
    speed_num[n] = num;
  endtask

  task automatic configure(input int n, input int cpr, input int poles, input int glitch_length,
                           input int index_word, input int window, input int timeout);
    cfg.cfg[n][ENC_CPR] = cpr;
    cfg.cfg[n][ENC_POLES] = poles;
    cfg.cfg[n][ENC_FILTER] = glitch_length;
    cfg.cfg[n][ENC_INDEX] = index_word;
    cfg.cfg[n][ENC_SPEED] = window | (timeout << 8);
    model_cpr[n] = cpr;
    model_poles[n] = poles;
    glitch[n] = glitch_length;
  endtask

  task automatic align(input int n);
    @(negedge clk);
    #0.3;
    count_origin[n] = count_history[n][(step - 5 - glitch[n]) % HISTORY] -
        longint'(cfg.enc_status[n][ST_POSITION]);
    aligned[n] = 1'b1;
  endtask

  task automatic wait_ready(input int n);
    int waited;
    waited = 0;
    wait_cycles(2);
    while (!cfg.enc_status[n][ST_FLAGS][0] && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    if (!cfg.enc_status[n][ST_FLAGS][0]) fail($sformatf("axis %0d never ready", n));
  endtask

  function automatic logic [55:0] dut_einc(input int n);
    case (n)
      0: return u_dut.g_axis[0].u_axis.einc_q;
      1: return u_dut.g_axis[1].u_axis.einc_q;
      2: return u_dut.g_axis[2].u_axis.einc_q;
      default: return u_dut.g_axis[3].u_axis.einc_q;
    endcase
  endfunction

  task automatic check_einc(input int n, input int cpr, input int poles);
    longint unsigned expected;
    expected = einc_ref(cpr, poles);
    if (dut_einc(n) != 56'(expected)) begin
      fail($sformatf(
           "axis %0d cpr %0d poles %0d: increment 0x%014h, expected 0x%014h",
           n,
           cpr,
           poles,
           dut_einc(
               n
           ),
           expected
           ));
    end
    if (cfg.enc_status[n][ST_EINC] != 32'(expected >> 24)) fail("EINC status word");
    if (cfg.enc_status[n][ST_FLAGS][1] != (poles == 0 || 4 * poles > cpr)) fail("CFG_ERROR flag");
  endtask

  // reference window model of the speed rule, driven from the model's edge times
  longint window_start[NUM_AXES];
  int window_edges[NUM_AXES];
  int window_direction[NUM_AXES];
  longint window_result[NUM_AXES];
  int window_done_cycle[NUM_AXES];

  task automatic run_checked(input int n, input int cycles, input int shift,
                             input longint unsigned einc);
    longint last;
    last = model_count(n);
    for (int count = 0; count < cycles; count++) begin
      wait_cycles(1);
      if (model_count(n) != last) begin
        int direction;
        direction = (model_count(n) > last) ? 1 : -1;
        last = model_count(n);
        if (window_edges[n] < 0 || direction != window_direction[n]) begin
          window_edges[n] = 0;
          window_start[n] = step;
          window_direction[n] = direction;
        end else begin
          window_edges[n]++;
          if (window_edges[n] == (1 << shift)) begin
            window_result[n] = omega_ref(einc, shift, step - window_start[n]);
            window_done_cycle[n] = step;
            window_edges[n] = 0;
            window_start[n] = step;
          end
        end
      end
    end
  endtask

  // tests
  task automatic test_divider();
    int cprs [$];
    int poles[$];
    $display("divider: increments of all axes after reset and after changes");
    for (int n = 0; n < NUM_AXES; n++) check_einc(n, 0, 0);
    cprs  = '{4096, 1000, 7, 16777215, 10000, 360, 4, 2048};
    poles = '{4, 3, 1, 255, 0, 91, 1, 200};
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        cfg.cfg[n][ENC_CPR]   = cprs[(round+2*n)%8];
        cfg.cfg[n][ENC_POLES] = poles[(round+2*n)%8];
      end
      for (int n = 0; n < NUM_AXES; n++) wait_ready(n);
      for (int n = 0; n < NUM_AXES; n++) check_einc(n, cprs[(round+2*n)%8], poles[(round+2*n)%8]);
    end
    for (int round = 0; round < 40; round++) begin
      int n;
      int cpr;
      int pole_pairs;
      n = $urandom_range(NUM_AXES - 1);
      cpr = $urandom_range(16777215, 4);
      pole_pairs = $urandom_range(255, 1);
      if (round % 3 == 0) cpr = $urandom_range(5000, 4);
      cfg.cfg[n][ENC_CPR]   = cpr;
      cfg.cfg[n][ENC_POLES] = pole_pairs;
      wait_ready(n);
      check_einc(n, cpr, pole_pairs);
    end
  endtask

  task automatic test_max_speed(input int n, input int glitch_length);
    int turns;
    longint unsigned einc;
    int index_start;
    $display("axis %0d: wrap and index at one count per %0d cycles", n, glitch_length + 1);
    configure(n, 64, 4, glitch_length, INDEX_CHECK | INDEX_RESET | ILLEGAL_CHECK | 0, 2, 100000);
    set_speed(n, 0, 1);
    wait_ready(n);
    einc = einc_ref(64, 4);
    wait_cycles(20);
    index_start = index_events[n];
    turns = 20;
    set_speed(n, 1, glitch_length + 1);
    wait_cycles(64 * (glitch_length + 1) + 10);
    count_reference[n] = 0;
    check_position[n]  = 1'b1;
    wait_cycles(64 * (glitch_length + 1) * turns);
    if (longint'(angle.omega[n]) != omega_ref(einc, 2, 4 * (glitch_length + 1)))
      fail($sformatf(
           "axis %0d: omega %0d at top speed, expected %0d",
           n,
           angle.omega[n],
           omega_ref(
               einc, 2, 4 * (glitch_length + 1)
           )
           ));
    set_speed(n, -1, glitch_length + 1);
    wait_cycles(64 * (glitch_length + 1) * turns);
    if (longint'(angle.omega[n]) != -omega_ref(einc, 2, 4 * (glitch_length + 1)))
      fail($sformatf(
           "axis %0d: omega %0d in reverse, expected %0d",
           n,
           angle.omega[n],
           -omega_ref(
               einc, 2, 4 * (glitch_length + 1)
           )
           ));
    set_speed(n, 0, 1);
    wait_cycles(20);
    check_position[n] = 1'b0;
    if (index_events[n] - index_start < 2 * turns)
      fail($sformatf(
           "axis %0d: %0d index events, expected at least %0d",
           n,
           index_events[n] - index_start,
           2 * turns
           ));
    if (fault.encoder[n] || cfg.enc_status[n][ST_ERRORS] != 0)
      fail($sformatf(
           "axis %0d: encoder fault at top speed, errors 0x%08h", n, cfg.enc_status[n][ST_ERRORS]));
  endtask

  // two counts in one cycle: an illegal transition that loses two counts
  task automatic jump_two(input int n);
    while (modulo(
        model_count(n), model_cpr[n]
    ) < 100 || modulo(
        model_count(n), model_cpr[n]
    ) > 300)
      @(negedge clk);
    @(negedge clk);
    #0.2;
    position_num[n] += 2 * speed_den[n];
  endtask

  task automatic test_checks(input int n);
    $display("axis %0d: illegal transitions, count check, tolerance, glitch filter", n);
    configure(n, 400, 2, 1, INDEX_CHECK | INDEX_RESET | ILLEGAL_CHECK | 1, 0, 100000);
    set_speed(n, 1, 7);
    wait_ready(n);
    wait_cycles(400 * 7 + 50);
    if (!cfg.enc_status[n][ST_FLAGS][4]) fail("no index reference after one turn");
    if (fault.encoder[n]) fail("fault before any error");

    jump_two(n);
    wait_cycles(10);
    if (!cfg.enc_status[n][ST_FLAGS][5] || !fault.encoder[n])
      fail("illegal transition not flagged");
    if (cfg.enc_status[n][ST_ERRORS][15:0] != 1) fail("illegal count not 1");
    wait_cycles(400 * 7 + 20);
    if (!cfg.enc_status[n][ST_FLAGS][6]) fail("count error not flagged at the index");
    if ($signed(cfg.enc_status[n][ST_INDEX_DEV]) != -2)
      fail($sformatf("index deviation %0d, expected -2", $signed(cfg.enc_status[n][ST_INDEX_DEV])));
    if (cfg.enc_status[n][ST_ERRORS][31:16] != 1) fail("index error count not 1");
    if (!fault.encoder[n]) fail("fault dropped before a passing check");
    wait_cycles(400 * 7 + 20);
    if (fault.encoder[n] || cfg.enc_status[n][ST_FLAGS][6:5] != 0)
      fail("fault stays after a passing check");

    // deviation within the tolerance passes
    cfg.cfg[n][ENC_INDEX] = INDEX_CHECK | INDEX_RESET | ILLEGAL_CHECK | 2;
    jump_two(n);
    wait_cycles(10);
    if (!fault.encoder[n]) fail("second illegal transition not flagged");
    wait_cycles(400 * 7 + 20);
    if (fault.encoder[n]) fail("deviation within the tolerance failed the check");
    if (cfg.enc_status[n][ST_ERRORS][31:16] != 1) fail("index error counted within the tolerance");

    // without index reset the reference holds and every later index fails
    cfg.cfg[n][ENC_INDEX] = INDEX_CHECK | ILLEGAL_CHECK | 1;
    jump_two(n);
    wait_cycles(3 * 400 * 7);
    if (!fault.encoder[n]) fail("count error lost without index reset");
    cfg.cfg[n][ENC_INDEX] = 0;
    wait_cycles(3);
    if (fault.encoder[n]) fail("fault stays with the checks disabled");

    // glitches of GLITCH cycles are removed
    set_speed(n, 0, 1);
    cfg.cfg[n][ENC_FILTER] = 3;
    glitch[n] = 3;
    cfg.cfg[n][ENC_INDEX] = ILLEGAL_CHECK;
    wait_cycles(20);
    begin
      logic [31:0] position;
      position = cfg.enc_status[n][ST_POSITION];
      for (int pulse = 0; pulse < 20; pulse++) begin
        override_pins[n] = 1'b1;
        @(negedge clk);
        enc_a[n] = !enc_a[n];
        if (pulse % 2 == 0) enc_b[n] = !enc_b[n];
        wait_cycles(3);
        enc_a[n] = !enc_a[n];
        if (pulse % 2 == 0) enc_b[n] = !enc_b[n];
        override_pins[n] = 1'b0;
        hall_model[n] = 1'b0;
        wait_cycles(10);
      end
      if (cfg.enc_status[n][ST_POSITION] != position || fault.encoder[n])
        fail("a glitch of GLITCH cycles got through the filter");
    end
  endtask

  task automatic test_speed(input int n);
    longint unsigned einc;
    longint expected;
    real true_omega;
    real error;
    $display("axis %0d: speed at low and high speed, cap and timeout", n);
    configure(n, 1000, 5, 0, 0, 3, 200000);
    cfg.cfg[n][ENC_OFFSET] = 32'h1234_5678;
    set_speed(n, 0, 1);
    wait_ready(n);
    einc = einc_ref(1000, 5);
    check_einc(n, 1000, 5);

    // high speed, exact period of 3 cycles
    set_speed(n, 1, 3);
    window_edges[n] = -1;
    run_checked(n, 2000, 3, einc);
    expected = omega_ref(einc, 3, 24);
    if (longint'(angle.omega[n]) != expected)
      fail($sformatf("omega %0d at 1/3 count per cycle, expected %0d", angle.omega[n], expected));

    // high speed, uneven intervals
    set_speed(n, 7, 23);
    window_edges[n] = -1;
    run_checked(n, 3000, 3, einc);
    true_omega = 7.0 / 23.0 * real'(einc) / 65536.0;
    error = (real'(angle.omega[n]) - true_omega) / true_omega;
    $display("  omega %0d at 7/23 count per cycle, true %0.1f, error %0.4f", angle.omega[n],
             true_omega, error);
    if (error > 0.05 || error < -0.15)
      fail("speed at 7/23 count per cycle off by more than the window");

    // reverse, low speed, one count per 5000 cycles
    cfg.cfg[n][ENC_SPEED] = 0 | (200000 << 8);
    set_speed(n, -1, 5000);
    window_edges[n] = -1;
    run_checked(n, 40000, 0, einc);
    expected = -omega_ref(einc, 0, 5000);
    if (longint'(angle.omega[n]) != expected)
      fail($sformatf("omega %0d at -1/5000 count per cycle, expected %0d", angle.omega[n], expected
           ));

    // low speed, uneven: 3 counts per 10001 cycles
    cfg.cfg[n][ENC_SPEED] = 1 | (200000 << 8);
    set_speed(n, 3, 10001);
    window_edges[n] = -1;
    run_checked(n, 30000, 1, einc);
    true_omega = 3.0 / 10001.0 * real'(einc) / 65536.0;
    error = (real'(angle.omega[n]) - true_omega) / true_omega;
    $display("  omega %0d at 3/10001 count per cycle, true %0.1f, error %0.4f", angle.omega[n],
             true_omega, error);
    if (error > 0.01 || error < -0.01) fail("speed at 3/10001 count per cycle");
  endtask

  task automatic test_stop(input int n);
    longint unsigned einc;
    longint edge_angle;
    longint previous_omega;
    int timeout;
    bit saw_cap;
    $display("axis %0d: extrapolation limit and speed decay after the rotor stops", n);
    timeout = 30000;
    configure(n, 2000, 3, 0, 0, 2, timeout);
    cfg.cfg[n][ENC_OFFSET] = 0;
    set_speed(n, 1, 200);
    wait_ready(n);
    einc = einc_ref(2000, 3);
    wait_cycles(20000);
    if (angle.omega[n] == 0) fail("no speed before the stop");

    // stop right after an edge
    begin
      longint last;
      last = model_count(n);
      while (model_count(n) == last) wait_cycles(1);
    end
    set_speed(n, 0, 1);
    wait_cycles(8);
    begin
      longint unsigned product;
      product = longint'(cfg.enc_status[n][ST_POSITION]) * einc;
      edge_angle = longint'((product & 64'h00FF_FFFF_FFFF_FFFF) >> 24);
    end
    previous_omega = longint'(angle.omega[n]);
    saw_cap = 1'b0;
    for (int count = 0; count < timeout + 100; count++) begin
      longint advance;
      wait_cycles(1);
      advance = modulo(longint'(cfg.enc_status[n][ST_THETA]) - edge_angle, 64'h1_0000_0000);
      if (advance > 64'h8000_0000) advance -= 64'h1_0000_0000;
      if (advance > longint'(einc >> 24) + 4 || advance < -4)
        fail($sformatf("theta ran %0d past the last edge, one count is %0d", advance, einc >> 24));
      if (longint'(angle.omega[n]) > previous_omega) fail("speed rose after the stop");
      if (longint'(angle.omega[n]) < previous_omega && angle.omega[n] != 0) saw_cap = 1'b1;
      previous_omega = longint'(angle.omega[n]);
      if (count > 1000 && count < timeout - 100 && angle.omega[n] != 0) begin
        longint cap;
        cap = omega_ref(einc, 0, count - 600);
        if (longint'(angle.omega[n]) > cap)
          fail($sformatf(
               "speed %0d above one count per time since the edge (%0d)", angle.omega[n], cap));
      end
    end
    if (!saw_cap) fail("speed never capped after the stop");
    if (angle.omega[n] != 0 || !cfg.enc_status[n][ST_FLAGS][3])
      fail("speed not zero after the timeout");
  endtask

  task automatic test_hall_source(input int n);
    longint unsigned einc;
    $display("axis %0d: angle and speed from the hall sectors", n);
    configure(n, 4096, 1, 1, ILLEGAL_CHECK | HALL_CHECK, 0, 100000);
    cfg.cfg[n][ENC_OFFSET] = 32'h9000_0000;
    model_cpr[n] = 6;
    einc = einc_ref(6, 1);
    set_speed(n, 1, 500);
    hall_model[n] = 1'b1;
    cfg.angle_src[n] = ANGLE_HALL;
    wait_cycles(4000);
    align(n);
    check_theta[n] = 1'b1;
    wait_cycles(6000);
    if (longint'(angle.omega[n]) != omega_ref(einc, 0, 500))
      fail($sformatf("hall omega %0d, expected %0d", angle.omega[n], omega_ref(einc, 0, 500)));
    set_speed(n, -1, 300);
    wait_cycles(5000);
    if (longint'(angle.omega[n]) != -omega_ref(einc, 0, 300))
      fail($sformatf(
           "hall omega %0d in reverse, expected %0d", angle.omega[n], -omega_ref(einc, 0, 300)));
    if (cfg.enc_status[n][ST_POSITION] != cfg.enc_status[n][ST_FLAGS][14:12])
      fail("position is not the hall sector");
    set_speed(n, 0, 1);
    wait_cycles(3000);
    if (fault.encoder[n]) fail("encoder fault in hall mode");
    check_theta[n] = 1'b0;
    aligned[n] = 1'b0;
    hall_model[n] = 1'b0;
    cfg.angle_src[n] = ANGLE_ENCODER;
    cfg.cfg[n][ENC_INDEX] = 0;
    hall[3*n+:3] = 3'b001;
    wait_cycles(10);
  endtask

  task automatic test_events();
    $display("events: vertex and output angles, requests with backpressure");
    for (int n = 0; n < NUM_AXES; n++) begin
      configure(n, 4096 + 1000 * n, n + 1, 0, 0, 2, 100000);
      cfg.cfg[n][ENC_OFFSET]  = $urandom();
      cfg.cfg[n][ENC_ADVANCE] = 500 + 250 * n;
      cfg.cfg[n][PWM_DELAY]   = 384 + 16 * n;
      set_speed(n, (n % 2 == 0) ? 1 : -1, 3 + 5 * n);
    end
    for (int n = 0; n < NUM_AXES; n++) wait_ready(n);
    wait_cycles(3000);
    for (int n = 0; n < NUM_AXES; n++) begin
      align(n);
      check_theta[n] = 1'b1;
    end
    for (int round = 0; round < 200; round++) begin
      int n;
      n = round % NUM_AXES;
      @(negedge clk);
      ready = ($urandom_range(3) != 0);
      if (round % 8 < 4) begin
        events.sample_event = 4'(1 << n);
        events.job_event = 4'(1 << n);
      end else if (round % 8 == 4) begin
        events.sample_event = '1;
        events.job_event = '1;
      end else begin
        events.sample_event = 4'(1 << n);
        events.job_event = '0;
        @(negedge clk);
        events.sample_event = '0;
        wait_cycles($urandom_range(30));
        events.job_event = 4'(1 << n);
      end
      @(negedge clk);
      events.sample_event = '0;
      events.job_event = '0;
      for (int count = 0; count < 60; count++) begin
        @(negedge clk);
        ready = ($urandom_range(3) != 0);
      end
    end
    ready = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < NUM_AXES; n++) begin
      if (park_waiting[n] || out_waiting[n]) fail($sformatf("axis %0d: requests missing", n));
    end

    // latency with the cordic ready
    park_latency_max = 0;
    out_latency_max  = 0;
    for (int n = 0; n < NUM_AXES; n++) begin
      @(negedge clk);
      events.sample_event = 4'(1 << n);
      events.job_event = 4'(1 << n);
      @(negedge clk);
      events.sample_event = '0;
      events.job_event = '0;
      wait_cycles(40);
    end
    $display("  job_event to PAIR_PARK %0d cycles, to PAIR_OUT %0d cycles", park_latency_max,
             out_latency_max);
    if (park_latency_max > 6 || out_latency_max > 7) fail("requests later than specified");

    // a job event while the requests of the previous one wait: the waiting request keeps its tag
    replace_allowed = 1'b1;
    stale_requests  = 0;
    @(negedge clk);
    ready = 1'b0;
    events.sample_event = 4'b0010;
    events.job_event = 4'b0010;
    @(negedge clk);
    events.sample_event = '0;
    events.job_event = '0;
    wait_cycles(12);
    events.sample_event = 4'b0010;
    events.job_event = 4'b0010;
    @(negedge clk);
    events.sample_event = '0;
    events.job_event = '0;
    wait_cycles(12);
    ready = 1'b1;
    wait_cycles(40);
    replace_allowed = 1'b0;
    if (stale_requests == 0) fail("no request of the replaced event was presented");
    if (park_waiting[1] || out_waiting[1]) fail("axis 1: requests of the new event missing");

    // reset in mid-job: nothing is requested until the next job
    @(negedge clk);
    ready = 1'b0;
    events.sample_event = '1;
    events.job_event = '1;
    @(negedge clk);
    events.sample_event = '0;
    events.job_event = '0;
    wait_cycles(6);
    for (int n = 0; n < NUM_AXES; n++) begin
      check_theta[n] = 1'b0;
      aligned[n] = 1'b0;
    end
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    ready = 1'b1;

    // events in the first cycle after reset are served
    events.sample_event = '1;
    events.job_event = '1;
    wait_cycles(1);
    events.sample_event = '0;
    events.job_event = '0;
    if (angle.req_valid) fail("request in the first cycle after reset");
    wait_cycles(30);
    for (int n = 0; n < NUM_AXES; n++) begin
      if (park_waiting[n] || out_waiting[n])
        fail($sformatf("axis %0d: no requests for a job right after reset", n));
    end
    wait_cycles(400);
    for (int n = 0; n < NUM_AXES; n++) wait_ready(n);
    wait_cycles(2000);
    for (int n = 0; n < NUM_AXES; n++) align(n);
    @(negedge clk);
    events.sample_event = '1;
    events.job_event = '1;
    @(negedge clk);
    events.sample_event = '0;
    events.job_event = '0;
    wait_cycles(60);
    for (int n = 0; n < NUM_AXES; n++) begin
      if (park_waiting[n] || out_waiting[n])
        fail($sformatf("axis %0d: requests missing after reset", n));
    end
  endtask

  task automatic test_hall();
    logic [2:0] codes[6];
    $display("hall: sectors and invalid codes");
    codes = '{3'b001, 3'b011, 3'b010, 3'b110, 3'b100, 3'b101};
    cfg.cfg[3][ENC_INDEX] = HALL_CHECK;
    cfg.cfg[3][ENC_FILTER] = 2;
    for (int sector = 0; sector < 6; sector++) begin
      hall[9+:3] = codes[sector];
      wait_cycles(10);
      if (cfg.enc_status[3][ST_FLAGS][14:12] != 3'(sector) || fault.encoder[3])
        fail($sformatf(
             "hall code %03b: sector %0d", codes[sector], cfg.enc_status[3][ST_FLAGS][14:12]));
    end
    hall[9+:3] = 3'b111;
    wait_cycles(10);
    if (!fault.encoder[3] || cfg.enc_status[3][ST_FLAGS][14:12] != 3'd7)
      fail("invalid hall code not flagged");
    hall[9+:3] = 3'b001;
    wait_cycles(10);
    if (fault.encoder[3]) fail("hall fault stays on a valid code");
    cfg.cfg[3][ENC_INDEX] = 0;
  endtask

  // resolver source model: an update of cycle u shows from cycle u + 4 on
  localparam longint OMEGA_LIMIT = 64'h7FFF_FFFF;
  localparam longint ANGLE_WRAP = 64'h1_0000_0000;

  typedef struct {
    bit has;
    longint base;
    longint speed;
    longint stamp;
    longint land;
  } res_track_t;

  res_track_t res_shown[NUM_AXES];
  res_track_t res_pending[NUM_AXES][$];
  bit res_check[NUM_AXES];
  int res_quiet[NUM_AXES];
  int res_checks;
  int res_wraps;
  sid_angle_t res_last_theta[NUM_AXES];

  function automatic longint saturate(input longint value);
    if (value > OMEGA_LIMIT) return OMEGA_LIMIT;
    if (value < -OMEGA_LIMIT) return -OMEGA_LIMIT;
    return value;
  endfunction

  function automatic longint res_theta(input int n, input longint t);
    longint offset;
    offset = longint'(cfg.cfg[n][ENC_OFFSET]);
    if (!res_shown[n].has) return offset;
    return modulo(
        res_shown[n].base + offset + floor_div(
            res_shown[n].speed * (t - res_shown[n].stamp), 256
        ),
        ANGLE_WRAP
    );
  endfunction

  // A fault level or a resolver that is off restarts the axis, and an update followed by a fault
  // level failed its checks. Either way the angle waits at OFFSET for the next good update.
  bit res_down_q[NUM_AXES];

  always @(negedge clk) begin
    #0.3;
    for (int n = 0; n < NUM_AXES; n++) begin
      if (res_check[n]) begin
        int r;
        bit down;
        r = int'(cfg.res_select[n]);
        down = res.fault[r] || !cfg.res_on[r];
        if (down) begin
          for (int e = res_pending[n].size() - 1; e >= 0; e--) begin
            if (res_pending[n][e].land - 4 < longint'(cycle)) res_pending[n].delete(e);
          end
          res_shown[n].has = 1'b0;
          if (!res_down_q[n]) res_quiet[n] = 2;
        end
        res_down_q[n] = down;
      end
      while (res_pending[n].size() != 0 && longint'(cycle) >= res_pending[n][0].land) begin
        res_shown[n] = res_pending[n].pop_front();
      end
      if (res_check[n]) begin
        if (res_quiet[n] > 0) begin
          res_quiet[n]--;
        end else begin
          longint theta_expected;
          longint omega_expected;
          theta_expected = res_theta(n, longint'(cycle));
          omega_expected = res_shown[n].has ? res_shown[n].speed : 0;
          res_checks++;
          if (cfg.enc_status[n][ST_THETA] != 32'(theta_expected))
            fail($sformatf(
                 "axis %0d cycle %0d: resolver theta 0x%08h, expected 0x%08h",
                 n,
                 cycle,
                 cfg.enc_status[n][ST_THETA],
                 32'(theta_expected)
                 ));
          if (longint'(angle.omega[n]) != omega_expected ||
              cfg.enc_status[n][ST_OMEGA] != 32'(omega_expected))
            fail($sformatf(
                 "axis %0d cycle %0d: resolver omega %0d, status 0x%08h, expected %0d",
                 n,
                 cycle,
                 angle.omega[n],
                 cfg.enc_status[n][ST_OMEGA],
                 omega_expected
                 ));
          if (omega_expected > 0 && cfg.enc_status[n][ST_THETA] < res_last_theta[n]) res_wraps++;
          if (omega_expected < 0 && cfg.enc_status[n][ST_THETA] > res_last_theta[n]) res_wraps++;
        end
        res_last_theta[n] = cfg.enc_status[n][ST_THETA];
      end
    end
  end

  // the model forgets the axis's updates when its resolver restarts or is deselected
  task automatic res_forget(input int n);
    res_shown[n].has = 1'b0;
    res_pending[n].delete();
    res_quiet[n] = 2;
  endtask

  task automatic res_select(input int n, input int r);
    cfg.res_select[n] = RES_W'(r);
    cfg.res_source[n] = 1'b1;
    aligned[n] = 1'b0;
    check_theta[n] = 1'b0;
    res_forget(n);
    res_check[n] = 1'b1;
  endtask

  task automatic res_deselect(input int n);
    cfg.res_source[n] = 1'b0;
    res_check[n] = 1'b0;
    res_forget(n);
  endtask

  // drives one update in the current cycle; the caller ends the pulse
  task automatic drive_update(input int r, input sid_angle_t angle_value, input longint speed,
                              input int age);
    res.update_valid = 1'b1;
    res.update_res   = RES_W'(r);
    res.update_angle = angle_value;
    res.update_speed = sid_omega_t'(speed);
    res.update_age   = RES_AGE_W'(age);
    for (int n = 0; n < NUM_AXES; n++) begin
      if (cfg.res_source[n] && int'(cfg.res_select[n]) == r && cfg.res_on[r]) begin
        longint poles;
        res_track_t entry;
        poles = longint'(cfg.cfg[n][ENC_POLES][7:0]);
        entry.has = 1'b1;
        entry.base = modulo(poles * longint'(angle_value), ANGLE_WRAP);
        entry.speed = saturate(poles * speed);
        entry.stamp = longint'(cycle) - longint'(age);
        entry.land = longint'(cycle) + 4;
        res_pending[n].push_back(entry);
      end
    end
  endtask

  task automatic send_update(input int r, input sid_angle_t angle_value, input longint speed,
                             input int age);
    drive_update(r, angle_value, speed, age);
    @(negedge clk);
    res.update_valid = 1'b0;
  endtask

  function automatic longint random_speed(input longint limit);
    return longint'($urandom_range(2 * 32'(limit))) - limit;
  endfunction

  task automatic check_valid(input int n, input bit expected, input string name);
    // READY keeps its encoder meaning on an encoder axis
    if (angle.valid[n] !== expected ||
        (cfg.res_source[n] && cfg.enc_status[n][ST_FLAGS][0] !== expected))
      fail($sformatf(
           "axis %0d: %s: angle valid %0b, READY %0b, expected %0b",
           n,
           name,
           angle.valid[n],
           cfg.enc_status[n][ST_FLAGS][0],
           expected
           ));
  endtask

  task automatic test_resolver_formula();
    $display("resolver: angle and speed against the formula, ratio, offset, ages");
    cfg.cfg[0][ENC_POLES] = 4;
    cfg.cfg[0][ENC_OFFSET] = 32'h1234_5678;
    cfg.res_on = 8'b0000_0010;
    res.angle_valid = 8'b0000_0010;
    res_select(0, 1);
    wait_cycles(6);
    if (angle.valid[0]) fail("resolver angle valid before the first update");
    for (int round = 0; round < 60; round++) begin
      int r;
      r = (round % 7 == 3) ? 5 : 1;
      if (round == 20) cfg.cfg[0][ENC_POLES] = 7;
      if (round == 30) cfg.cfg[0][ENC_POLES] = 1;
      if (round == 40) cfg.cfg[0][ENC_POLES] = 255;
      send_update(r, $urandom(), random_speed((round < 40) ? 64'h0800_0000 : 64'h0080_0000),
                  (round % 10 == 9) ? 65535 : $urandom_range(3000));
      wait_cycles((round % 5 == 0) ? $urandom_range(3) : $urandom_range(400, 5));
      if (round == 10 || round == 50) begin
        cfg.cfg[0][ENC_OFFSET] = $urandom();
        res_quiet[0] = 2;
      end
    end
    wait_cycles(50);
    check_valid(0, 1'b1, "after updates");
    if (cfg.enc_status[0][ST_FLAGS][1]) fail("CFG_ERROR with POLE_PAIRS 255");
    for (int n = 1; n < NUM_AXES; n++) check_valid(n, 1'b1, "encoder axis");
  endtask

  task automatic test_resolver_speed();
    int wraps;
    $display("resolver: wrap at high speed and saturation");
    cfg.cfg[0][ENC_POLES] = 1;
    wraps = res_wraps;
    send_update(1, 32'hFFFF_F000, 64'h7FFF_0000, 12);
    wait_cycles(3000);
    send_update(1, 32'h0000_0100, -64'h7FFF_FFFF, 65535);
    wait_cycles(3000);
    cfg.cfg[0][ENC_POLES] = 3;
    send_update(1, 32'h8000_0001, 64'd700_000_000, 65535);
    wait_cycles(2000);
    if (res_wraps - wraps < 12) fail($sformatf("only %0d wraps at high speed", res_wraps - wraps));

    // saturation at the limits and at -2^31
    cfg.cfg[0][ENC_POLES] = 255;
    send_update(1, $urandom(), 64'd8421504, 100);
    wait_cycles(20);
    send_update(1, $urandom(), 64'd8421505, 100);
    wait_cycles(20);
    if (angle.omega[0] != 32'h7FFF_FFFF) fail("speed not saturated high");
    send_update(1, $urandom(), -64'd8421505, 100);
    wait_cycles(20);
    if (angle.omega[0] != -32'sh7FFF_FFFF) fail("speed not saturated low");
    send_update(1, $urandom(), 64'h7FFF_FFFF, 200);
    wait_cycles(20);
    cfg.cfg[0][ENC_POLES] = 2;
    send_update(1, $urandom(), -64'h4000_0000, 300);
    wait_cycles(20);
    if (angle.omega[0] != -32'sh7FFF_FFFF) fail("-2^31 not saturated to -(2^31 - 1)");
    send_update(1, $urandom(), 64'h3FFF_FFFF, 300);
    wait_cycles(20);
    if (angle.omega[0] != 32'h7FFF_FFFE) fail("largest unsaturated speed");
  endtask

  task automatic test_resolver_valid();
    $display("resolver: angle valid, pole pairs 0 and the fault level");
    cfg.cfg[0][ENC_POLES] = 5;
    send_update(1, $urandom(), random_speed(64'h0100_0000), 40);
    wait_cycles(10);
    check_valid(0, 1'b1, "valid resolver");
    res.angle_valid[1] = 1'b0;
    wait_cycles(2);
    check_valid(0, 1'b0, "resolver not valid");
    send_update(1, $urandom(), random_speed(64'h0100_0000), 40);
    wait_cycles(10);
    check_valid(0, 1'b0, "update while the resolver is not valid");
    res.angle_valid[1] = 1'b1;
    wait_cycles(2);
    check_valid(0, 1'b1, "resolver valid again");

    // no pole pairs: configuration error, never valid, angle at OFFSET
    cfg.cfg[0][ENC_POLES] = 0;
    wait_cycles(2);
    check_valid(0, 1'b0, "POLE_PAIRS 0");
    if (!cfg.enc_status[0][ST_FLAGS][1]) fail("CFG_ERROR not set with POLE_PAIRS 0");
    send_update(1, $urandom(), random_speed(64'h0100_0000), 40);
    wait_cycles(10);
    check_valid(0, 1'b0, "POLE_PAIRS 0 after an update");
    cfg.cfg[0][ENC_POLES] = 5;
    send_update(1, $urandom(), random_speed(64'h0100_0000), 40);
    wait_cycles(10);
    check_valid(0, 1'b1, "POLE_PAIRS 5 again");
    if (cfg.enc_status[0][ST_FLAGS][1]) fail("CFG_ERROR stays with POLE_PAIRS 5");

    // the fault level of the resolver, not the encoder flags, drives the trip cause
    cfg.cfg[0][ENC_INDEX] = HALL_CHECK;
    hall[2:0] = 3'b111;
    wait_cycles(10);
    if (fault.encoder[0]) fail("encoder flag reached the trip cause of a resolver axis");
    @(negedge clk);
    res.fault[1] = 1'b1;
    #0.5;
    if (!fault.encoder[0]) fail("resolver fault level did not reach the trip cause");
    wait_cycles(3);
    check_valid(0, 1'b0, "fault level");
    send_update(1, $urandom(), random_speed(64'h0100_0000), 40);
    wait_cycles(10);
    if (!fault.encoder[0]) fail("fault level lost");
    res.fault[5] = 1'b1;
    res.fault[1] = 1'b0;
    #0.5;
    if (fault.encoder[0]) fail("fault of another resolver reached the axis");
    res.fault[5] = 1'b0;

    // the encoder flags return with the encoder source
    res_deselect(0);
    wait_cycles(3);
    if (!fault.encoder[0]) fail("encoder flag lost with the encoder source");
    check_valid(0, 1'b1, "encoder source");
    hall[2:0] = 3'b001;
    cfg.cfg[0][ENC_INDEX] = 0;
    wait_cycles(10);
    if (fault.encoder[0]) fail("hall flag stays on a valid code");
  endtask

  task automatic test_resolver_restart();
    $display("resolver: restart, re-selection, resolver off, two axes");
    cfg.cfg[0][ENC_POLES] = 3;
    res_select(0, 1);
    wait_cycles(4);
    send_update(1, $urandom(), random_speed(64'h0100_0000), 100);
    wait_cycles(20);

    // the update whose check fails is not shown: the level rises in the cycle after it
    drive_update(1, $urandom(), random_speed(64'h0100_0000), 100);
    @(negedge clk);
    res.update_valid = 1'b0;
    res.fault[1] = 1'b1;
    wait_cycles(200);
    send_update(1, $urandom(), random_speed(64'h0100_0000), 100);
    wait_cycles(100);
    check_valid(0, 1'b0, "fault level");

    // the first update after the restart: the level falls in the cycle after it
    drive_update(1, $urandom(), random_speed(64'h0100_0000), 100);
    @(negedge clk);
    res.update_valid = 1'b0;
    res.fault[1] = 1'b0;
    wait_cycles(5);
    check_valid(0, 1'b1, "after the restart");
    wait_cycles(100);

    // re-selection: the angle waits at OFFSET for the new resolver, the old one is ignored
    cfg.res_on[2] = 1'b1;
    res.angle_valid[2] = 1'b1;
    send_update(1, $urandom(), random_speed(64'h0100_0000), 100);
    res_select(0, 2);
    wait_cycles(10);
    check_valid(0, 1'b0, "selected resolver without an update");
    send_update(1, $urandom(), random_speed(64'h0100_0000), 100);
    wait_cycles(50);
    send_update(2, $urandom(), random_speed(64'h0100_0000), 2000);
    wait_cycles(10);
    check_valid(0, 1'b1, "new resolver after its update");

    // resolver off: no angle, not valid
    @(negedge clk);
    cfg.res_on[2] = 1'b0;
    res.angle_valid[2] = 1'b0;
    wait_cycles(5);
    check_valid(0, 1'b0, "resolver off");
    send_update(2, $urandom(), random_speed(64'h0100_0000), 100);
    wait_cycles(20);
    cfg.res_on[2] = 1'b1;
    res.angle_valid[2] = 1'b1;
    send_update(2, $urandom(), random_speed(64'h0100_0000), 100);
    wait_cycles(20);

    // two axes, updates in consecutive cycles and one of a resolver nobody takes
    cfg.cfg[2][ENC_POLES] = 11;
    cfg.cfg[2][ENC_OFFSET] = $urandom();
    cfg.res_on[6] = 1'b1;
    res.angle_valid[6] = 1'b1;
    res_select(2, 6);
    wait_cycles(4);
    for (int round = 0; round < 30; round++) begin
      @(negedge clk);
      drive_update(2, $urandom(), random_speed(64'h0100_0000), $urandom_range(500));
      @(negedge clk);
      drive_update(6, $urandom(), random_speed(64'h0100_0000), $urandom_range(500));
      @(negedge clk);
      drive_update(3, $urandom(), random_speed(64'h0100_0000), $urandom_range(500));
      @(negedge clk);
      drive_update(6, $urandom(), random_speed(64'h0100_0000), $urandom_range(500));
      @(negedge clk);
      res.update_valid = 1'b0;
      wait_cycles($urandom_range(60));
    end
    wait_cycles(20);
    check_valid(0, 1'b1, "axis 0 beside axis 2");
    check_valid(2, 1'b1, "axis 2 beside axis 0");
  endtask

  // vertex and output angles of a resolver axis take no pin latency
  task automatic test_resolver_events();
    int checked;
    $display("resolver: event angles without pin latency");
    checked = requests_checked;
    cfg.cfg[0][ENC_ADVANCE] = 700;
    cfg.cfg[0][PWM_DELAY] = 300;
    cfg.cfg[2][ENC_ADVANCE] = 20;
    cfg.cfg[2][PWM_DELAY] = 900;
    for (int round = 0; round < 20; round++) begin
      send_update(2, $urandom(), random_speed(64'h1000_0000), $urandom_range(500));
      send_update(6, $urandom(), random_speed(64'h1000_0000), $urandom_range(500));
      wait_cycles($urandom_range(10));
      events.sample_event = 4'b0101;
      events.job_event = 4'b0101;
      @(negedge clk);
      events.sample_event = '0;
      events.job_event = '0;
      wait_cycles(40);
    end
    if (requests_checked - checked != 80) fail("resolver axes: requests missing");
    res_deselect(0);
    res_deselect(2);
    wait_cycles(10);
  endtask

  // A core reset drops the update that the axis holds, so the angle is not valid in reset nor
  // after it until the first update that the axis takes.
  task automatic test_resolver_reset();
    $display("resolver: angle valid through a core reset");
    cfg.cfg[0][ENC_POLES] = 3;
    cfg.res_on[1] = 1'b1;
    res.angle_valid[1] = 1'b1;
    res_select(0, 1);
    wait_cycles(4);
    send_update(1, $urandom(), random_speed(64'h0100_0000), 100);
    wait_cycles(10);
    check_valid(0, 1'b1, "before the reset");

    // reset with the resolver still valid, as after a reset of the core alone
    res_check[0] = 1'b0;
    for (int n = 0; n < NUM_AXES; n++) begin
      check_theta[n] = 1'b0;
      aligned[n] = 1'b0;
    end
    @(negedge clk);
    rst_n = 1'b0;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      #0.3;
      if (angle.valid[0] !== 1'b0) fail($sformatf("axis 0: angle valid in reset cycle %0d", i + 1));
    end
    rst_n = 1'b1;
    #0.3;
    if (angle.valid[0] !== 1'b0) fail("axis 0: angle valid in the first cycle after reset");
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      #0.3;
      if (angle.valid[0] !== 1'b0)
        fail($sformatf("axis 0: angle valid %0d cycles after reset without an update", i + 2));
    end

    // the first update after the reset makes the angle valid again
    send_update(1, $urandom(), random_speed(64'h0100_0000), 100);
    wait_cycles(10);
    check_valid(0, 1'b1, "first update after the reset");
    res_deselect(0);
    wait_cycles(10);
  endtask

  `include "tb_angle_sensorless.svh"
  `include "tb_angle_index.svh"
  `include "tb_angle_park.svh"

  string test_name;

  initial begin
    errors = 0;
    cycle = 0;
    step = 0;
    position_checks = 0;
    true_error_max = 0.0;
    theta_error_max = 0.0;
    requests_checked = 0;
    last_work_cycle = 0;
    ready = 1'b1;
    hall = {NUM_AXES{3'b001}};
    events.sample_event = '0;
    events.job_event = '0;
    cfg.axis_enable = '1;
    cfg.res_on = '0;
    res_checks = 0;
    res_wraps = 0;
    res.update_valid = 1'b0;
    res.update_res = '0;
    res.update_angle = '0;
    res.update_speed = '0;
    res.update_age = '0;
    res.angle_valid = '0;
    res.fault = '0;
    res.update_obs = 1'b0;
    res.obs_valid = '0;
    cfg.sensorless = '0;
    cfg.rearm = '0;
    pm.parked = 1'b0;
    sl_gen = 1'b0;
    sl_checks = 0;
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.angle_src[n] = ANGLE_ENCODER;
      cfg.res_source[n] = 1'b0;
      cfg.res_select[n] = '0;
      res_check[n] = 1'b0;
      res_quiet[n] = 0;
      res_shown[n].has = 1'b0;
      res_down_q[n] = 1'b0;
      res_last_theta[n] = '0;
      for (int word = 0; word < CFG_WORDS; word++) cfg.cfg[n][word] = '0;
      position_num[n] = 0;
      speed_num[n] = 0;
      speed_den[n] = 1;
      model_cpr[n] = 1 << 24;
      override_pins[n] = 1'b0;
      check_position[n] = 1'b0;
      check_theta[n] = 1'b0;
      aligned[n] = 1'b0;
      count_origin[n] = 0;
      model_poles[n] = 1;
      glitch[n] = 0;
      index_events[n] = 0;
      park_waiting[n] = 1'b0;
      out_waiting[n] = 1'b0;
      window_edges[n] = -1;
      for (int word = 0; word < SL_CFG_WORDS; word++) cfg.sl_cfg[n][word] = '0;
      sl_reset_model(n);
      sl_model_entries[n] = 0;
      valid_want[n] = 1'b0;
      run_low_before[n] = 1'b1;
      slot_fail[n] = 1'b0;
      dut_mode_before[n] = MODE_OFF;
    end
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(300);

    if (!$value$plusargs("test=%s", test_name)) test_name = "";

    if (test_name == "park_events") begin
      test_park_events();
      if (errors == 0 && park_points == PARK_POINTS && requests_checked > 150) begin
        $display("TEST PASSED tb_angle %s", test_name);
      end else begin
        $error("%0d errors", errors);
        $display("TEST FAILED tb_angle %s", test_name);
      end
      $finish;
    end else if (test_name == "index_timing") begin
      test_index_timing();
      if (errors == 0 && index_cases == 37 && index_checks > 5000) begin
        $display("TEST PASSED tb_angle %s", test_name);
      end else begin
        $error("%0d errors", errors);
        $display("TEST FAILED tb_angle %s", test_name);
      end
      $finish;
    end else if (test_name != "") begin
      run_sensorless(test_name);
      if (errors == 0 && sl_checks > 10000) begin
        $display("TEST PASSED tb_angle %s", test_name);
      end else begin
        $error("%0d errors", errors);
        $display("TEST FAILED tb_angle %s", test_name);
      end
      $finish;
    end else begin
      test_divider();
      test_max_speed(0, 0);
      test_max_speed(0, 2);
      test_checks(1);
      test_speed(2);
      test_stop(3);
      test_hall();
      test_hall_source(3);
      test_events();
      test_resolver_formula();
      test_resolver_speed();
      test_resolver_valid();
      test_resolver_restart();
      test_resolver_events();
      test_resolver_reset();

      $display("position checks %0d, requests checked %0d", position_checks, requests_checked);
      $display("resolver angle checks %0d, wraps %0d", res_checks, res_wraps);
      $display("sensorless checks %0d", sl_checks);
      $display("largest error in counts: theta %0.3f, requested angles %0.3f", theta_error_max,
               true_error_max);
      if (errors == 0 && position_checks > 5000 && requests_checked > 300 &&
          res_checks > 20000) begin
        $display("TEST PASSED tb_angle");
      end else begin
        $error("%0d errors", errors);
        $display("TEST FAILED tb_angle");
      end
      $finish;
    end
  end

endmodule
