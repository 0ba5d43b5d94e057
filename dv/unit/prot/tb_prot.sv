module tb_prot;
  import sid_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int W_ENABLE = CFG_PROT_FIRST;
  localparam int W_SCOPE = CFG_PROT_FIRST + 1;
  localparam int W_DEAD = CFG_PWM_FIRST + 2;
  localparam logic [NUM_CAUSES-1:0] ALL_CAUSES = '1;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int seed;
  int checks;
  int report_limit;

  sid_cfg_if cfg ();
  sid_comp_if comp ();
  sid_fault_if fault ();
  sid_gate_if gate ();
  sid_trip_if trip ();
  sid_pm_if pm ();

  logic [NUM_LEGS*NUM_AXES-1:0] drv_fault_n;
  logic [NUM_GATES-1:0] gate_o;

  sid_prot u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .drv_fault_ni(drv_fault_n),
      .gate_o(gate_o),
      .cfg(cfg),
      .comp(comp),
      .fault(fault),
      .gate(gate),
      .trip(trip),
      .pm(pm)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  task automatic mismatch(input string what, input longint got, input longint want);
    errors++;
    if (report_limit > 0) begin
      report_limit--;
      $display("cycle %0d: %s is 0x%0h, expected 0x%0h", cycle, what, got, want);
    end
  endtask

  // reference model, written from the protection specification

  bit [NUM_CAUSES-1:0] m_latched[NUM_AXES];
  bit [NUM_AXES-1:0] m_tripped_prev;
  bit [NUM_AXES-1:0] m_override_prev;
  bit [NUM_AXES-1:0] m_safe_store;
  bit [NUM_GATES-1:0] m_gate;
  int m_off[NUM_GATES];
  bit [NUM_LEGS*NUM_AXES-1:0] m_sync1;
  bit [NUM_LEGS*NUM_AXES-1:0] m_sync2;

  function automatic bit [NUM_CAUSES-1:0] live_of(input int n);
    bit [NUM_CAUSES-1:0] live;
    live = '0;
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      live[CAUSE_CMP_HIGH0+c] = comp.over_high[n][c];
      live[CAUSE_CMP_LOW0+c]  = comp.under_low[n][c];
    end
    for (int k = 0; k < NUM_LEGS; k++) begin
      live[CAUSE_DRV_FAULT0+k] = !m_sync2[NUM_LEGS*n+k];
      if (gate.request[n][2*k] && gate.request[n][2*k+1]) live[CAUSE_GATE_CONFLICT] = 1;
    end
    live[CAUSE_ENCODER] = fault.encoder[n];
    live[CAUSE_STUCK] = fault.stuck[n];
    live[CAUSE_CLK_MISSING] = fault.clk_missing[n];
    live[CAUSE_LOCK] = fault.lock_fault[n];
    live[CAUSE_OVERRUN] = fault.overrun[n];
    live[CAUSE_MISSED] = fault.missed[n];
    return live;
  endfunction

  function automatic bit [NUM_CAUSES-1:0] enable_of(input int n);
    bit [NUM_CAUSES-1:0] value;
    value = cfg.cfg[n][W_ENABLE][NUM_CAUSES-1:0];
    value[CAUSE_RESET] = 0;
    return value;
  endfunction

  function automatic bit model_tripped(input int n);
    bit result;
    result = |m_latched[n];
    for (int m = 0; m < NUM_AXES; m++) begin
      bit [NUM_CAUSES-1:0] scope;
      scope = cfg.cfg[m][W_SCOPE][NUM_CAUSES-1:0];
      scope[CAUSE_RESET] = 0;
      if (|(m_latched[m] & scope)) result = 1;
    end
    return result;
  endfunction

  function automatic bit model_safe_short(input int n);
    return m_tripped_prev[n] ? m_safe_store[n] : (cfg.safe_state[n] == SAFE_LOW_SHORT);
  endfunction

  function automatic bit model_override(input int n);
    return model_tripped(n) || !cfg.axis_enable[n] || pm.parked;
  endfunction

  task automatic model_reset();
    for (int n = 0; n < NUM_AXES; n++) begin
      m_latched[n] = '0;
      m_latched[n][CAUSE_RESET] = 1;
    end
    m_tripped_prev = '0;
    m_override_prev = '0;
    m_safe_store = '0;
    m_gate = '0;
    for (int g = 0; g < NUM_GATES; g++) m_off[g] = 0;
    m_sync1 = '1;
    m_sync2 = '1;
  endtask

  task automatic model_check();
    for (int n = 0; n < NUM_AXES; n++) begin
      bit tripped;
      bit override;
      tripped  = model_tripped(n);
      override = model_override(n);
      checks++;
      if (trip.tripped[n] !== tripped)
        mismatch($sformatf("tripped[%0d]", n), trip.tripped[n], tripped);
      if (trip.override[n] !== override)
        mismatch($sformatf("override[%0d]", n), trip.override[n], override);
      if (trip.released[n] !== (m_override_prev[n] && !override)) begin
        mismatch($sformatf("released[%0d]", n), trip.released[n], m_override_prev[n] && !override);
      end
      if (cfg.evt_trip[n] !== (tripped && !m_tripped_prev[n])) begin
        mismatch($sformatf("evt_trip[%0d]", n), cfg.evt_trip[n], tripped && !m_tripped_prev[n]);
      end
      if (cfg.prot_status[n][0][NUM_CAUSES-1:0] !== m_latched[n]) begin
        mismatch($sformatf("latched[%0d]", n), cfg.prot_status[n][0], m_latched[n]);
      end
      if (cfg.prot_status[n][1][NUM_CAUSES-1:0] !== live_of(n)) begin
        mismatch($sformatf("live[%0d]", n), cfg.prot_status[n][1], live_of(n));
      end
    end
    if (gate_o !== m_gate) mismatch("gate_o", gate_o, m_gate);
  endtask

  task automatic model_step();
    bit [NUM_GATES-1:0] next_gate;
    bit [NUM_CAUSES-1:0] live[NUM_AXES];
    bit tripped[NUM_AXES];
    bit override[NUM_AXES];
    bit short[NUM_AXES];
    for (int n = 0; n < NUM_AXES; n++) begin
      live[n] = live_of(n);
      tripped[n] = model_tripped(n);
      override[n] = model_override(n);
      short[n] = model_safe_short(n);
    end
    for (int n = 0; n < NUM_AXES; n++) begin
      for (int k = 0; k < NUM_LEGS; k++) begin
        int high;
        int low;
        int dead_high;
        int dead_low;
        bit want_high;
        bit want_low;
        dead_high = int'(gate.dead_high[n][k]);
        dead_low = int'(gate.dead_low[n][k]);
        high = GATES_PER_AXIS * n + 2 * k;
        low  = high + 1;
        if (tripped[n]) begin
          want_high = 0;
          want_low  = short[n];
        end else if (!cfg.axis_enable[n] || pm.parked ||
                     (gate.request[n][2*k] && gate.request[n][2*k+1])) begin
          want_high = 0;
          want_low  = 0;
        end else begin
          want_high = gate.request[n][2*k];
          want_low  = gate.request[n][2*k+1];
        end
        next_gate[high] = want_high && (m_gate[high] || m_off[low] >= dead_high);
        next_gate[low]  = want_low && (m_gate[low] || m_off[high] >= dead_low);
      end
    end
    for (int n = 0; n < NUM_AXES; n++) begin
      if (cfg.rearm[n]) m_latched[n] = (m_latched[n] & live[n]) | (live[n] & enable_of(n));
      else m_latched[n] = m_latched[n] | (live[n] & enable_of(n));
      m_safe_store[n] = short[n];
      m_tripped_prev[n] = tripped[n];
      m_override_prev[n] = override[n];
    end
    for (int g = 0; g < NUM_GATES; g++) begin
      if (next_gate[g]) m_off[g] = 0;
      else if (m_off[g] < 255) m_off[g]++;
    end
    m_gate  = next_gate;
    m_sync2 = m_sync1;
    m_sync1 = drv_fault_n;
  endtask

  bit check_enable;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      if (check_enable) model_check();
      model_step();
    end
  end

  // modulator stand-in: switching states with dead time, now and then a conflict
  // Each phase takes CFG_PWM_DEAD at its next state edge, as the modulator does, and shows the
  // dead times it uses on the gate interface.

  bit [NUM_LEGS-1:0] pwm_state[NUM_AXES];
  int pwm_run[NUM_AXES][NUM_LEGS];
  int pwm_dead_high[NUM_AXES][NUM_LEGS];
  int pwm_dead_low[NUM_AXES][NUM_LEGS];
  int switch_rate;
  int conflict_rate;
  bit [NUM_AXES-1:0] pass_check;
  int pass_checks;

  always @(negedge clk) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      bit [GATES_PER_AXIS-1:0] request;
      // the guard adds no delay to requests that keep the phase's own dead times
      if (pass_check[n] && rst_n) begin
        pass_checks++;
        if (axis_gates(n) !== gate.request[n]) begin
          mismatch($sformatf("gates of axis %0d against the requests", n), axis_gates(n),
                   gate.request[n]);
        end
      end
      for (int k = 0; k < NUM_LEGS; k++) begin
        if (switch_rate > 0 && $urandom_range(switch_rate - 1) == 0) begin
          pwm_state[n][k] = !pwm_state[n][k];
          pwm_run[n][k]   = 0;
          pwm_dead_high[n][k] = int'(cfg.cfg[n][W_DEAD][7:0]);
          pwm_dead_low[n][k] = int'(cfg.cfg[n][W_DEAD][15:8]);
        end else if (pwm_run[n][k] < 1000) begin
          pwm_run[n][k]++;
        end
        request[2*k]   = pwm_state[n][k] && pwm_run[n][k] >= pwm_dead_high[n][k];
        request[2*k+1] = !pwm_state[n][k] && pwm_run[n][k] >= pwm_dead_low[n][k];
        if (conflict_rate > 0 && $urandom_range(conflict_rate - 1) == 0) begin
          request[2*k]   = 1;
          request[2*k+1] = 1;
        end
        gate.dead_high[n][k] <= DEAD_W'(pwm_dead_high[n][k]);
        gate.dead_low[n][k] <= DEAD_W'(pwm_dead_low[n][k]);
      end
      gate.request[n] <= request;
    end
  end

  // dead times of every phase of an axis, once each phase has taken them
  task automatic set_dead(input int n, input int dead_high, input int dead_low);
    bit taken;
    cfg.cfg[n][W_DEAD][15:0] = {dead_low[7:0], dead_high[7:0]};
    do begin
      step(1);
      taken = 1;
      for (int k = 0; k < NUM_LEGS; k++) begin
        if (pwm_dead_high[n][k] != dead_high || pwm_dead_low[n][k] != dead_low) taken = 0;
      end
    end while (!taken);
    step(2);
  endtask

  // test steps

  task automatic step(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic rearm(input int n);
    cfg.rearm[n] = 1'b1;
    step(1);
    cfg.rearm[n] = 1'b0;
  endtask

  task automatic clear_inputs();
    for (int n = 0; n < NUM_AXES; n++) begin
      comp.over_high[n] = '0;
      comp.under_low[n] = '0;
    end
    fault.encoder = '0;
    fault.stuck = '0;
    fault.clk_missing = '0;
    fault.lock_fault = '0;
    fault.overrun = '0;
    fault.missed = '0;
    drv_fault_n = '1;
  endtask

  task automatic expect_true(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic bit [GATES_PER_AXIS-1:0] axis_gates(input int n);
    return gate_o[GATES_PER_AXIS*n+:GATES_PER_AXIS];
  endfunction

  // comparator flag to every high side off, in cycles
  int bound_worst;
  int bound_samples;

  task automatic trip_bound(input int n, input bit short);
    int wait_cycles;
    cfg.safe_state[n] = short ? SAFE_LOW_SHORT : SAFE_ALL_OFF;
    // a high side must be on to make the measurement mean something
    while ((axis_gates(n) & 6'b010101) == '0) step(1);
    comp.over_high[n][$urandom_range(CH_PER_AXIS-1)] = 1'b1;
    wait_cycles = 0;
    step(1);
    comp.over_high[n] = '0;
    while ((axis_gates(
        n
    ) & 6'b010101) != '0 && wait_cycles < 20) begin
      step(1);
      wait_cycles++;
    end
    // gate_o is sampled in the middle of the cycle, so the flag cycle is cycle 0
    wait_cycles++;
    bound_samples++;
    if (wait_cycles > bound_worst) bound_worst = wait_cycles;
    expect_true(wait_cycles <= 2, $sformatf("trip bound %0d cycles", wait_cycles));
    if (wait_cycles < 2) step(2 - wait_cycles);
    if (!short) begin
      expect_true(axis_gates(n) == '0, "all-off after the trip");
    end
  endtask

  // low-side short: each low side turns on a low dead time after its high side went off
  task automatic low_short_timing(input int n, input int dead_low);
    longint high_off[NUM_LEGS];
    longint low_on[NUM_LEGS];
    bit [GATES_PER_AXIS-1:0] initial_gates;
    set_dead(n, int'(cfg.cfg[n][W_DEAD][7:0]), dead_low);
    cfg.safe_state[n] = SAFE_LOW_SHORT;
    step(300);
    while ((axis_gates(n) & 6'b010101) == '0) step(1);
    fault.encoder[n] = 1'b1;
    step(1);
    // the gates of the first tripped cycle were set before the trip
    initial_gates = axis_gates(n);
    for (int k = 0; k < NUM_LEGS; k++) begin
      high_off[k] = initial_gates[2*k] ? -1 : -2;
      low_on[k]   = initial_gates[2*k+1] ? -2 : -1;
    end
    for (int i = 0; i < dead_low + 10; i++) begin
      step(1);
      for (int k = 0; k < NUM_LEGS; k++) begin
        if (high_off[k] == -1 && !axis_gates(n) [2*k]) high_off[k] = cycle;
        if (low_on[k] == -1 && axis_gates(n) [2*k+1]) low_on[k] = cycle;
        if (initial_gates[2*k+1])
          expect_true(axis_gates(n) [2*k+1], "a low side that was on stays on");
      end
    end
    fault.encoder[n] = 1'b0;
    for (int k = 0; k < NUM_LEGS; k++) begin
      if (initial_gates[2*k]) begin
        expect_true(low_on[k] - high_off[k] == longint'(dead_low), $sformatf(
                    "leg %0d low side on %0d cycles after its high side went off",
                    k,
                    low_on[k] - high_off[k]
                    ));
      end else if (!initial_gates[2*k+1]) begin
        expect_true(low_on[k] >= 0, "a low side that was off turns on");
      end
    end
    expect_true((axis_gates(n) & 6'b010101) == '0, "high sides off in the short");
    expect_true((axis_gates(n) & 6'b101010) == 6'b101010, "low sides on in the short");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    report_limit = 20;
    check_enable = 0;
    bound_worst = 0;
    bound_samples = 0;
    switch_rate = 40;
    conflict_rate = 0;
    pass_check = '0;
    pass_checks = 0;
    rst_n = 1'b0;
    cfg.axis_enable = '0;
    cfg.rearm = '0;
    pm.parked = 1'b0;
    pm.en_axis = '1;
    clear_inputs();
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.cfg[n] = '0;
      cfg.safe_state[n] = SAFE_ALL_OFF;
      pwm_state[n] = '0;
      for (int k = 0; k < NUM_LEGS; k++) begin
        pwm_run[n][k] = 0;
        pwm_dead_high[n][k] = 6;
        pwm_dead_low[n][k] = 10;
      end
      cfg.cfg[n][W_DEAD]   = 32'h0000_0a06;
      cfg.cfg[n][W_ENABLE] = 32'(ALL_CAUSES);
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    step(4);
    rst_n = 1'b1;
    check_enable = 1;

    // every axis leaves reset tripped by the reset cause
    step(2);
    for (int n = 0; n < NUM_AXES; n++) begin
      expect_true(trip.tripped[n], "tripped after reset");
      expect_true(cfg.prot_status[n][0][CAUSE_RESET], "reset cause latched");
    end
    for (int n = 0; n < NUM_AXES; n++) cfg.axis_enable[n] = 1'b1;
    step(50);
    expect_true(gate_o == '0, "no gate initial_gates the re-arm");
    for (int n = 0; n < NUM_AXES; n++) rearm(n);
    step(200);
    expect_true(gate_o != '0, "gates follow the requests after the re-arm");

    // trip bound from the comparator flag, both safe states
    for (int i = 0; i < 40; i++) begin
      int n;
      n = $urandom_range(NUM_AXES - 1);
      trip_bound(n, i % 2);
      step($urandom_range(20));
      rearm(n);
      step(100 + $urandom_range(200));
    end

    // low-side short timing for several low dead times
    low_short_timing(1, 3);
    rearm(1);
    step(400);
    low_short_timing(2, 0);
    rearm(2);
    step(400);
    low_short_timing(3, 40);
    rearm(3);
    step(400);
    low_short_timing(0, 255);
    rearm(0);
    step(600);
    for (int n = 0; n < NUM_AXES; n++) cfg.cfg[n][W_DEAD] = 32'h0000_0a06;
    step(300);

    // new dead times reach the guard with each phase's next edge, so it never delays a request
    expect_true(trip.override == '0, "every axis released before the dead-time changes");
    pass_check = '1;
    for (int i = 0; i < 12; i++) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        cfg.cfg[n][W_DEAD] = (i % 3 == 2) ? 32'h0000_0a06 : 32'($urandom_range(16'hffff));
      end
      step(300 + $urandom_range(300));
    end
    pass_check = '0;
    expect_true(pass_checks > 20000, "requests compared with the gates");
    for (int n = 0; n < NUM_AXES; n++) set_dead(n, 6, 10);
    step(300);

    // re-arm keeps a cause whose condition stays, clears one that has gone
    comp.under_low[1][2] = 1'b1;
    fault.overrun[1] = 1'b1;
    step(1);
    fault.overrun[1] = 1'b0;
    step(5);
    rearm(1);
    step(2);
    expect_true(cfg.prot_status[1][0][CAUSE_CMP_LOW0+2], "a present condition stays latched");
    expect_true(!cfg.prot_status[1][0][CAUSE_OVERRUN], "a pulse cause is cleared");
    comp.under_low[1][2] = 1'b0;
    step(3);
    expect_true(trip.tripped[1], "still tripped until the next re-arm");
    rearm(1);
    step(2);
    expect_true(!trip.tripped[1], "released by the re-arm");
    step(200);

    // a cause with scope all trips every axis until its own axis is re-armed
    cfg.cfg[0][W_SCOPE][CAUSE_LOCK] = 1'b1;
    fault.lock_fault[0] = 1'b1;
    step(1);
    fault.lock_fault[0] = 1'b0;
    step(3);
    expect_true(trip.tripped == '1, "scope all trips every axis");
    rearm(2);
    step(2);
    expect_true(trip.tripped[2], "re-arm of another axis leaves it tripped");
    rearm(0);
    step(2);
    expect_true(trip.tripped == '0, "re-arm of the cause's axis releases every axis");
    cfg.cfg[0][W_SCOPE] = '0;
    step(200);

    // a disabled cause never latches
    cfg.cfg[3][W_ENABLE][CAUSE_STUCK] = 1'b0;
    fault.stuck[3] = 1'b1;
    step(20);
    expect_true(!trip.tripped[3], "disabled cause ignored");
    fault.stuck[3] = 1'b0;
    cfg.cfg[3][W_ENABLE] = 32'(ALL_CAUSES);
    step(50);

    // a trip has priority over disable and park, and keeps its stored safe state
    cfg.safe_state[2] = SAFE_LOW_SHORT;
    fault.clk_missing[2] = 1'b1;
    step(1);
    fault.clk_missing[2] = 1'b0;
    step(1);
    cfg.safe_state[2] = SAFE_ALL_OFF;
    step(40);
    expect_true(axis_gates(2) == 6'b101010, "low-side short holds after AX_CTRL.SAFE changes");
    cfg.axis_enable[2] = 1'b0;
    step(20);
    expect_true(axis_gates(2) == 6'b101010, "low-side short holds while disabled");
    pm.parked = 1'b1;
    step(20);
    expect_true(axis_gates(2) == 6'b101010, "low-side short holds while parked");
    expect_true(axis_gates(1) == '0, "a parked axis is all-off");
    rearm(2);
    step(20);
    expect_true(axis_gates(2) == '0, "re-armed while parked and disabled: all-off");
    pm.parked = 1'b0;
    cfg.axis_enable[2] = 1'b1;
    step(300);

    // the modulator asks for both gates of a leg
    conflict_rate = 300;
    step(3000);
    conflict_rate = 0;
    for (int n = 0; n < NUM_AXES; n++) begin
      expect_true(cfg.prot_status[n][0][CAUSE_GATE_CONFLICT], $sformatf(
                  "axis %0d: gate conflict latched", n));
    end
    for (int n = 0; n < NUM_AXES; n++) rearm(n);
    step(300);

    // driver fault pins through the synchronizer
    drv_fault_n[4] = 1'b0;
    step(1);
    drv_fault_n[4] = 1'b1;
    step(5);
    expect_true(cfg.prot_status[1][0][CAUSE_DRV_FAULT0+1], "driver fault latched");
    rearm(1);
    step(300);

    // random soak: every input at random, dead times changing
    for (int i = 0; i < 200; i++) begin
      int n;
      n = $urandom_range(NUM_AXES - 1);
      unique case ($urandom_range(
          9
      ))
        0: comp.over_high[n][$urandom_range(3)] = $urandom_range(1);
        1: comp.under_low[n][$urandom_range(3)] = $urandom_range(1);
        2: drv_fault_n[$urandom_range(11)] = $urandom_range(1);
        3: fault.encoder[n] = $urandom_range(1);
        4: fault.overrun[n] = 1'b1;
        5: cfg.axis_enable[n] = $urandom_range(1);
        6: cfg.safe_state[n] = sid_safe_e'($urandom_range(1));
        7: cfg.cfg[n][W_SCOPE] = $urandom_range(3) == 0 ? 32'($urandom_range(19'h7ffff)) : '0;
        8: pm.parked = $urandom_range(3) == 0;
        default: cfg.cfg[n][W_DEAD] = 32'($urandom_range(16'hffff));
      endcase
      step(1);
      fault.overrun = '0;
      if ($urandom_range(3) == 0) rearm($urandom_range(NUM_AXES - 1));
      step($urandom_range(400));
    end
    clear_inputs();
    pm.parked = 1'b0;
    step(5);
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.axis_enable[n]  = 1'b1;
      cfg.cfg[n][W_SCOPE] = '0;
      rearm(n);
    end
    step(500);
    expect_true(trip.tripped == '0, "every axis re-armed after the soak");

    // reset in mid-traffic
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    step(3);
    expect_true(trip.tripped == '1, "reset trips every axis");
    for (int n = 0; n < NUM_AXES; n++) rearm(n);
    step(500);

    $display("trip bound: worst %0d cycles from the comparator flag over %0d trips", bound_worst,
             bound_samples);
    if (errors == 0 && checks > 100000) begin
      $display("TEST PASSED tb_prot (%0d checks)", checks);
    end else begin
      $display("TEST FAILED tb_prot (%0d errors, %0d checks)", errors, checks);
      $error("tb_prot failed");
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("TEST FAILED tb_prot (watchdog at cycle %0d)", cycle);
    $error("watchdog");
    $finish;
  end

endmodule
