// rows of the switching table as levels and error signs, in the order of the table, with
// the sign variants that give S = 0 by a tie
typedef struct {
  int level_alpha;
  int sign_alpha;
  int level_beta;
  int sign_beta;
} row_drive_t;

function automatic row_drive_t row_drive(input int level_alpha, input int sign_alpha,
                                          input int level_beta, input int sign_beta);
  row_drive_t drive;
  drive.level_alpha = level_alpha;
  drive.sign_alpha = sign_alpha;
  drive.level_beta = level_beta;
  drive.sign_beta = sign_beta;
  return drive;
endfunction

function automatic void table_drives(ref row_drive_t drives[$]);
  drives.delete();
  drives.push_back(row_drive(1, 1, 1, 1));
  drives.push_back(row_drive(1, 1, 0, 0));
  drives.push_back(row_drive(1, 1, -1, -1));
  drives.push_back(row_drive(0, 1, 1, 1));
  drives.push_back(row_drive(0, -1, 1, 1));
  drives.push_back(row_drive(0, 0, 1, 1));
  drives.push_back(row_drive(0, 0, 0, 0));
  drives.push_back(row_drive(0, -1, -1, -1));
  drives.push_back(row_drive(0, 1, -1, -1));
  drives.push_back(row_drive(0, 0, -1, -1));
  drives.push_back(row_drive(-1, -1, 1, 1));
  drives.push_back(row_drive(-1, -1, 0, 0));
  drives.push_back(row_drive(-1, -1, -1, -1));
  drives.push_back(row_drive(1, 1, 0, 1));
  drives.push_back(row_drive(1, 1, 0, -1));
  drives.push_back(row_drive(-1, -1, 0, 1));
  drives.push_back(row_drive(-1, -1, 0, -1));
endfunction

task automatic wait_until(input longint at);
  while (cycle < at - 1) next_cycle();
endtask

// every row from several present states, the zero vector from states with two or
// more phases high and with fewer, and every sign combination of the selection
task automatic test_table(input int n);
  row_drive_t drives[$];
  set_set(n, LAW_HYST_VAR, 300, 200, 0, 0, 0);
  next_cycle(2);
  arm(n);
  table_drives(drives);
  for (int round = 0; round < 3; round++) begin
    foreach (drives[i]) begin
      row_drive_t drive;
      drive = drives[round == 0 ? i : $urandom_range(0, drives.size() - 1)];
      drive_levels(n, drive.level_alpha, drive.sign_alpha, drive.level_beta, drive.sign_beta);
      next_cycle(3);
    end
  end

  // zero vector after each active vector
  for (int index = 0; index < 13; index++) begin
    row_drive_t drive;
    drive = drives[index];
    if (index == 6) continue;
    drive_levels(n, drive.level_alpha, drive.sign_alpha, drive.level_beta, drive.sign_beta);
    next_cycle(3);
    drive_levels(n, 0, 0, 0, 0);
    next_cycle(3);
  end
  for (int row = 0; row < ROWS; row++) begin
    require(model[n].cov_row_applied[row], $sformatf("table row %0d applied", row));
  end
  require(model[n].cov_zero_high, "zero vector resolved to 111");
  require(model[n].cov_zero_low, "zero vector resolved to 000");
  for (int c = 0; c < 9; c++) begin
    require(model[n].cov_select[c], $sformatf("error signs %0d %0d", c / 3 - 1, c % 3 - 1));
  end
endtask

// every band edge from every present level, for several band pairs up to the largest
task automatic test_bands(input int n);
  int bands[5][2] = '{'{0, 0}, '{1, 1}, '{257, 1000}, '{65535, 65534}, '{40000, 3}};
  foreach (bands[b]) begin
    longint half[2];
    half[0] = bands[b][0];
    half[1] = bands[b][1];
    model[n].clear_coverage();
    set_set(n, LAW_HYST_VAR, bands[b][0], bands[b][1], 0, 0, 0);
    next_cycle(2);
    arm(n);
    for (int component = 0; component < 2; component++) begin
      for (int previous = -1; previous <= 1; previous++) begin
        longint edges[6];
        edges = '{half[component], half[component] + 1, -half[component], -half[component] - 1,
                  1, -1};
        foreach (edges[e]) begin
          longint start;
          start = previous == 1 ? half[component] + 1 : previous == -1 ? -half[component] - 1 : 0;
          if (component == 0) begin
            evaluate_errors(n, start, 0);
            evaluate_errors(n, edges[e], 0);
          end else begin
            evaluate_errors(n, 0, start);
            evaluate_errors(n, 0, edges[e]);
          end
        end
      end
    end
    for (int edge_bin = 0; edge_bin < 16; edge_bin++) begin
      require(model[n].cov_edge[edge_bin], $sformatf("band %0d %0d: edge bin %0d", bands[b][0],
                                                     bands[b][1], edge_bin));
    end
    disarm_override(n);
  end
endtask

// variable form: a change at the end of the candidate's first cycle, a held candidate
// applied when the dwell runs out, a held candidate replaced by a newer one, a candidate
// equal to the present state
task automatic test_var(input int n);
  set_set(n, LAW_HYST_VAR, 100, 100, 0, 0, 0);
  next_cycle(2);
  arm(n);
  for (int i = 0; i < 6; i++) begin
    drive_levels(n, i % 2 ? 1 : -1, i % 2 ? 1 : -1, 1, 1);
    next_cycle(1);
    check(model[n].changes == i + 1, $sformatf("variable form: change %0d not made", i + 1));
  end
  drive_levels(n, 1, 1, 1, 1);
  drive_levels(n, 1, 1, 1, 1);

  // dwell of 400: the next candidates wait, and the newest is applied
  set_set(n, LAW_HYST_VAR, 100, 100, 400, 0, 0);
  next_cycle(2);
  drive_levels(n, -1, -1, -1, -1);
  drive_levels(n, 1, 1, -1, -1);
  drive_levels(n, -1, -1, 1, 1);
  drive_levels(n, 1, 1, 0, 0);
  next_cycle(500);
  drive_levels(n, 1, 1, 0, 0);
  require(model[n].cov_replaced, "held candidate replaced");
  require(model[n].held, "held change counted");
  require(model[n].cov_dwell_exact, "held change made when the dwell ran out");

  // a candidate waiting for an event under the limited form is made in the first cycle
  // in which the variable form is active
  for (int i = 0; i < 3; i++) begin
    longint applied;
    set_set(n, LAW_HYST_LIM, 100, 100, 0, 0, 0);
    next_cycle(2);
    evaluate_errors(n, i % 2 ? 300 : -300, -300);
    next_cycle(20);
    check(model[n].pending(), "stimulus: no candidate waiting for an event");
    set_set(n, LAW_HYST_VAR, 100, 100, 0, 0, 0);
    applied = cycle + 1;
    next_cycle(3);
    check(tb_change[n] == applied, $sformatf(
          "variable form applied in cycle %0d: waiting change made in cycle %0d", applied,
          tb_change[n]));
  end
endtask

// limited form: bands ignored, changes only at sample events, an event in the cycle
// in which a candidate is written and in the cycle after
task automatic test_lim(input int n);
  int changes_before;
  set_set(n, LAW_HYST_LIM, 5000, 5000, 0, 0, 0);
  next_cycle(2);
  arm(n);
  for (int i = 0; i < 8; i++) begin
    changes_before = model[n].changes;
    evaluate_errors(n, i % 2 ? 3 : -3, i % 4 < 2 ? 2 : -2);
    next_cycle(60);
    check(model[n].changes == changes_before, "limited form changed without an event");
    sample_event(n);
    next_cycle(2);
    check(model[n].changes == changes_before + 1, "limited form: event made no change");
  end

  // an error of exactly zero under sign comparators
  evaluate_errors(n, 0, 0);
  sample_event(n);
  next_cycle(2);
  evaluate_errors(n, 0, 1);
  sample_event(n);

  // event in the cycle the candidate is written, then in its first cycle
  for (int i = 0; i < 6; i++) begin
    evaluate_errors(n, i % 2 ? 20 : -20, -20, i % 2 ? 'h20 : 'h10);
    next_cycle(30);
    sample_event(n);
  end
  require(model[n].cov_event_new_candidate, "event in the cycle a candidate is written");

  // events with the dwell closed change nothing
  set_set(n, LAW_HYST_LIM, 0, 0, 300, 0, 0);
  next_cycle(2);
  for (int i = 0; i < 4; i++) begin
    evaluate_errors(n, i % 2 ? 50 : -50, 50);
    sample_event(n);
    next_cycle(100);
    evaluate_errors(n, i % 2 ? -50 : 50, -50);
    sample_event(n);
    next_cycle(400);
  end
  require(model[n].cov_lim_event_change, "event that changes the state");
  require(model[n].cov_lim_event_closed, "event with the limits closed");

  // a candidate held by the dwell under the variable form waits for an event once the
  // limited form is active, also when the set changes in the cycle the dwell runs out
  for (int i = 0; i < 3; i++) begin
    longint c0;
    disarm_override(n);
    set_set(n, LAW_HYST_VAR, 10, 10, 300, 0, 0);
    next_cycle(2);
    arm(n);
    drive_levels(n, i % 2 ? 1 : -1, i % 2 ? 1 : -1, -1, -1);
    next_cycle(1);
    c0 = tb_change[n];
    evaluate_errors(n, i % 2 ? -50 : 50, 50);
    check(model[n].pending(), "stimulus: no candidate held by the dwell");
    wait_until(c0 + 300 - i);
    set_set(n, LAW_HYST_LIM, 10, 10, 300, 0, 0);
    next_cycle(20);
    check(tb_change[n] == c0, $sformatf(
          "limited form applied %0d cycles before the dwell ran out: change made without an event",
          i));
    sample_event(n);
    next_cycle(1);
    check(tb_change[n] == cycle - 1, "limited form: event made no change");
  end
endtask

// dwell at its limits under both forms: a decision one cycle before the dwell runs out
// is held, one in the cycle it runs out goes through
task automatic test_dwell(input int n);
  int dwells[6] = '{0, 1, 2, 200, 1000, 65535};
  foreach (dwells[d]) begin
    int rounds;
    rounds = dwells[d] > 5000 ? 2 : 4;

    // variable form: a change, then a candidate that shows in the last cycle short of the
    // dwell and is made in the next
    model[n].clear_coverage();
    set_set(n, LAW_HYST_VAR, 10, 10, dwells[d], 0, 0);
    next_cycle(2);
    arm(n);
    for (int i = 0; i < rounds; i++) begin
      longint start;
      longint due;
      if (tb_change[n] >= 0) wait_until(tb_change[n] + dwells[d]);
      drive_levels(n, i % 2 ? 1 : -1, i % 2 ? 1 : -1, 1, 1);
      start = cycle;
      next_cycle(1);
      check(tb_change[n] == start, $sformatf("dwell %0d: change at %0d, candidate shown at %0d",
                                             dwells[d], tb_change[n], start));
      if (dwells[d] > 135) begin
        due = tb_change[n] + dwells[d] - 1;
        wait_until(due - 6);
        evaluate_errors(n, -50, -50);
        check(cycle == due, $sformatf("stimulus: candidate at %0d, due %0d", cycle, due));
        next_cycle(2);
        check(tb_change[n] == due + 1, $sformatf("dwell %0d: held change made %0d cycles late",
                                                 dwells[d], tb_change[n] - due - 1));
      end
    end
    if (dwells[d] > 135) begin
      require(model[n].cov_dwell_block_last, $sformatf("dwell %0d: held one cycle short",
                                                       dwells[d]));
      require(model[n].cov_dwell_exact, $sformatf("dwell %0d: change as it runs out",
                                                  dwells[d]));
    end
    disarm_override(n);

    // limited form: candidate A made at an event in cycle c0, candidate B shown from
    // c0 + 1, events at c0 + dwell - 1 (held) and c0 + dwell (made)
    model[n].clear_coverage();
    set_set(n, LAW_HYST_LIM, 0, 0, dwells[d], 0, 0);
    next_cycle(2);
    arm(n);
    tb_change[n] = -1;
    for (int i = 0; i < rounds; i++) begin
      longint first;
      longint c0;
      int mask;
      evaluate_errors(n, i % 2 ? 5 : -5, 5);
      first = cycle - 5;
      c0 = first + 140;
      if (tb_change[n] >= 0 && tb_change[n] + dwells[d] > c0) c0 = tb_change[n] + dwells[d];
      wait_until(c0 - 5);
      mask = dwells[d] == 2 ? 'h30 : 'h10;
      if (dwells[d] < 2) mask = 'h30;
      evaluate_errors(n, i % 2 ? -5 : 5, -5, mask);
      check(tb_change[n] >= c0, $sformatf("limited form, dwell %0d: change at %0d before %0d",
                                          dwells[d], tb_change[n], c0));
      if (dwells[d] < 2) begin
        next_cycle(1);
        check(tb_change[n] == c0 + 1, $sformatf(
              "limited form, dwell %0d: event after a change made nothing", dwells[d]));
      end else begin
        if (dwells[d] > 2) begin
          wait_until(c0 + dwells[d] - 1);
          sample_event(n);
        end
        wait_until(c0 + dwells[d]);
        sample_event(n);
        next_cycle(1);
        check(tb_change[n] == c0 + dwells[d], $sformatf(
              "limited form, dwell %0d: change %0d cycles after the previous", dwells[d],
              tb_change[n] - c0));
      end
    end
    if (dwells[d] >= 2) begin
      require(model[n].cov_dwell_block_last, $sformatf("limited form, dwell %0d: held one short",
                                                       dwells[d]));
      require(model[n].cov_dwell_exact, $sformatf("limited form, dwell %0d: made as it runs out",
                                                  dwells[d]));
    end
    disarm_override(n);
    tb_change[n] = -1;
  end
endtask

// alternate between two active vectors, one comparator output at a time
task automatic alternate(input int n, input int count, input int event_mask = 0,
                         input bit write = 1'b1);
  for (int i = 0; i < count; i++) begin
    evaluate_errors(n, i % 2 ? 500 : -500, i % 4 < 2 ? 500 : -500, event_mask, write);
  end
endtask

// rate limit at its limits: bursts, the slowest and fastest refill, disabled, a capacity
// cut while running
task automatic test_rate(input int n);
  int settings[6][2] = '{'{1000, 3}, '{1, 0}, '{0, 5}, '{300, 1}, '{137, 2}, '{65535, 255}};
  foreach (settings[s]) begin
    int count;
    model[n].clear_coverage();
    set_set(n, LAW_HYST_VAR, 10, 10, 0, settings[s][0], settings[s][1]);
    next_cycle(2);
    arm(n);
    count = settings[s][0] == 65535 ? 300 : 60;
    alternate(n, count);
    if (settings[s][0] > COMP_SPACING) begin
      require(model[n].cov_token_block, $sformatf("rate %0d burst %0d: change held for a token",
                                                  settings[s][0], settings[s][1]));
    end
    if (settings[s][0] == 1) require(model[n].cov_refill_spend, "change and refill in one cycle");
    disarm_override(n);

    // limited form: one event per candidate
    set_set(n, LAW_HYST_LIM, 0, 0, 0, settings[s][0], settings[s][1]);
    next_cycle(2);
    arm(n);
    alternate(n, settings[s][0] == 65535 ? 20 : 30, 'h20);
    disarm_override(n);
  end

  // the capacity falls below the tokens held
  model[n].clear_coverage();
  set_set(n, LAW_HYST_VAR, 10, 10, 0, 2000, 6);
  next_cycle(2);
  arm(n);
  next_cycle(50);
  set_set(n, LAW_HYST_VAR, 10, 10, 0, 2000, 2);
  next_cycle(2);
  alternate(n, 8);
  require(model[n].cov_burst_cut, "capacity cut below the tokens held");

  // the limit switched on while armed: the refill counter starts from zero
  disarm_override(n);
  set_set(n, LAW_HYST_VAR, 10, 10, 0, 0, 1);
  next_cycle(2);
  arm(n);
  alternate(n, 3);
  next_cycle(200);
  set_set(n, LAW_HYST_VAR, 10, 10, 0, 150, 4);
  next_cycle(2);
  alternate(n, 10);
endtask

// arming, disarming and the reference register
task automatic test_arming(input int n);
  int level_before;
  set_set(n, LAW_HYST_VAR, 50, 50, 0, 0, 0);
  next_cycle(2);

  // not armed: evaluations are dropped, the status still follows them
  evaluate_errors(n, 500, 500, 0, 1'b0);
  next_cycle(10);
  check(!model[n].armed && model[n].state == 3'b000, "armed without a reference");
  require(model[n].cov_dropped, "evaluation dropped while not armed");

  // a write under PI or deadbeat neither arms nor changes the register
  write_ref(n, LAW_PI, 1234, -1234);
  write_ref(n, LAW_DEADBEAT, 4321, -4321);
  next_cycle(10);
  check(!model[n].armed, "armed by a PI or deadbeat reference");

  // armed by a hysteresis reference, disarmed by the override
  arm(n);
  alternate(n, 3);
  disarm_override(n, 1);
  check(!model[n].armed && model[n].state == 3'b000, "override did not disarm");
  alternate(n, 2, 0, 1'b0);
  check(!model[n].armed, "re-armed without a reference write");
  arm(n);
  alternate(n, 2);

  // arm and disarm in one cycle stays disarmed
  disarm_override(n, 1);
  req_override[n] = 1'b1;
  write_ref(n, LAW_HYST_VAR, 0, 0);
  req_override[n] = 1'b0;
  next_cycle(3);
  check(!model[n].armed, "arming won over a disarm in the same cycle");
  require(model[n].cov_arm_disarm, "arm and disarm in one cycle");

  // PI active with the modulator still on hysteresis: keeps switching, then stops
  arm(n);
  req_hyst_active[n] = 1'b1;
  set_set(n, LAW_PI, 50, 50, 0, 0, 0);
  next_cycle(2);
  alternate(n, 4);
  check(model[n].armed, "disarmed while the modulator still used the states");
  req_hyst_active[n] = 1'b0;
  next_cycle(3);
  check(!model[n].armed, "not disarmed when the modulator left hysteresis");
  require(model[n].cov_law_kept, "PI active while the modulator uses hysteresis");
  require(model[n].cov_law_disarm, "disarm by the law");

  // a hysteresis law with the modulator not yet on it keeps the path armed
  set_set(n, LAW_HYST_LIM, 50, 50, 0, 0, 0);
  next_cycle(2);
  arm(n);
  alternate(n, 2, 'h20);
  check(model[n].armed, "disarmed under a hysteresis law");

  // deadbeat with the modulator off hysteresis disarms
  set_set(n, LAW_DEADBEAT, 50, 50, 0, 0, 0);
  next_cycle(3);
  check(!model[n].armed, "not disarmed by deadbeat");

  // a change and a disarm in one cycle: the state goes to 000, not counted
  set_set(n, LAW_HYST_LIM, 0, 0, 0, 0, 0);
  next_cycle(2);
  arm(n);
  for (int i = 0; i < 3; i++) begin
    int changes;
    evaluate_errors(n, i % 2 ? 30 : -30, 30);
    changes = model[n].changes;
    req_override[n] = 1'b1;
    sample_event(n);
    req_override[n] = 1'b0;
    next_cycle(2);
    check(model[n].changes == changes && model[n].state == 3'b000,
          "change counted in the disarming cycle");
    arm(n);
  end
  require(model[n].cov_change_disarm, "change and disarm in one cycle");

  // reference written in cycle t + 2 counts, in cycle t + 3 does not
  set_set(n, LAW_HYST_VAR, 50, 50, 0, 0, 0);
  next_cycle(2);
  for (int late = 0; late < 2; late++) begin
    for (int i = 0; i < 3; i++) begin
      int values[NUM_LEGS];
      phase_values(0, 0, values);
      wait_spacing(n);
      comp_output(n, values);
      next_cycle(1 + late);
      write_ref(n, LAW_HYST_VAR, i % 2 ? 800 : -800, i % 2 ? -800 : 800);
      next_cycle(8);
    end
  end
  require(model[n].cov_ref_just, "reference written in cycle t + 2");
  require(model[n].cov_ref_late, "reference written in cycle t + 3");

  // armed between the errors and the levels: the evaluation is dropped
  disarm_override(n);
  level_before = model[n].cov_dropped;
  begin
    int values[NUM_LEGS];
    phase_values(300, 300, values);
    comp_output(n, values);
    next_cycle(2);
    write_ref(n, LAW_HYST_VAR, 0, 0);
    next_cycle(10);
  end
  check(model[n].cov_dropped > level_before, "evaluation across the arming not dropped");
endtask

// clock stopped in the middle of a dwell and of a refill, and a core reset while running
task automatic test_gating(input int n);
  set_set(n, LAW_HYST_VAR, 20, 20, 600, 900, 1);
  next_cycle(2);
  arm(n);
  for (int i = 0; i < 6; i++) begin
    evaluate_errors(n, i % 2 ? 100 : -100, 100);
    next_cycle($urandom_range(10, 200));
    req_en[n] = 1'b0;
    next_cycle($urandom_range(100, 700));
    req_en[n] = 1'b1;
    next_cycle(3);
  end
  alternate(n, 6);

  // core reset with the state and the reference set
  evaluate_errors(n, 200, 200);
  next_cycle(3);
  check(model[n].state != 3'b000, "stimulus: no state before the reset");
  core_reset();
  check(!model[n].armed && model[n].ref_alpha == 0, "reset did not clear the path");
  next_cycle(20);
  arm(n);
  alternate(n, 4);
  disarm_override(n);
  set_set(n, LAW_HYST_LIM, 0, 0, 0, 0, 0);
  next_cycle(2);
  arm(n);
  evaluate_errors(n, 30, 30);
  core_reset(1);
  next_cycle(20);
endtask

// random stimulus on one axis; the set changes only while nothing is pending
task automatic random_axis(input int n, input int steps);
  localparam longint ERROR_MAX = REF_MAX - 13000;
  for (int step = 0; step < steps; step++) begin
    int action;
    action = $urandom_range(0, 99);
    if (action < 55) begin
      int band_alpha;
      int band_beta;
      longint e_alpha;
      longint e_beta;
      band_alpha = int'(req_band[n][15:0]);
      band_beta = int'(req_band[n][31:16]);
      e_alpha = longint'($urandom_range(0, 4 * band_alpha + 20)) - 2 * band_alpha - 10;
      e_beta = longint'($urandom_range(0, 4 * band_beta + 20)) - 2 * band_beta - 10;
      if ($urandom_range(0, 9) == 0) e_alpha = $urandom_range(0, 1) ? band_alpha : -band_alpha;
      if ($urandom_range(0, 9) == 0) e_beta = $urandom_range(0, 1) ? band_beta + 1 : -band_beta;
      // keep the reference (error plus current) inside the 18-bit range
      e_alpha = e_alpha > ERROR_MAX ? ERROR_MAX : (e_alpha < -ERROR_MAX ? -ERROR_MAX : e_alpha);
      e_beta = e_beta > ERROR_MAX ? ERROR_MAX : (e_beta < -ERROR_MAX ? -ERROR_MAX : e_beta);
      evaluate_errors(n, e_alpha, e_beta, $urandom_range(0, 63) & 'h3e, $urandom_range(0, 7) != 0);
    end else if (action < 70) begin
      repeat ($urandom_range(1, 4)) begin
        sample_event(n);
        next_cycle($urandom_range(0, 150));
      end
    end else if (action < 78) begin
      if (!model[n].pending() && !model[n].in_flight()) begin
        sid_law_e law;
        law = $urandom_range(0, 1) ? LAW_HYST_LIM : LAW_HYST_VAR;
        set_set(n, law, $urandom_range(0, 3) == 0 ? $urandom_range(0, 65535)
                : $urandom_range(0, 600), $urandom_range(0, 600), $urandom_range(0, 3) == 0 ? 0
                : $urandom_range(0, 500), $urandom_range(0, 2) == 0 ? 0 : $urandom_range(1, 700),
                $urandom_range(0, 6));
        next_cycle(3);
      end
    end else if (action < 83) begin
      disarm_override(n, $urandom_range(1, 3));
    end else if (action < 88) begin
      // a law change away from hysteresis while the modulator keeps the states a while
      sid_law_e law;
      law = law_of(n);
      req_hyst_active[n] = 1'b1;
      req_mode[n] = $urandom_range(0, 1) ? 32'(LAW_PI) : 32'(LAW_DEADBEAT);
      next_cycle($urandom_range(1, 300));
      req_hyst_active[n] = 1'b0;
      next_cycle($urandom_range(1, 5));
      req_mode[n] = 32'(law);
      next_cycle(2);
    end else if (action < 91) begin
      req_en[n] = 1'b0;
      next_cycle($urandom_range(1, 400));
      req_en[n] = 1'b1;
      next_cycle(1);
    end else if (action < 94) begin
      write_ref(n, $urandom_range(0, 1) ? LAW_PI : LAW_DEADBEAT, $urandom_range(0, 4000),
                $urandom_range(0, 4000));
    end else begin
      next_cycle($urandom_range(1, 600));
    end
  end
endtask

task automatic test_random();
  int steps;
  steps = 500;
  void'($value$plusargs("steps=%d", steps));
  for (int n = 0; n < NUM_AXES; n++) begin
    set_set(n, n % 2 ? LAW_HYST_LIM : LAW_HYST_VAR, 100 * n + 30, 80, 40 * n, 200 * n, n + 1);
  end
  next_cycle(2);
  fork
    random_axis(0, steps);
    random_axis(1, steps);
    random_axis(2, steps);
    random_axis(3, steps);
  join
  core_reset();
  fork
    random_axis(0, steps / 5);
    random_axis(1, steps / 5);
    random_axis(2, steps / 5);
    random_axis(3, steps / 5);
  join
endtask
