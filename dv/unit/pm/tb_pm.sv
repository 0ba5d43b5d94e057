module tb_pm;
  import sid_pkg::*;

  localparam longint WATCHDOG_CYCLES = 200_000;

  typedef enum int {
    M_RUN,
    M_STOP,
    M_PARKED,
    M_WAKE
  } model_state_e;

  logic clk;
  logic rst_n;
  logic presetn;
  longint cycle;
  int errors;

  sid_cfg_if cfg ();
  sid_pm_if pm ();
  sid_angle_if angle ();

  logic clk_dp;
  logic clk_cordic;
  logic [NUM_AXES-1:0] clk_axis;
  logic [NUM_AXES-1:0] clk_filter;
  logic clk_res;
  logic clk_cap;

  sid_pm u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .presetn_i(presetn),
      .cfg(cfg),
      .pm(pm),
      .angle(angle),
      .clk_dp_o(clk_dp),
      .clk_cordic_o(clk_cordic),
      .clk_axis_o(clk_axis),
      .clk_filter_o(clk_filter),
      .clk_res_o(clk_res),
      .clk_cap_o(clk_cap)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // test controls, driven on the falling edge
  logic tb_rst_n;
  logic tb_presetn;
  logic tb_park;
  logic [NUM_AXES-1:0] tb_axis_enable;
  logic tb_dp_request;
  logic tb_dp_busy;
  logic tb_req_valid;
  logic tb_req_wake;
  logic tb_angle_busy;
  logic tb_cordic_busy;
  logic tb_cap_busy;
  logic [NUM_AXES-1:0] tb_lend;
  logic [CH_PER_AXIS-1:0] tb_ch_enable[NUM_AXES];
  logic [NUM_RES-1:0] tb_res_on;
  logic tb_res_busy;
  logic tb_obs_busy;
  logic [NUM_AXES-1:0] tb_sensorless;

  always @(negedge clk) begin
    rst_n = tb_rst_n;
    presetn = tb_presetn;
    cfg.park_request = tb_park;
    cfg.axis_enable = tb_axis_enable;
    pm.dp_request = tb_dp_request;
    pm.dp_busy = tb_dp_busy;
    angle.req_valid = tb_req_valid;
    angle.req_wake = tb_req_wake;
    angle.busy = tb_angle_busy;
    pm.cordic_busy = tb_cordic_busy;
    pm.cap_busy = tb_cap_busy;
    cfg.lend = tb_lend;
    cfg.ch_enable = tb_ch_enable;
    cfg.res_on = tb_res_on;
    pm.res_busy = tb_res_busy;
    pm.res_work = tb_obs_busy;
    cfg.sensorless = tb_sensorless;
  end

  // gated clock edges
  longint edges_dp;
  longint edges_cordic;
  longint edges_axis[NUM_AXES];
  longint edges_filter[NUM_AXES];
  longint edges_res;
  longint edges_cap;

  always @(posedge clk_dp) edges_dp++;
  always @(posedge clk_cordic) edges_cordic++;
  always @(posedge clk_res) edges_res++;
  always @(posedge clk_cap) edges_cap++;
  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis_edges
    always @(posedge clk_axis[n]) edges_axis[n]++;
    always @(posedge clk_filter[n]) edges_filter[n]++;
  end

  // reference model, one step per cycle
  model_state_e m_state;
  int m_age;
  logic m_en_dp_q;
  logic m_en_cordic_q;
  logic [NUM_AXES-1:0] m_en_axis_q;
  logic [NUM_AXES-1:0] m_en_filter_q;
  logic m_en_res_q;
  logic m_en_cap_q;
  logic m_isolate_q;
  longint m_count[PM_COUNT_WORDS];
  int m_parked_events;
  int o_parked_events;
  longint m_cycles_parked;

  // expected outputs in the current cycle
  function automatic logic in_reset();
    return !rst_n || !presetn;
  endfunction

  task automatic compare_outputs();
    logic exp_en_dp;
    logic exp_en_cordic;
    logic [NUM_AXES-1:0] exp_en_axis;
    logic [NUM_AXES-1:0] exp_en_filter;
    logic exp_en_res;
    logic exp_en_cap;
    logic exp_parked;
    logic exp_park_stop;
    logic exp_evt;
    sid_word_t exp_status;
    exp_en_dp = m_en_dp_q || in_reset();
    exp_en_cordic = m_en_cordic_q || in_reset();
    exp_en_axis = m_en_axis_q | {NUM_AXES{in_reset()}};
    exp_en_filter = m_en_filter_q | {NUM_AXES{in_reset()}};
    exp_en_res = m_en_res_q || in_reset();
    exp_en_cap = m_en_cap_q || in_reset();
    exp_parked = (m_state == M_PARKED) || (m_state == M_WAKE);
    exp_park_stop = m_state != M_RUN;
    exp_evt = (m_state == M_PARKED) && (m_age == 1);

    if (pm.en_dp !== exp_en_dp) fail($sformatf("en_dp %b, expected %b", pm.en_dp, exp_en_dp));
    if (pm.en_cordic !== exp_en_cordic) fail("en_cordic differs");
    if (pm.en_axis !== exp_en_axis) begin
      fail($sformatf("en_axis %b, expected %b", pm.en_axis, exp_en_axis));
    end
    if (pm.en_filter !== exp_en_filter) begin
      fail($sformatf("en_filter %b, expected %b", pm.en_filter, exp_en_filter));
    end
    if (pm.en_res !== exp_en_res) fail($sformatf("en_res %b, expected %b", pm.en_res, exp_en_res));
    if (pm.en_cap !== exp_en_cap) fail("en_cap differs");
    if (pm.isolate_dp !== m_isolate_q) fail("isolate_dp differs");
    if (pm.parked !== exp_parked) fail($sformatf("parked %b, expected %b", pm.parked, exp_parked));
    if (pm.park_stop !== exp_park_stop) fail("park_stop differs");
    if (cfg.evt_parked !== exp_evt) fail("evt_parked differs");
    for (int w = 0; w < PM_COUNT_WORDS; w++) begin
      if (cfg.pm_count[w] !== sid_word_t'(m_count[w])) begin
        fail($sformatf("pm_count[%0d] %0d, expected %0d", w, cfg.pm_count[w], m_count[w]));
      end
    end
    exp_status = '0;
    exp_status[0] = exp_parked;
    exp_status[1] = exp_park_stop;
    exp_status[3:2] = 2'(m_state);
    exp_status[4] = exp_en_dp;
    exp_status[5] = exp_en_cordic;
    exp_status[9:6] = exp_en_filter;
    exp_status[10] = exp_en_cap;
    exp_status[11] = m_isolate_q;
    exp_status[15:12] = exp_en_axis;
    exp_status[16] = exp_en_res;
    if (cfg.glb_status !== exp_status) begin
      fail($sformatf("glb_status %h, expected %h", cfg.glb_status, exp_status));
    end
    o_parked_events += int'(cfg.evt_parked);

    // counters follow the enables of this cycle at the next edge
    if (!rst_n) begin
      for (int w = 0; w < PM_COUNT_WORDS; w++) m_count[w] = 0;
    end else begin
      m_count[PM_COUNT_TOTAL]++;
      m_count[PM_COUNT_DP] += longint'(exp_en_dp);
      m_count[PM_COUNT_CORDIC] += longint'(exp_en_cordic);
      for (int n = 0; n < NUM_AXES; n++) begin
        m_count[PM_COUNT_FILTER0+n] += longint'(exp_en_filter[n]);
        m_count[PM_COUNT_MOD0+n] += longint'(exp_en_axis[n]);
      end
      m_count[PM_COUNT_CAP] += longint'(exp_en_cap);
      m_count[PM_COUNT_RES] += longint'(exp_en_res);
      if (exp_evt) m_parked_events++;
      if (m_state == M_PARKED) m_cycles_parked++;
    end
  endtask

  task automatic model_step();
    logic idle;
    model_state_e next;
    idle = !pm.dp_request && !pm.dp_busy && !angle.req_valid && !angle.busy && !pm.cordic_busy &&
        !pm.res_work;

    if (in_reset()) begin
      m_en_dp_q = 1'b1;
      m_en_cordic_q = 1'b1;
      m_en_axis_q = '1;
      m_en_filter_q = '1;
      m_en_res_q = 1'b1;
      m_en_cap_q = 1'b1;
    end else begin
      m_en_dp_q = pm.dp_request || pm.dp_busy;
      m_en_cordic_q = angle.req_valid || angle.req_wake || pm.cordic_busy;
      m_en_axis_q = (m_state == M_PARKED) ? '0 : cfg.axis_enable;
      for (int n = 0; n < NUM_AXES; n++) begin
        m_en_filter_q[n] = m_en_axis_q[n] || (cfg.lend[n] && (cfg.ch_enable[n] != '0));
      end
      // a sensorless axis that is enabled keeps the resolver domain on, except while parked
      m_en_res_q = (cfg.res_on != '0) || pm.res_busy ||
          (((cfg.sensorless & cfg.axis_enable) != '0) && m_state != M_PARKED && m_state != M_WAKE);
      m_en_cap_q = pm.cap_busy && !(m_state == M_PARKED || m_state == M_WAKE);
    end
    m_isolate_q = !rst_n || !(pm.dp_request || pm.dp_busy);

    if (!rst_n) begin
      next = M_RUN;
    end else begin
      next = m_state;
      case (m_state)
        M_RUN: if (cfg.park_request) next = M_STOP;
        M_STOP: begin
          if (!cfg.park_request) next = M_RUN;
          else if ((m_age >= 2) && idle) next = M_PARKED;
        end
        M_PARKED: if (!cfg.park_request) next = M_WAKE;
        M_WAKE: if (m_age >= 2) next = M_RUN;
        default: next = M_RUN;
      endcase
    end
    if (next != m_state || !rst_n) begin
      m_age = 1;
    end else begin
      m_age++;
    end
    m_state = next;
  endtask

  logic model_started;

  always @(posedge clk) begin
    if (model_started) begin
      compare_outputs();
      model_step();
    end
    cycle++;
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic idle_inputs();
    tb_park = 1'b0;
    tb_axis_enable = '0;
    tb_dp_request = 1'b0;
    tb_dp_busy = 1'b0;
    tb_req_valid = 1'b0;
    tb_req_wake = 1'b0;
    tb_angle_busy = 1'b0;
    tb_cordic_busy = 1'b0;
    tb_cap_busy = 1'b0;
    tb_lend = '0;
    for (int n = 0; n < NUM_AXES; n++) tb_ch_enable[n] = '0;
    tb_res_on = '0;
    tb_res_busy = 1'b0;
    tb_obs_busy = 1'b0;
    tb_sensorless = '0;
  endtask

  task automatic core_reset(input int length);
    tb_rst_n = 1'b0;
    wait_cycles(length);
    tb_rst_n = 1'b1;
    wait_cycles(1);
  endtask

  // one gated edge per cycle with the enable high, counted from a base taken between edges
  longint base_edges[PM_COUNT_WORDS];
  longint base_count[PM_COUNT_WORDS];

  function automatic longint edges_of(input int word);
    case (word)
      PM_COUNT_DP: return edges_dp;
      PM_COUNT_CORDIC: return edges_cordic;
      PM_COUNT_CAP: return edges_cap;
      PM_COUNT_RES: return edges_res;
      default: begin
        if (word >= PM_COUNT_MOD0) return edges_axis[word-PM_COUNT_MOD0];
        return edges_filter[word-PM_COUNT_FILTER0];
      end
    endcase
  endfunction

  task automatic clear_edges();
    for (int w = PM_COUNT_DP; w < PM_COUNT_WORDS; w++) begin
      base_edges[w] = edges_of(w);
      base_count[w] = m_count[w];
    end
  endtask

  task automatic check_gated_edges(input string name);
    for (int w = PM_COUNT_DP; w < PM_COUNT_WORDS; w++) begin
      if (edges_of(w) - base_edges[w] != m_count[w] - base_count[w]) begin
        fail($sformatf(
             "%s: %0d gated edges in domain %0d, expected %0d",
             name,
             edges_of(
                 w
             ) - base_edges[w],
             w,
             m_count[w] - base_count[w]
             ));
      end
    end
  endtask

  task automatic test_reset_enables();
    idle_inputs();
    tb_rst_n   = 1'b0;
    tb_presetn = 1'b0;
    wait_cycles(3);
    if (!pm.en_dp || !pm.en_cordic || (pm.en_axis != '1) || !pm.en_cap) fail("enables in reset");
    if ((pm.en_filter != '1) || !pm.en_res) fail("filter and resolver enables in reset");
    tb_presetn = 1'b1;
    wait_cycles(2);
    if (!pm.en_dp || (pm.en_axis != '1)) fail("enables in core reset");
    tb_rst_n = 1'b1;
    wait_cycles(3);
    if (pm.en_dp || pm.en_cordic || (pm.en_axis != '0) || pm.en_cap) fail("enables after reset");
    if ((pm.en_filter != '0) || pm.en_res) fail("filter and resolver enables after reset");
    tb_presetn = 1'b0;
    wait_cycles(3);
    if (!pm.en_dp || (pm.en_axis != '1) || !pm.en_cap) fail("enables in host reset");
    if ((pm.en_filter != '1) || !pm.en_res) fail("filter and resolver enables in host reset");
    tb_presetn = 1'b1;
    wait_cycles(3);
    core_reset(2);
    clear_edges();
  endtask

  task automatic test_domains();
    tb_dp_request = 1'b1;
    wait_cycles(1);
    tb_dp_request = 1'b0;
    tb_dp_busy = 1'b1;
    wait_cycles(20);
    tb_dp_busy   = 1'b0;
    tb_req_valid = 1'b1;
    wait_cycles(2);
    tb_req_valid   = 1'b0;
    tb_cordic_busy = 1'b1;
    wait_cycles(17);
    tb_cordic_busy = 1'b0;
    tb_cap_busy = 1'b1;
    wait_cycles(5);
    tb_cap_busy = 1'b0;
    tb_axis_enable = 4'b0101;
    wait_cycles(10);
    tb_axis_enable = 4'b1111;
    wait_cycles(10);
    check_gated_edges("domains");
  endtask

  task automatic test_park();
    int parked_before;
    parked_before = m_parked_events;
    tb_axis_enable = 4'b1011;
    tb_dp_busy = 1'b1;
    tb_park = 1'b1;
    wait_cycles(10);
    if (!pm.park_stop || pm.parked) fail("park: stop while the datapath is busy");
    tb_dp_busy = 1'b0;
    tb_cordic_busy = 1'b1;
    wait_cycles(4);
    if (pm.parked) fail("park: entered while the cordic is busy");
    tb_cordic_busy = 1'b0;
    wait_cycles(6);
    if (!pm.parked || (pm.en_axis != '0) || pm.en_dp) fail("park: not parked");
    wait_cycles(10);
    tb_cap_busy = 1'b1;
    wait_cycles(2);
    if (pm.en_cap) fail("park: capture domain enabled while parked");
    tb_cap_busy = 1'b0;
    wait_cycles(8);
    tb_park = 1'b0;
    wait_cycles(6);
    if (pm.parked || pm.park_stop || (pm.en_axis != 4'b1011)) fail("park: not left");
    if (m_parked_events != parked_before + 1) fail("park: parked event count");

    // request withdrawn during the stop phase
    tb_dp_request = 1'b1;
    tb_park = 1'b1;
    wait_cycles(5);
    tb_park = 1'b0;
    wait_cycles(3);
    tb_dp_request = 1'b0;
    wait_cycles(3);
    if (m_parked_events != parked_before + 1 || pm.park_stop) fail("park: aborted stop");

    // the shortest park
    tb_park = 1'b1;
    wait_cycles(3);
    tb_park = 1'b0;
    wait_cycles(6);
    check_gated_edges("park");
  endtask

  // Park entry waits for angle and observer work. The last change is made on a clock edge, so the
  // first cycle without work is known exactly.
  task automatic test_park_work();
    int parked_before;
    sid_word_t cordic_before;
    idle_inputs();
    wait_cycles(4);
    parked_before = m_parked_events;
    tb_axis_enable = 4'b0011;
    tb_angle_busy = 1'b1;
    tb_park = 1'b1;
    wait_cycles(12);
    if (!pm.park_stop || pm.parked) fail("park work: entered with angle work");
    tb_obs_busy = 1'b1;
    wait_cycles(2);
    tb_angle_busy = 1'b0;
    wait_cycles(12);
    if (pm.parked) fail("park work: entered with observer work");

    // one or the other in every cycle
    for (int i = 0; i < 12; i++) begin
      tb_angle_busy = i % 2 == 0;
      tb_obs_busy   = i % 2 != 0;
      wait_cycles(1);
    end
    tb_angle_busy = 1'b0;
    tb_obs_busy   = 1'b1;
    wait_cycles(2);
    if (pm.parked) fail("park work: entered with alternating work");

    @(posedge clk);
    pm.res_work <= 1'b0;
    tb_obs_busy = 1'b0;
    @(negedge clk);
    if (pm.parked) fail("park work: parked in the first cycle without work");

    // an event in the first cycle of park shows as angle work and starts nothing
    @(posedge clk);
    angle.busy <= 1'b1;
    tb_angle_busy = 1'b1;
    @(negedge clk);
    if (!pm.parked || !cfg.evt_parked) fail("park work: not parked after the cycle without work");
    cordic_before = cfg.pm_count[PM_COUNT_CORDIC];
    @(posedge clk);
    angle.busy <= 1'b0;
    tb_angle_busy = 1'b0;
    for (int i = 0; i < 20; i++) begin
      tb_angle_busy = i % 7 == 3;
      tb_obs_busy   = i % 5 == 1;
      wait_cycles(1);
      if (pm.en_cordic || pm.en_dp || !pm.parked) fail("park work: cordic or datapath enabled");
    end
    tb_angle_busy = 1'b0;
    tb_obs_busy   = 1'b0;
    if (cfg.pm_count[PM_COUNT_CORDIC] != cordic_before) begin
      fail("park work: PM_COUNT CORDIC advanced in park");
    end
    tb_park = 1'b0;
    wait_cycles(6);
    if (pm.parked || pm.park_stop) fail("park work: not left");

    // work that ends in the first stop cycle leaves the entry to the guard
    @(posedge clk);
    cfg.park_request <= 1'b1;
    angle.busy <= 1'b1;
    pm.res_work <= 1'b1;
    tb_park = 1'b1;
    tb_angle_busy = 1'b1;
    tb_obs_busy = 1'b1;
    @(posedge clk);
    @(posedge clk);
    angle.busy <= 1'b0;
    pm.res_work <= 1'b0;
    tb_angle_busy = 1'b0;
    tb_obs_busy = 1'b0;
    @(negedge clk);
    if (!pm.park_stop || pm.parked) fail("park work: guard cycle");
    @(negedge clk);
    if (!pm.parked) fail("park work: entry later than the guard");
    tb_park = 1'b0;
    wait_cycles(6);
    if (m_parked_events != parked_before + 2) fail("park work: parked event count");
    check_gated_edges("park work");
  endtask

  task automatic test_reset_in_park();
    tb_axis_enable = 4'b1111;
    tb_park = 1'b1;
    wait_cycles(10);
    if (!pm.parked) fail("reset in park: not parked");

    // host reset alone: the host clears the park request and the enables
    tb_presetn = 1'b0;
    tb_park = 1'b0;
    tb_axis_enable = '0;
    wait_cycles(4);
    tb_presetn = 1'b1;
    wait_cycles(6);
    if (pm.parked || (pm.en_axis != '0)) fail("reset in park: host reset");
    check_gated_edges("host reset");

    // core reset in park
    tb_axis_enable = 4'b0011;
    tb_park = 1'b1;
    wait_cycles(10);
    tb_rst_n = 1'b0;
    wait_cycles(3);
    tb_rst_n = 1'b1;
    clear_edges();
    wait_cycles(1);
    if (pm.parked || !pm.park_stop) fail("reset in park: core reset restarts park entry");
    tb_park = 1'b0;
    wait_cycles(10);
    check_gated_edges("core reset");
  endtask

  // one-cycle host reset driven from the clock edge, as the host's reset flop drives it
  task automatic edge_host_reset(input string name);
    @(posedge clk);
    presetn <= 1'b0;
    tb_presetn = 1'b0;
    @(negedge clk);
    if (!pm.en_res || (pm.en_axis != '1) || !pm.en_cap) begin
      fail({name, ": enables in the reset cycle"});
    end
    @(posedge clk);
    presetn <= 1'b1;
    tb_presetn = 1'b1;
    @(negedge clk);
    if (!pm.en_res || (pm.en_axis != '1)) fail({name, ": enables in the cycle after the reset"});
    @(negedge clk);
    if (pm.en_res || (pm.en_axis != '0) || pm.en_cap) begin
      fail({name, ": enables after the reset"});
    end
  endtask

  task automatic test_edge_reset();
    idle_inputs();
    wait_cycles(4);
    edge_host_reset("edge reset");

    tb_axis_enable = 4'b1111;
    tb_park = 1'b1;
    wait_cycles(10);
    if (!pm.parked) fail("edge reset in park: not parked");
    edge_host_reset("edge reset in park");
    tb_park = 1'b0;
    tb_axis_enable = '0;
    wait_cycles(6);
    check_gated_edges("edge reset");
  endtask

  // The last resolver turns off on a clock edge with res_busy high for that cycle and the next, so
  // the domain runs for exactly two more cycles.
  task automatic resolver_off_busy(input string name);
    @(posedge clk);
    cfg.res_on <= '0;
    pm.res_busy <= 1'b1;
    tb_res_on = '0;
    tb_res_busy = 1'b1;
    for (int i = 0; i < 2; i++) begin
      @(negedge clk);
      if (!pm.en_res) fail($sformatf("%s: resolver domain stopped in busy cycle %0d", name, i + 1));
    end
    @(posedge clk);
    pm.res_busy <= 1'b0;
    tb_res_busy = 1'b0;
    @(negedge clk);
    if (!pm.en_res) fail({name, ": resolver domain stopped in the cycle after busy"});
    @(negedge clk);
    if (pm.en_res) fail({name, ": resolver domain enabled after busy"});
  endtask

  // axis 2 lends pair 0 (resolver 4) while axis 0 runs a motor
  task automatic test_lend_park();
    tb_axis_enable = 4'b0001;
    tb_lend = 4'b0100;
    tb_ch_enable[0] = 4'b1111;
    tb_ch_enable[2] = 4'b0011;
    tb_res_on = 4'b0000;
    wait_cycles(3);
    if (pm.en_filter != 4'b0101 || pm.en_axis != 4'b0001) fail("lend: filter domains");
    if (pm.en_res) fail("lend: resolver domain enabled with no resolver on");
    tb_res_on = NUM_RES'(1) << 4;
    wait_cycles(3);
    if (!pm.en_res) fail("lend: resolver domain not enabled");

    tb_park = 1'b1;
    wait_cycles(12);
    if (!pm.parked) fail("lend: not parked");
    if (pm.en_filter != 4'b0100 || pm.en_axis != '0) fail("lend: filter domains in park");
    if (!pm.en_res) fail("lend: resolver domain stopped in park");

    // the unit stays busy in the cycle in which the last resolver turns off and in the next one
    resolver_off_busy("lend");

    // lending with every channel off needs no filter clock
    tb_ch_enable[2] = 4'b0000;
    wait_cycles(3);
    if (pm.en_filter != '0) fail("lend: filter domain without channels");
    tb_ch_enable[2] = 4'b1000;
    wait_cycles(3);
    if (pm.en_filter != 4'b0100) fail("lend: filter domain of one channel");

    // channels enabled on an axis that does not lend stay stopped in park
    tb_ch_enable[1] = 4'b1111;
    wait_cycles(3);
    if (pm.en_filter != 4'b0100) fail("lend: filter domain of a parked motor axis");

    tb_park = 1'b0;
    wait_cycles(6);
    if (pm.parked || pm.en_filter != 4'b0101 || pm.en_axis != 4'b0001) fail("lend: wake");
    check_gated_edges("lend park");
    idle_inputs();
    wait_cycles(3);
  endtask

  // The resolver domain runs while an enabled axis is sensorless and the block is not parked; the
  // enable follows the condition one cycle late.
  task automatic test_sensorless();
    sid_word_t count_before;
    idle_inputs();
    wait_cycles(4);
    tb_axis_enable = 4'b0001;
    tb_sensorless  = 4'b0010;
    wait_cycles(3);
    if (pm.en_res) fail("sensorless: resolver domain enabled for a disabled sensorless axis");
    tb_sensorless = 4'b0001;
    wait_cycles(3);
    if (!pm.en_res) fail("sensorless: resolver domain not enabled for a sensorless axis");
    count_before = cfg.pm_count[PM_COUNT_RES];
    wait_cycles(25);
    if (cfg.pm_count[PM_COUNT_RES] - count_before != 25) fail("sensorless: PM_COUNT RES");

    // park stops the domain with the motor axes, and it restarts once parked falls
    tb_park = 1'b1;
    while (!pm.parked) begin
      if (!pm.en_res) fail("sensorless: resolver domain stopped before park");
      wait_cycles(1);
    end
    if (!pm.en_res) fail("sensorless: resolver enable fell with parked");
    wait_cycles(1);
    if (pm.en_res) fail("sensorless: resolver domain enabled while parked");

    // a resolver turned on and off in park, and the unit busy after it
    @(posedge clk);
    cfg.res_on <= NUM_RES'(1) << 2;
    tb_res_on = NUM_RES'(1) << 2;
    @(negedge clk);
    if (pm.en_res) fail("sensorless: resolver enable rose with res_on");
    @(negedge clk);
    if (!pm.en_res) fail("sensorless: resolver domain not enabled in park");
    resolver_off_busy("sensorless");
    tb_park = 1'b0;
    while (pm.parked) begin
      if (pm.en_res) fail("sensorless: resolver domain on before parked fell");
      wait_cycles(1);
    end
    if (pm.en_res) fail("sensorless: resolver enable rose with the fall of parked");
    wait_cycles(1);
    if (!pm.en_res) fail("sensorless: resolver domain not back after park");

    // disabling the axis or clearing SENSORLESS stops the domain
    tb_axis_enable = 4'b0000;
    wait_cycles(2);
    if (pm.en_res) fail("sensorless: resolver domain on for a disabled axis");
    tb_axis_enable = 4'b1001;
    tb_sensorless  = 4'b1000;
    wait_cycles(2);
    if (!pm.en_res) fail("sensorless: resolver domain off for axis 3");
    tb_sensorless = 4'b0000;
    wait_cycles(2);
    if (pm.en_res) fail("sensorless: resolver domain on without a sensorless axis");
    check_gated_edges("sensorless");
    idle_inputs();
    wait_cycles(3);
  endtask

  // The request stage raises req_wake in the cycle before it presents a request. The CORDIC clock
  // must then run in the cycle of the request, so the request is accepted as it is presented.
  task automatic test_cordic_wake();
    sid_word_t count_before;
    idle_inputs();
    wait_cycles(4);
    if (pm.en_cordic) fail("cordic wake: enabled while idle");
    count_before = cfg.pm_count[PM_COUNT_CORDIC];
    tb_req_wake = 1'b1;
    @(posedge clk iff angle.req_wake === 1'b1);
    if (pm.en_cordic) fail("cordic wake: enabled in the wake cycle");
    tb_req_wake  = 1'b0;
    tb_req_valid = 1'b1;
    @(negedge clk);
    if (!pm.en_cordic) fail("cordic wake: enable low in the cycle of the request");
    @(posedge clk);
    tb_req_valid = 1'b0;
    @(negedge clk);
    if (!pm.en_cordic) fail("cordic wake: enable low in the cycle after the request");
    @(negedge clk);
    if (pm.en_cordic) fail("cordic wake: enable high two cycles after the request");
    if (cfg.pm_count[PM_COUNT_CORDIC] - count_before != 2) begin
      fail($sformatf("cordic wake: PM_COUNT CORDIC advanced by %0d, expected 2",
                     cfg.pm_count[PM_COUNT_CORDIC] - count_before));
    end

    // a wake with a request held keeps the enable without a gap
    tb_req_wake = 1'b1;
    wait_cycles(1);
    tb_req_valid = 1'b1;
    wait_cycles(3);
    tb_req_wake = 1'b0;
    wait_cycles(2);
    if (!pm.en_cordic) fail("cordic wake: enable low with a request held");
    tb_req_valid = 1'b0;
    wait_cycles(3);
    if (pm.en_cordic) fail("cordic wake: enable high after the request");
    check_gated_edges("cordic wake");
  endtask

  // exact counts of directed enable windows, independent of the model
  task automatic test_counters();
    sid_word_t counts_before[PM_COUNT_WORDS];
    sid_word_t counts_after[PM_COUNT_WORDS];
    int expected[PM_COUNT_WORDS];
    idle_inputs();
    wait_cycles(4);
    counts_before = cfg.pm_count;

    tb_res_on = 4'b1000;
    wait_cycles(50);
    tb_res_on = '0;
    wait_cycles(4);
    tb_lend[1] = 1'b1;
    tb_ch_enable[1] = 4'b1000;
    wait_cycles(30);
    tb_lend[1] = 1'b0;
    wait_cycles(4);
    tb_ch_enable[1]   = 4'b0000;
    tb_axis_enable[3] = 1'b1;
    wait_cycles(20);
    tb_axis_enable[3] = 1'b0;
    wait_cycles(4);
    tb_res_busy = 1'b1;
    wait_cycles(7);
    tb_res_busy = 1'b0;
    wait_cycles(4);
    counts_after = cfg.pm_count;

    // an enable follows its condition one cycle late, so a window of N cycles counts N
    foreach (expected[w]) expected[w] = 0;
    expected[PM_COUNT_TOTAL] = 50 + 4 + 30 + 4 + 20 + 4 + 7 + 4;
    expected[PM_COUNT_RES] = 50 + 7;
    expected[PM_COUNT_FILTER0+1] = 30;
    expected[PM_COUNT_FILTER0+3] = 20;
    expected[PM_COUNT_MOD0+3] = 20;
    foreach (expected[w]) begin
      if (counts_after[w] - counts_before[w] != sid_word_t'(expected[w])) begin
        fail($sformatf(
             "counters: PM_COUNT[%0d] advanced by %0d, expected %0d",
             w,
             counts_after[w] - counts_before[w],
             expected[w]
             ));
      end
    end
  endtask

  task automatic test_random(input int steps);
    logic angle_work;
    logic cordic_work;
    for (int i = 0; i < steps; i++) begin
      // the scheduler requests nothing during park, and a stopped datapath stays idle
      tb_dp_request = ($urandom_range(3) == 0) && !pm.park_stop;
      tb_dp_busy = ($urandom_range(2) == 0) && !pm.parked && !(pm.park_stop && !tb_dp_busy);
      // The angle unit requests only with work in hand and takes none in park, and the CORDIC is
      // busy only after a request. pm.parked can be a cycle old here, so a request also needs
      // angle work in the cycle before, which the entry excludes.
      angle_work = tb_angle_busy;
      cordic_work = tb_req_valid || tb_cordic_busy;
      tb_req_valid = ($urandom_range(5) == 0) && angle_work && !pm.parked;
      tb_req_wake = ($urandom_range(5) == 0) && angle_work && !pm.parked;
      tb_angle_busy = ($urandom_range(4) == 0) || tb_req_valid || tb_req_wake;
      tb_cordic_busy = ($urandom_range(4) != 0) && cordic_work;
      tb_obs_busy = ($urandom_range(5) == 0);
      tb_cap_busy = ($urandom_range(6) == 0);
      if ($urandom_range(40) == 0) tb_axis_enable = 4'($urandom);
      if ($urandom_range(50) == 0) tb_lend = 4'($urandom);
      if ($urandom_range(30) == 0) tb_ch_enable[$urandom_range(NUM_AXES-1)] = 4'($urandom);
      if ($urandom_range(45) == 0) tb_res_on = NUM_RES'($urandom) & NUM_RES'($urandom);
      // in park the resolver unit is busy only while a resolver is on
      tb_res_busy = ($urandom_range(7) == 0) ? !tb_res_busy : tb_res_busy;
      if (pm.park_stop && (tb_res_on == '0)) tb_res_busy = 1'b0;
      if ($urandom_range(35) == 0) tb_sensorless = 4'($urandom);
      if ($urandom_range(60) == 0) tb_park = !tb_park;
      if ($urandom_range(2000) == 0) tb_presetn = 1'b0;
      else tb_presetn = 1'b1;
      wait_cycles(1);
    end
    tb_presetn = 1'b1;
    idle_inputs();
    wait_cycles(10);
    check_gated_edges("random");
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    m_parked_events = 0;
    o_parked_events = 0;
    m_cycles_parked = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // both resets from time 0, so the first clock edge already resets whatever the start state
    rst_n = 1'b0;
    presetn = 1'b0;
    tb_rst_n = 1'b0;
    tb_presetn = 1'b0;
    idle_inputs();
    m_state = M_RUN;
    m_age = 1;
    m_en_dp_q = 1'b1;
    m_en_cordic_q = 1'b1;
    m_en_axis_q = '1;
    m_en_filter_q = '1;
    m_en_res_q = 1'b1;
    m_en_cap_q = 1'b1;
    m_isolate_q = 1'b1;
    for (int w = 0; w < PM_COUNT_WORDS; w++) m_count[w] = 0;
    edges_dp = 0;
    edges_cordic = 0;
    edges_cap = 0;
    edges_res = 0;
    for (int n = 0; n < NUM_AXES; n++) begin
      edges_axis[n]   = 0;
      edges_filter[n] = 0;
    end
    clear_edges();
    wait_cycles(1);
    model_started = 1'b1;

    test_reset_enables();
    test_domains();
    test_park();
    test_park_work();
    test_reset_in_park();
    test_edge_reset();
    test_lend_park();
    test_sensorless();
    test_counters();
    test_cordic_wake();
    test_random(20000);

    if (o_parked_events != m_parked_events) fail("parked event count");
    if (m_cycles_parked == 0) fail("random run never parked");
    if (errors == 0) begin
      $display("TEST PASSED tb_pm");
    end else begin
      $display("TEST FAILED tb_pm (%0d errors)", errors);
      $error("tb_pm failed");
    end
    $finish;
  end

  initial begin
    model_started = 1'b0;
    wait (cycle >= WATCHDOG_CYCLES);
    $display("TEST FAILED tb_pm (watchdog at cycle %0d)", cycle);
    $error("watchdog");
    $finish;
  end

endmodule
