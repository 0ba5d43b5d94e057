// directed tests of the bank, selected by +test=NAME

// independent pin check: every high pulse lasts floor(D / 2) cycles, every low phase at least that
task automatic pin_monitor(input int div, input int cycles);
  int high_run[NUM_CH];
  int low_run [NUM_CH];
  for (int i = 0; i < NUM_CH; i++) begin
    high_run[i] = 0;
    low_run[i]  = 100;
  end
  repeat (cycles) begin
    @(negedge clk_i);
    for (int i = 0; i < NUM_CH; i++) begin
      if (sd_clk_o[i]) begin
        if (high_run[i] == 0 && low_run[i] < div - div / 2)
          fail($sformatf("sd_clk_o[%0d] low for only %0d cycles", i, low_run[i]));
        high_run[i]++;
        low_run[i] = 0;
      end else begin
        if (high_run[i] != 0 && high_run[i] != div / 2)
          fail($sformatf("sd_clk_o[%0d] high for %0d cycles", i, high_run[i]));
        high_run[i] = 0;
        low_run[i]++;
      end
    end
  end
endtask

task automatic test_osr_min();
  int osr[NUM_AXES] = '{16, 16, 32, 16};
  int period[NUM_AXES] = '{640, 320, 1280, 960};
  start_all(20, osr, period, 3, 16, 6);
  wait_valids(0, 40);
  for (int a = 0; a < NUM_AXES; a++) begin
    expect_settled(a, 40);
    expect_no_loss(a);
  end
endtask

task automatic test_osr_max();
  int osr[NUM_AXES] = '{256, 256, 256, 256};
  int period[NUM_AXES] = '{4096, 8192, 4096, 4096};
  start_all(16, osr, period, 3, 32, 5);
  wait_valids(1, 7);
  for (int a = 0; a < NUM_AXES; a++) begin
    expect_settled(a, 8);
    expect_no_loss(a);
  end
endtask

task automatic test_osr_odd();
  int osr[NUM_AXES] = '{125, 100, 25, 250};
  int period[NUM_AXES] = '{2000, 3200, 2000, 4000};
  start_all(16, osr, period, 2, 20, 7);
  wait_valids(3, 9);
  for (int a = 0; a < NUM_AXES; a++) begin
    expect_settled(a, 8);
    expect_no_loss(a);
  end
endtask

task automatic test_div_min();
  int osr[NUM_AXES] = '{25, 125, 50, 16};
  int period[NUM_AXES] = '{2000, 2000, 4000, 1024};
  fork
    begin
      start_all(16, osr, period, 1, 8, 3);
      wait_valids(2, 8);
    end
    pin_monitor(16, 30000);
  join
  for (int a = 0; a < NUM_AXES; a++) begin
    expect_settled(a, 8);
    expect_no_loss(a);
  end
endtask

task automatic test_div_max();
  int osr[NUM_AXES] = '{25, 50, 100, 20};
  int period[NUM_AXES] = '{1000, 2000, 4000, 800};
  fork
    begin
      start_all(40, osr, period, 3, 8, 6);
      set_delays(0, 0);
      set_delays(1, 2);
      set_delays(3, 45);
      wait_valids(2, 8);
    end
    pin_monitor(40, 30000);
  join
  for (int a = 0; a < NUM_AXES; a++) begin
    expect_settled(a, 8);
    expect_no_loss(a);
  end
endtask

task automatic test_full_scale();
  int osr[NUM_AXES] = '{256, 256, 256, 256};
  int period[NUM_AXES] = '{4096, 4096, 4096, 4096};
  int checked = 0;
  for (int i = 0; i < NUM_CH; i++) force_bit[i] = i % 2 == 0 ? 1 : 0;
  start_all(16, osr, period, 3, 32, 6);
  for (int a = 0; a < NUM_AXES; a++) set_limits(a, 4, 3, 0);
  repeat (8) begin
    wait_valids(0, 1);
    for (int a = 0; a < NUM_AXES; a++) begin
      for (int c = 0; c < CH; c++) begin
        if (sample_if.settled[a][c] === 1'b1) begin
          longint expected = c % 2 == 0 ? 64'sd8388608 : -64'sd8388608;
          checked++;
          if (longint'(sample_if.data[a][c]) != expected)
            fail($sformatf("full scale [%0d][%0d]: data %0d", a, c, $signed(sample_if.data[a][c])));
        end
      end
    end
  end
  if (checked == 0) fail("no settled full-scale output");
endtask

task automatic test_settle3();
  bit [11:0] pattern;
  int last_unsettled;
  int run;
  int osr[NUM_AXES] = '{64, 64, 64, 64};
  int period[NUM_AXES] = '{1024, 1024, 1024, 1024};
  start_all(16, osr, period, 3, 16, 6);
  set_events(0, 1024, 300);
  for (int k = 1; k <= 6; k++) begin
    wait_valids(0, 1);
    if (k <= 3 && sample_if.settled[0] !== 4'h0)
      fail($sformatf("valid %0d after start is settled (%b)", k, sample_if.settled[0]));
    if (k > 3 && sample_if.settled[0] !== 4'hF)
      fail($sformatf("valid %0d after start is unsettled (%b)", k, sample_if.settled[0]));
  end

  // the last lock loss is followed by three unsettled decimations in all
  set_events(0, 1000, 0);
  wait_valids(0, 1);
  set_events(0, 1024, 0);
  for (int k = 0; k < 12; k++) begin
    wait_valids(0, 1);
    pattern[k] = sample_if.settled[0] === 4'hF;
    if (sample_if.settled[0] !== 4'hF && sample_if.settled[0] !== 4'h0)
      fail($sformatf("channels of axis 0 differ in settling (%b)", sample_if.settled[0]));
  end
  last_unsettled = -1;
  for (int k = 0; k < 12; k++) if (!pattern[k]) last_unsettled = k;
  run = 0;
  for (int k = last_unsettled; k >= 0 && !pattern[k]; k--) run++;
  if (last_unsettled < 2 || last_unsettled > 9 || run != 3)
    fail($sformatf(
         "settled pattern after the loss %b, expected a final run of three unsettled", pattern));
  expect_settled(1, 8);
endtask

task automatic test_relock_osr();
  int osr[NUM_AXES] = '{50, 50, 50, 50};
  int period[NUM_AXES] = '{2000, 2000, 2000, 2000};
  int settled_before;
  start_all(20, osr, period, 3, 16, 6);
  wait_valids(0, 8);
  settled_before = u_model.settled_count[0];
  set_filter(0, 100, 3, 16);
  set_filter(1, 25, 3, 16);
  wait_cycles(777);
  set_filter(2, 100, 3, 16);
  wait_valids(0, 8);
  if (u_model.settled_count[0] <= settled_before)
    fail("axis 0 did not settle after the OSR change");
  for (int a = 0; a < 3; a++) begin
    if (sample_if.settled[a] !== 4'hF)
      fail($sformatf("axis %0d unsettled at the end (%b)", a, sample_if.settled[a]));
  end
endtask

task automatic test_relock_period();
  int osr[NUM_AXES] = '{25, 25, 25, 25};
  int period[NUM_AXES] = '{2000, 2000, 2000, 2000};
  bit fault_seen = 0;
  start_all(20, osr, period, 3, 16, 6);
  wait_valids(0, 6);
  set_events(0, 1000, 0);
  set_events(1, 1500, 11);
  set_events(2, 1234, 0);
  fork
    wait_valids(0, 12);
    begin
      do @(negedge clk_i); while (fault_if.lock_fault[2] !== 1'b1);
      fault_seen = 1;
    end
  join_any
  disable fork;
  if (!fault_seen) wait_valids(2, 6);
  if (fault_if.lock_fault[2] === 1'b1) fault_seen = 1;
  if (!fault_seen) fail("no lock fault on axis 2 with an interval off the lock rule");

  // limit changes act from the next cycle
  set_limits(2, 4, 0, 400);
  wait_cycles(2);
  if (fault_if.lock_fault[2] !== 1'b0) fail("lock fault with the limit off");
  set_limits(2, 4, 1, 400);
  wait_valids(2, 2);
  if (fault_if.lock_fault[2] !== 1'b1) fail("no lock fault at limit 1");
  set_events(2, 2000, 0);
  wait_valids(2, 8);
  if (fault_if.lock_fault[2] !== 1'b0) fail("lock fault stays after relock");
  for (int a = 0; a < NUM_AXES; a++) begin
    if (sample_if.settled[a] !== 4'hF && a != 2)
      fail($sformatf("axis %0d unsettled at the end (%b)", a, sample_if.settled[a]));
  end
  if (u_model.lock_loss_count[2] < 3) fail("too few lock losses on axis 2");
endtask

task automatic test_relock_div();
  int osr[NUM_AXES] = '{20, 20, 20, 20};
  int period[NUM_AXES] = '{2000, 2000, 4000, 2000};
  start_all(20, osr, period, 2, 16, 9);
  wait_valids(0, 6);
  set_div(25);
  wait_valids(0, 8);
  for (int a = 0; a < NUM_AXES; a++) begin
    if (sample_if.settled[a] !== 4'hF && a != 2)
      fail($sformatf("axis %0d unsettled at the end (%b)", a, sample_if.settled[a]));
  end
  set_div(16);
  set_filter(1, 25, 2, 16);
  set_filter(3, 25, 2, 16);
  wait_valids(1, 6);
  if (sample_if.settled[1] !== 4'hF) fail("axis 1 unsettled after divider 16, OSR 25");

  // capture delay changes while running
  set_delays(3, 2);
  wait_valids(3, 2);
  set_delays(3, 12);
  wait_valids(3, 2);
  set_delays(3, 1);
  wait_valids(3, 4);
endtask

task automatic test_comp_orders();
  int osr[NUM_AXES] = '{64, 64, 64, 64};
  int period[NUM_AXES] = '{1024, 1024, 1024, 1024};
  int orders[6] = '{1, 2, 3, 1, 2, 3};
  int ratios[6] = '{8, 8, 8, 32, 32, 32};
  int high_seen = 0;
  int low_seen = 0;
  start_all(16, osr, period, 1, 8, 6);
  for (int step = 0; step < 6; step++) begin
    int scale = 1;
    for (int j = 0; j < orders[step]; j++) scale *= ratios[step];
    scale /= 2;
    for (int a = 0; a < NUM_AXES; a++) begin
      for (int c = 0; c < CH; c++) set_threshold(a, c, (scale * 3) / 10, -(scale * 4) / 10);
      write_cfg(a, 3, scale / 5);
      set_filter(a, 64, orders[step], ratios[step]);
      wait_cycles(97);
    end
    repeat (60) begin
      @(negedge clk_i);
      for (int a = 0; a < NUM_AXES; a++) begin
        if (comp_if.over_high[a] != 0) high_seen++;
        if (comp_if.under_low[a] != 0) low_seen++;
      end
      wait_cycles(50);
    end
  end
  if (high_seen == 0 || low_seen == 0) fail("no threshold flag rose");
  for (int a = 0; a < NUM_AXES; a++)
    if (u_model.comp_valid_count[a] < 50) fail($sformatf("axis %0d: few comparator outputs", a));
endtask

task automatic test_thresholds();
  int osr[NUM_AXES] = '{64, 64, 64, 64};
  int period[NUM_AXES] = '{1024, 1024, 1024, 1024};
  int rises_high = 0;
  int falls_high = 0;
  int rises_low = 0;
  int falls_low = 0;
  logic previous_high;
  logic previous_low;
  start_all(16, osr, period, 3, 32, 6);
  for (int a = 0; a < NUM_AXES; a++) begin
    for (int c = 0; c < CH; c++) set_threshold(a, c, 4000 + 100 * c, -4000 - 100 * a);
  end
  previous_high = 0;
  previous_low  = 0;
  for (int step = 0; step < 600; step++) begin
    for (int i = 0; i < NUM_CH; i++)
    level_port[i] = 0.8 * $sin(6.2831853 * (step / 200.0 + i / 16.0));
    repeat (100) begin
      @(negedge clk_i);
      if (comp_if.over_high[0][0] === 1'b1 && !previous_high) rises_high++;
      if (comp_if.over_high[0][0] === 1'b0 && previous_high) falls_high++;
      if (comp_if.under_low[0][0] === 1'b1 && !previous_low) rises_low++;
      if (comp_if.under_low[0][0] === 1'b0 && previous_low) falls_low++;
      previous_high = comp_if.over_high[0][0];
      previous_low  = comp_if.under_low[0][0];
    end
  end
  if (rises_high < 2 || falls_high < 2 || rises_low < 2 || falls_low < 2)
    fail($sformatf(
         "threshold crossings: high %0d up %0d down, low %0d up %0d down",
         rises_high,
         falls_high,
         rises_low,
         falls_low
         ));
endtask

task automatic test_stuck();
  int osr[NUM_AXES] = '{64, 64, 64, 64};
  int period[NUM_AXES] = '{1024, 1024, 1024, 1024};
  longint forced_at;
  longint seen_at;
  start_all(16, osr, period, 2, 16, 6);
  for (int a = 0; a < NUM_AXES; a++) set_limits(a, 4, 0, 100);
  wait_valids(1, 4);
  if (fault_if.stuck !== '0) fail("stuck flag ahead of any stuck stream");
  force_bit[5] = 1;
  force_bit[10] = 0;
  forced_at = cycle;
  do @(negedge clk_i); while (fault_if.stuck[1] !== 1'b1 && cycle < forced_at + 5000);
  seen_at = cycle;
  if (fault_if.stuck[1] !== 1'b1) fail("no stuck flag on axis 1");
  if (seen_at - forced_at < 90 * 16) fail("stuck flag too early");
  if (sample_if.fault[1][1] !== 1'b1) fail("sample.fault of channel 5 low while stuck");
  wait_cycles(3000);
  if (fault_if.stuck[2] !== 1'b1) fail("no stuck flag on axis 2");
  force_bit[5]  = -1;
  force_bit[10] = -1;
  wait_cycles(200);
  if (fault_if.stuck !== '0) fail($sformatf("stuck flags stay after release (%b)", fault_if.stuck));

  // limit change while stuck, and the limit off
  force_bit[0] = 1;
  wait_cycles(3000);
  set_limits(0, 4, 0, 300);
  wait_cycles(2000);
  set_limits(0, 4, 0, 0);
  wait_cycles(100);
  if (fault_if.stuck[0] !== 1'b0) fail("stuck flag with the check off");
  force_bit[0] = -1;
  wait_valids(0, 4);
endtask

task automatic test_clk_missing();
  int osr[NUM_AXES] = '{64, 64, 64, 64};
  int period[NUM_AXES] = '{1024, 1024, 1024, 1024};
  start_all(16, osr, period, 2, 16, 6);
  for (int a = 0; a < NUM_AXES; a++) set_limits(a, 3, 0, 0);
  wait_valids(0, 4);
  if (fault_if.clk_missing !== '0) fail("missing clock with every return running");

  // returned clock stopped while the channels run
  return_on[4] = 1'b0;
  wait_cycles(200);
  if (fault_if.clk_missing[1] !== 1'b1) fail("no missing clock on axis 1");
  if (sample_if.fault[1] !== 4'hF) fail("sample.fault of axis 1 low with the clock missing");
  return_on[4] = 1'b1;
  wait_cycles(100);
  if (fault_if.clk_missing[1] !== 1'b0) fail("missing clock stays on axis 1");

  // returning channel disabled: its clock stops, the others still run
  return_channel[2] = 1;
  wait_cycles(100);
  set_channels(2, 4'b1101);
  wait_cycles(200);
  if (fault_if.clk_missing[2] !== 1'b1) fail("no missing clock on axis 2");
  set_channels(2, 4'b1111);
  wait_cycles(200);
  if (fault_if.clk_missing[2] !== 1'b0) fail("missing clock stays on axis 2");

  // no channel active: no missing clock
  return_on[12] = 1'b0;
  set_channels(3, 4'b0000);
  wait_cycles(300);
  if (fault_if.clk_missing[3] !== 1'b0) fail("missing clock on axis 3 with no channel active");
  set_limits(3, 1, 0, 0);
  return_on[12] = 1'b1;
  set_channels(3, 4'b1111);
  wait_cycles(300);
  if (fault_if.clk_missing[3] !== 1'b0) fail("limit 1 trips with the clock returned");

  // any return delay below one modulator period passes the tightest limit
  set_limits(0, 1, 0, 0);
  for (int k = 0; k < 12; k++) begin
    return_delay[0] = 0.3 + 3.1 * k;
    wait_cycles(400);
    if (fault_if.clk_missing[0] !== 1'b0)
      fail($sformatf("limit 1 trips with a return delay of %0.1f ns", return_delay[0]));
  end
  wait_valids(3, 4);
endtask

task automatic test_clamp();
  int osr[NUM_AXES] = '{5, 400, 64, 64};
  int period[NUM_AXES] = '{1024, 4096, 1024, 2048};
  start_all(10, osr, period, 3, 16, 63);
  set_filter(2, 64, 0, 63);
  set_filter(3, 64, 3, 3);
  wait_valids(1, 6);
  for (int a = 0; a < NUM_AXES; a++) begin
    if (sample_if.settled[a] !== 4'hF)
      fail($sformatf("axis %0d unsettled with clamped settings (%b)", a, sample_if.settled[a]));
  end
  if (cfg_if.sdm_status[0][1][29:24] != 6'd16) fail("divider 10 not clamped to 16");
  if (cfg_if.sdm_status[1][1][8:0] != 9'd256) fail("OSR 400 not clamped to 256");

  // the upper divider limit
  set_div(50);
  set_events(0, 1280, 0);
  set_events(3, 2560, 0);
  set_filter(2, 32, 0, 63);
  set_events(2, 1280, 0);
  wait_valids(0, 8);
  if (cfg_if.sdm_status[0][1][29:24] != 6'd40) fail("divider 50 not clamped to 40");
  for (int a = 0; a < NUM_AXES; a++) begin
    if (sample_if.settled[a] !== 4'hF && a != 1)
      fail($sformatf("axis %0d unsettled at divider 40 (%b)", a, sample_if.settled[a]));
  end
endtask

task automatic test_park();
  int osr[NUM_AXES] = '{64, 64, 64, 64};
  int period[NUM_AXES] = '{1024, 1024, 1024, 1024};
  start_all(16, osr, period, 2, 16, 6);
  wait_valids(2, 6);
  for (int k = 0; k < 4; k++) begin
    @(posedge clk_i);
    park_mask[2] <= 1'b1;
    wait_cycles(700 + 311 * k);
    if (sd_clk_o[11:8] !== 4'h0) fail("pins of a parked axis run");
    @(posedge clk_i);
    park_mask[2] <= 1'b0;
    wait_valids(2, 5);
    if (sample_if.settled[2] !== 4'hF) fail("axis 2 unsettled after park");
  end
  expect_no_loss(2);
  expect_no_loss(1);
endtask

// the run falls in stop_cycle: an enable write acts in the next cycle, a park one cycle later
task automatic stop_axis(input int axis, input bit by_park, input longint stop_cycle);
  longint last = stop_cycle - (by_park ? 2 : 1);
  do @(negedge clk_i); while (cycle < last);
  if (cycle != last) fail($sformatf("stop of axis %0d set after cycle %0d", axis, last));
  @(posedge clk_i);
  if (by_park) park_mask[axis] <= 1'b1;
  else cfg_if.axis_enable[axis] <= 1'b0;
  wait_cycles(40);
  @(posedge clk_i);
  if (by_park) park_mask[axis] <= 1'b0;
  else cfg_if.axis_enable[axis] <= 1'b1;
endtask

// stops placed from the last cycle of a decimation in flight backwards, by disable and by park
task automatic test_stop_in_flight();
  int osr[NUM_AXES] = '{64, 64, 64, 64};
  int period[NUM_AXES] = '{1024, 1024, 1024, 1024};
  int comp_interval = 16 * 16;
  start_all(16, osr, period, 2, 16, 6);
  wait_valids(2, 4);
  for (int by_park = 0; by_park < 2; by_park++) begin
    for (int k = 0; k < 4; k++) begin
      longint seen = sample_valid_cycle[2];
      do @(negedge clk_i); while (sample_valid_cycle[2] == seen);
      stop_axis(2, by_park[0], sample_valid_cycle[2] + period[2] - 1 - k);
      wait_valids(2, 2);
      seen = comp_valid_cycle[2];
      do @(negedge clk_i); while (comp_valid_cycle[2] == seen);
      stop_axis(2, by_park[0], comp_valid_cycle[2] + comp_interval - 1 - k);
      wait_valids(2, 2);
    end
  end
  if (u_model.dropped_sample_last[2] < 2)
    fail($sformatf(
         "%0d stops in the last cycle of a sample decimation, at least 2 planned",
         u_model.dropped_sample_last[2]
         ));
  if (u_model.dropped_comp_last[2] < 2)
    fail($sformatf(
         "%0d stops in the last cycle of a comparator decimation, at least 2 planned",
         u_model.dropped_comp_last[2]
         ));
  expect_no_loss(2);
  expect_no_loss(1);
endtask

task automatic test_ch_toggle();
  int osr[NUM_AXES] = '{32, 32, 32, 32};
  int period[NUM_AXES] = '{1280, 1280, 1280, 1280};
  void'($urandom(17));
  fork
    begin
      start_all(20, osr, period, 2, 16, 6);
      wait_valids(2, 4);
      for (int k = 0; k < 40; k++) begin
        int axis = k % 2;
        wait_cycles(50 + $urandom_range(0, 1500));
        set_channels(axis, 4'($urandom_range(0, 15)));
        if (k == 20) set_axis(3, 1'b0);
        if (k == 22) set_axis(3, 1'b1);
      end
      set_channels(0, 4'hF);
      set_channels(1, 4'hF);
      wait_valids(0, 6);

      // short disables next to a forced strobe of axis 0, within the high phase so that the
      // pin gate stays set: inactive at the strobe, or only in the cycle before the valid
      for (int k = 0; k < 4; k++) begin
        wait_valids(0, 1);
        wait_cycles(1280 - 7 - 2 + (k % 2 == 0 ? 0 : 6));
        set_channels(0, 4'hF & ~(4'h1 << k));
        if (k % 2 == 0) wait_cycles(2);
        set_channels(0, 4'hF);
      end
      wait_valids(0, 6);
    end
    pin_monitor(20, 100000);
  join_any
  disable fork;
  for (int a = 0; a < NUM_AXES; a++) begin
    if (sample_if.settled[a] !== 4'hF)
      fail($sformatf("axis %0d unsettled at the end (%b)", a, sample_if.settled[a]));
  end
  expect_no_loss(2);
endtask

task automatic test_reset_mid();
  int osr[NUM_AXES] = '{50, 50, 50, 50};
  int period[NUM_AXES] = '{2000, 2000, 2000, 2000};
  start_all(20, osr, period, 3, 16, 6);
  wait_valids(0, 5);
  wait_cycles(333);

  // reset in mid-stream, new settings in the first cycle after it
  @(posedge clk_i);
  rst_ni <= 1'b0;
  cfg_if.axis_enable <= '0;
  wait_cycles(5);
  rst_ni <= 1'b1;
  cfg_if.sdm_div <= 6'd25;
  cfg_if.cfg[0][0] <= 32'h1003_0014;
  cfg_if.axis_enable <= '1;
  for (int a = 1; a < NUM_AXES; a++) set_filter(a, 20, 2, 16);
  wait_valids(0, 8);
  for (int a = 0; a < NUM_AXES; a++) begin
    if (sample_if.settled[a] !== 4'hF)
      fail($sformatf("axis %0d unsettled after the reset (%b)", a, sample_if.settled[a]));
  end

  // reset with the axes still enabled by the host
  @(posedge clk_i);
  rst_ni <= 1'b0;
  wait_cycles(3);
  rst_ni <= 1'b1;
  cfg_if.cfg[1][0] <= 32'h0802_0032;
  wait_valids(1, 8);
endtask

// one-cycle core resets while the pins are high, the host clearing the axis enables as it does
task automatic test_reset_short();
  int osr[NUM_AXES] = '{50, 50, 50, 50};
  int period[NUM_AXES] = '{2000, 2000, 2000, 2000};
  start_all(20, osr, period, 3, 16, 6);
  wait_valids(0, 4);
  for (int k = 0; k < 4; k++) begin
    // the reset cycle falls k cycles into a high pulse of channel 0
    do @(negedge clk_i); while (sd_clk_o[0] !== 1'b1);
    wait_cycles(k);
    rst_ni <= 1'b0;
    cfg_if.axis_enable <= '0;
    @(posedge clk_i);
    rst_ni <= 1'b1;
    @(negedge clk_i);
    if (sd_clk_o !== '0) fail($sformatf("pins %04h in the cycle after a reset", sd_clk_o));
    wait_cycles(100 + 37 * k);
    for (int a = 0; a < NUM_AXES; a++) set_axis(a, 1'b1);
    wait_valids(0, 4);
    if (sample_if.settled[0] !== 4'hF)
      fail($sformatf("axis 0 unsettled after reset %0d (%b)", k, sample_if.settled[0]));
  end
endtask

task automatic test_events_meet();
  int osr[NUM_AXES] = '{32, 32, 32, 32};
  int period[NUM_AXES] = '{0, 1024, 1024, 1024};
  void'($urandom(23));
  start_all(16, osr, period, 2, 16, 6);
  for (int a = 0; a < NUM_AXES; a++) set_limits(a, 4, 2, 0);
  fork
    // random events on axis 0
    repeat (40) begin
      wait_cycles($urandom_range(1, 1500));
      event_once[0] = 1'b1;
    end
    // on axis 1 each event is followed by another 1 to 20 cycles later, so bursts of events
    // meet strobes in every position
    repeat (30) begin
      do @(negedge clk_i); while (event_if.sample_event[1] !== 1'b1);
      wait_cycles($urandom_range(1, 20));
      event_once[1] = 1'b1;
    end
    // events in the strobe cycle on axis 2
    begin
      set_events(2, 0, 0);
      repeat (30) begin
        wait_cycles(900);
        do @(negedge clk_i); while (u_model.div_k != u_model.div_d - 1);
        event_once[2] = 1'b1;
      end
    end
    // axis 3 restarted with events near its start strobe
    repeat (6) begin
      wait_cycles(3000);
      set_axis(3, 1'b0);
      wait_cycles($urandom_range(1, 40));
      event_once[3] = 1'b1;
      set_axis(3, 1'b1);
      wait_cycles($urandom_range(0, 20));
      event_once[3] = 1'b1;
    end
  join
  wait_valids(1, 2);
  if (u_model.lock_loss_count[0] == 0) fail("random events gave no lock loss");
endtask

// random settings, enables, events and faults, all checked by the model
int mix_ratios[12] = '{16, 20, 25, 32, 40, 50, 64, 100, 125, 128, 200, 256};

// events of the axis on a lockable interval for the settings in the registers
task automatic lock_events(input int axis);
  int divider;
  int ratio;
  int multiple;

  // the writes of the calling task are nonblocking: read the registers after they land
  @(negedge clk_i);
  divider = int'(cfg_if.sdm_div);
  ratio = int'(cfg_if.cfg[axis][0][8:0]);
  multiple = $urandom_range(1, 3);
  divider = divider < DIV_MIN ? DIV_MIN : divider > DIV_MAX ? DIV_MAX : divider;
  ratio = ratio < OSR_MIN ? OSR_MIN : ratio > OSR_MAX ? OSR_MAX : ratio;
  if (ratio * divider * multiple > 12000) multiple = 1;
  set_events(axis, ratio * divider * multiple, $urandom_range(0, 300));
endtask

task automatic test_random_mix();
  int osr[NUM_AXES] = '{64, 50, 25, 128};
  int period[NUM_AXES] = '{1024, 1600, 800, 2048};
  longint enable_back[NUM_AXES];
  longint park_back[NUM_AXES];
  void'($urandom(31));
  watchdog_cycles = 2000000;
  start_all(16, osr, period, 2, 16, 6);
  for (int a = 0; a < NUM_AXES; a++) begin
    enable_back[a] = 0;
    park_back[a]   = 0;
  end
  repeat (300) begin
    int axis = $urandom_range(0, NUM_AXES - 1);
    int channel = $urandom_range(0, NUM_CH - 1);
    wait_cycles($urandom_range(20, 4000));

    // disable and park episodes end after their drawn length
    for (int a = 0; a < NUM_AXES; a++) begin
      if (cfg_if.axis_enable[a] !== 1'b1 && cycle >= enable_back[a]) set_axis(a, 1'b1);
      if (park_mask[a] && cycle >= park_back[a]) begin
        @(posedge clk_i);
        park_mask[a] <= 1'b0;
      end
    end
    case ($urandom_range(
        0, 29
    ))
      0: begin
        set_div($urandom_range(14, 42));
        for (int a = 0; a < NUM_AXES; a++) lock_events(a);
      end
      1, 2: begin
        set_filter(axis, $urandom_range(0, 3) == 0 ? $urandom_range(0, 511
                   ) : mix_ratios[$urandom_range(0, 11)], $urandom_range(0, 3), $urandom_range(6, 34
                   ));
        lock_events(axis);
      end
      3: set_events(axis, $urandom_range(300, 5000), $urandom_range(0, 300));
      4, 5, 6: lock_events(axis);
      7, 8, 9: set_channels(axis, 4'($urandom_range(0, 15)));
      10: begin
        bit on;
        on = $urandom_range(0, 3) != 0;
        enable_back[axis] = cycle + $urandom_range(200, 20000);
        set_axis(axis, on);
      end
      11: begin
        bit park;
        park = $urandom_range(0, 2) == 0;
        park_back[axis] = cycle + $urandom_range(200, 20000);
        @(posedge clk_i);
        park_mask[axis] <= park;
      end
      12: write_cfg(axis, 1, $urandom());
      13, 14:
      set_threshold(axis, channel % CH, $urandom_range(0, 20000) - 8000, $urandom_range(0, 20000
                    ) - 12000);
      15: write_cfg(axis, 3, $urandom_range(0, 9000));
      16: set_limits(axis, $urandom_range(0, 6), $urandom_range(0, 4), $urandom_range(0, 300));
      17, 18: force_bit[channel] = $urandom_range(0, 2) - 1;
      19: begin
        return_on[axis*CH+return_channel[axis]] = $urandom_range(0, 3) != 0;
        return_delay[axis*CH+return_channel[axis]] = 0.3 + 0.37 * $urandom_range(0, 100);
      end
      20, 21, 22, 23: level_port[channel] = ($urandom_range(0, 1800) - 900) / 1000.0;
      24, 25: event_once[axis] = 1'b1;
      26: begin
        @(posedge clk_i);
        rst_ni <= 1'b0;
        cfg_if.axis_enable <= '0;
        wait_cycles($urandom_range(1, 6));
        rst_ni <= 1'b1;
        cfg_if.sdm_div <= 6'($urandom_range(16, 40));
        cfg_if.axis_enable <= '1;
        for (int a = 0; a < NUM_AXES; a++) lock_events(a);
      end
      default: wait_cycles($urandom_range(1000, 5000));
    endcase
  end
  for (int a = 0; a < NUM_AXES; a++) begin
    if (u_model.valid_count[a] < 50) fail($sformatf("axis %0d: few valids", a));
    expect_settled(a, 50);
  end
endtask

// lending: axes in lenders give their pairs to resolvers, the others run as motor axes
task automatic start_lending(input int div, input logic [NUM_AXES-1:0] lenders,
                             input int osr[NUM_AXES], input int period[NUM_AXES],
                             input int res_osr[NUM_RES], input int res_period[NUM_RES]);
  set_div(div);
  for (int a = 0; a < NUM_AXES; a++) begin
    set_filter(a, osr[a], 2, 16);
    set_delays(a, 6);
    set_limits(a, 4, 3, 400);
    write_cfg(a, 3, 2000);
    for (int c = 0; c < CH; c++) set_threshold(a, c, 6000, -6000);
  end
  for (int r = 0; r < NUM_RES; r++) set_res_osr(r, res_osr[r]);
  reset_bank(8);
  for (int a = 0; a < NUM_AXES; a++) begin
    set_channels(a, 4'hF);
    if (lenders[a]) set_lend(a, 1'b1);
    else set_axis(a, 1'b1);
    set_events(a, period[a], (a * period[a]) / NUM_AXES);
  end
  for (int r = 0; r < NUM_RES; r++) begin
    if (lenders[r/PAIRS_PER_AXIS] && res_period[r] > 0)
      set_marks(r, res_period[r], (r * 337) % res_period[r]);
  end
endtask

task automatic expect_res_settled(input int r, input int minimum);
  if (u_model.res_settled_count[r] < minimum)
    fail($sformatf(
         "resolver %0d: %0d settled valids, at least %0d expected",
         r,
         u_model.res_settled_count[r],
         minimum
         ));
  if (res_if.settled[r] !== 1'b1) fail($sformatf("resolver %0d unsettled at the end", r));
endtask

task automatic expect_res_no_loss(input int r);
  if (u_model.res_loss_count[r] != 0)
    fail($sformatf("resolver %0d: %0d lock losses, none expected", r, u_model.res_loss_count[r]));
endtask

// settled valids of one resolver from now on, as a pattern, oldest in bit 0
task automatic res_pattern(input int r, input int count, output bit [31:0] pattern);
  pattern = '0;
  for (int k = 0; k < count; k++) begin
    wait_res_valids(r, 1);
    pattern[k] = res_if.settled[r] === 1'b1;
  end
endtask

// two lenders beside two motor axes, each pair on its own OSR and mark interval, sample events
// on the lenders as well; then a divider change with one OSR changed to keep the lock rule
task automatic test_lend_lock();
  int osr[NUM_AXES] = '{50, 50, 50, 50};
  int period[NUM_AXES] = '{2000, 1000, 2000, 1000};
  int res_osr[NUM_RES] = '{250, 250, 50, 200, 250, 250, 25, 125};
  int res_period[NUM_RES] = '{0, 0, 20000, 20000, 0, 0, 10000, 10000};
  int settled_before[NUM_RES];
  watchdog_cycles = 1200000;
  start_lending(20, 4'b1010, osr, period, res_osr, res_period);
  wait_res_valids(3, 8);
  for (int r = 2; r < NUM_RES; r++) begin
    if (r == 4 || r == 5) continue;
    expect_res_settled(r, 4);
    expect_res_no_loss(r);
  end
  for (int a = 0; a < NUM_AXES; a += 2) begin
    expect_settled(a, 40);
    expect_no_loss(a);
  end
  if (u_model.valid_count[1] != 0 || u_model.valid_count[3] != 0)
    fail("sample valids of a lending axis");

  // divider 25: resolver 7 moves to OSR 100, the motor axes to an interval of 2500
  for (int r = 0; r < NUM_RES; r++) settled_before[r] = u_model.res_settled_count[r];
  set_div(25);
  set_res_osr(7, 100);
  set_events(0, 2500, 0);
  set_events(2, 2500, 0);
  wait_res_valids(3, 8);
  for (int r = 2; r < NUM_RES; r++) begin
    if (r == 4 || r == 5) continue;
    if (u_model.res_loss_count[r] > (r == 7 ? 2 : 1))
      fail($sformatf("resolver %0d: %0d losses for one divider change", r, u_model.res_loss_count[r]
           ));
    if (u_model.res_settled_count[r] < settled_before[r] + 3)
      fail($sformatf("resolver %0d did not settle at divider 25", r));
    if (res_if.settled[r] !== 1'b1) fail($sformatf("resolver %0d unsettled at the end", r));
  end
  if (cfg_if.sdm_status[3][3][8:0] != 9'd100) fail("SDM_PAIR of axis 3 does not show OSR 100");
  if (cfg_if.sdm_status[1][1][8:0] != 9'd50) fail("SDM_SETTING of axis 1 does not show OSR 50");
endtask

// an OSR change of one pair: that pair reads unsettled for three decimations, the other pair of
// the axis stays settled
task automatic test_lend_osr();
  int osr[NUM_AXES] = '{64, 64, 64, 64};
  int period[NUM_AXES] = '{1280, 1280, 0, 1280};
  int res_osr[NUM_RES] = '{250, 250, 250, 250, 50, 100, 250, 250};
  int res_period[NUM_RES] = '{0, 0, 0, 0, 2000, 2000, 0, 0};
  bit [31:0] pattern;
  int last_unsettled;
  int run;
  start_lending(20, 4'b0100, osr, period, res_osr, res_period);
  wait_res_valids(4, 8);
  expect_res_settled(4, 4);
  expect_res_settled(5, 4);

  // the write lands just after a valid, so the boundary decimation half way takes the new OSR
  wait_res_valids(4, 1);
  set_res_osr(4, 100);
  fork
    res_pattern(4, 10, pattern);
    begin
      repeat (10) begin
        wait_res_valids(5, 1);
        if (res_if.settled[5] !== 1'b1) fail("resolver 5 unsettled by the OSR change of 4");
      end
    end
  join
  last_unsettled = -1;
  for (int k = 0; k < 10; k++) if (!pattern[k]) last_unsettled = k;
  run = 0;
  for (int k = last_unsettled; k >= 0 && !pattern[k]; k--) run++;
  if (run != 3 || last_unsettled > 6)
    fail(
        $sformatf(
        "resolver 4 settled pattern %b after the OSR change, expected three unsettled", pattern[9:0]
        ));
  if (cfg_if.sdm_status[2][1][8:0] != 9'd100) fail("SDM_SETTING of axis 2 does not show OSR 100");
  if (cfg_if.sdm_status[2][3][8:0] != 9'd100) fail("SDM_PAIR of axis 2 does not show OSR 100");
  expect_settled(0, 20);
endtask

// marks off the lock rule on one pair: its lock losses, LOSS_RUN and lock fault, reported to its
// resolver only
task automatic test_lend_loss();
  int osr[NUM_AXES] = '{64, 64, 64, 64};
  int period[NUM_AXES] = '{0, 1280, 1280, 1280};
  int res_osr[NUM_RES] = '{25, 25, 250, 250, 250, 250, 250, 250};
  int res_period[NUM_RES] = '{2000, 2000, 0, 0, 0, 0, 0, 0};
  bit fault_seen = 0;
  bit event_seen = 0;
  start_lending(20, 4'b0001, osr, period, res_osr, res_period);
  set_limits(0, 4, 2, 400);
  wait_res_valids(1, 6);
  expect_res_no_loss(1);

  // pair 1 off the rule until its lock fault
  set_marks(1, 1900, 0);
  fork
    begin
      repeat (12) begin
        wait_res_valids(1, 1);
        if (res_if.channel_fault[1] === 1'b1) fault_seen = 1;
        if (res_if.channel_fault[0] !== 1'b0) fail("channel fault of resolver 0 from pair 1");
        if (fault_if.lock_fault[0] !== 1'b0)
          fail("lock fault of a lending axis reaches protection");
      end
    end
    begin
      do @(negedge clk_i); while (cfg_if.evt_lock_lost[0] !== 1'b1);
      event_seen = 1;
    end
  join
  if (!fault_seen) fail("no channel fault of resolver 1 with marks off the lock rule");
  if (!event_seen) fail("no evt_lock_lost of the lender");
  if (u_model.res_loss_count[1] < 3) fail("too few lock losses of resolver 1");
  expect_res_no_loss(0);
  if (cfg_if.sdm_status[0][3][18] !== 1'b1 || cfg_if.sdm_status[0][3][31:24] < 8'd2)
    fail($sformatf("SDM_PAIR of axis 0 is %h, expected a lock fault", cfg_if.sdm_status[0][3]));
  if (cfg_if.sdm_status[0][0][18] !== 1'b0) fail("LOCK_FAULT of pair 0 set by pair 1");

  // back on the rule: the fault clears at the first mark on the boundary
  set_marks(1, 2000, 0);
  wait_res_valids(1, 6);
  if (res_if.channel_fault[1] !== 1'b0) fail("channel fault of resolver 1 stays after relock");
  if (res_if.settled[1] !== 1'b1) fail("resolver 1 unsettled after relock");

  // now pair 0, with the limit off and then at 1
  set_limits(0, 4, 0, 400);
  set_marks(0, 1700, 0);
  wait_res_valids(0, 4);
  if (res_if.channel_fault[0] !== 1'b0) fail("lock fault of resolver 0 with the limit off");
  set_limits(0, 4, 1, 400);
  wait_res_valids(0, 2);
  if (res_if.channel_fault[0] !== 1'b1) fail("no lock fault of resolver 0 at limit 1");
  if (cfg_if.sdm_status[0][0][18] !== 1'b1) fail("LOCK_FAULT of pair 0 not shown");
  if (fault_if.lock_fault !== '0) fail("lock fault reaches protection");
  set_marks(0, 2000, 0);
  wait_res_valids(0, 6);
  if (res_if.channel_fault !== '0) fail("channel faults stay after relock");
endtask

// rails, stuck bits and a missing returned clock of a lending axis
task automatic test_lend_faults();
  int osr[NUM_AXES] = '{64, 64, 64, 64};
  int period[NUM_AXES] = '{1280, 1280, 0, 1280};
  int res_osr[NUM_RES] = '{250, 250, 250, 250, 25, 25, 250, 250};
  int res_period[NUM_RES] = '{0, 0, 0, 0, 1000, 1500, 0, 0};
  int rails;
  start_lending(20, 4'b0100, osr, period, res_osr, res_period);
  set_limits(2, 4, 3, 0);
  wait_res_valids(5, 6);
  if (res_if.rail[4] !== 2'b00 || res_if.rail[5] !== 2'b00) fail("rail flags on live streams");

  // sine of resolver 5 held at 1, its cosine at 0: both rails at every settled valid
  force_bit[10] = 1;
  force_bit[11] = 0;
  wait_res_valids(5, 2);
  rails = 0;
  repeat (8) begin
    wait_res_valids(5, 1);
    if (res_if.settled[5] === 1'b1) begin
      rails++;
      if (res_if.rail[5] !== 2'b11) fail($sformatf("rail[5] is %b at full scale", res_if.rail[5]));
      if (res_if.data_sin[5] !== 25'sd7813 || res_if.data_cos[5] !== -25'sd7812)
        fail($sformatf(
             "resolver 5 data %0d %0d at the rails", res_if.data_sin[5], res_if.data_cos[5]));
    end
    if (res_if.rail[4] !== 2'b00) fail("rail flags on resolver 4 from resolver 5");
  end
  if (rails < 4) fail("too few settled valids at the rails");
  force_bit[10] = -1;
  force_bit[11] = -1;
  wait_res_valids(5, 6);
  if (res_if.rail[5] !== 2'b00) fail("rail flags stay after release");

  // stuck cosine of resolver 4
  set_limits(2, 4, 3, 100);
  force_bit[9] = 0;
  wait_cycles(150 * 20);
  if (res_if.channel_fault !== 8'b0001_0000)
    fail($sformatf("channel faults %b with channel 9 stuck", res_if.channel_fault));
  if (fault_if.stuck[2] !== 1'b0) fail("stuck flag of a lending axis reaches protection");
  if (cfg_if.sdm_status[2][0][11:8] !== 4'b0010) fail("STUCK of channel 9 not shown");
  force_bit[9] = -1;
  wait_cycles(200);
  if (res_if.channel_fault !== '0) fail("channel fault stays after the stuck bit");

  // missing returned clock of the lender: both of its resolvers
  return_on[8] = 1'b0;
  wait_cycles(200);
  if (res_if.channel_fault !== 8'b0011_0000)
    fail($sformatf("channel faults %b with the clock missing", res_if.channel_fault));
  if (fault_if.clk_missing !== '0) fail("missing clock of a lending axis reaches protection");
  if (cfg_if.sdm_status[2][0][19] !== 1'b1) fail("CLK_MISSING of the lender not shown");

  // a motor axis still reports its own
  return_on[4] = 1'b0;
  wait_cycles(200);
  if (fault_if.clk_missing !== 4'b0010) fail("missing clock of motor axis 1 not reported");
  return_on[4] = 1'b1;
  return_on[8] = 1'b1;
  wait_cycles(100);
  if (res_if.channel_fault !== '0 || fault_if.clk_missing !== '0) fail("faults stay");
  wait_res_valids(4, 4);
endtask

// a lent channel's comparator runs with its thresholds unused; a motor axis on the same levels
// raises its flags
task automatic test_lend_thresholds();
  int osr[NUM_AXES] = '{64, 64, 64, 64};
  int period[NUM_AXES] = '{1024, 1024, 1024, 1024};
  int res_osr[NUM_RES] = '{250, 250, 64, 64, 250, 250, 250, 250};
  int res_period[NUM_RES] = '{0, 0, 2048, 2048, 0, 0, 0, 0};
  int motor_flags = 0;
  int comp_valids = 0;
  start_lending(16, 4'b0010, osr, period, res_osr, res_period);
  for (int a = 0; a < 2; a++) begin
    write_cfg(a, 3, 100);
    for (int c = 0; c < CH; c++) set_threshold(a, c, 200, -200);
  end
  for (int step = 0; step < 200; step++) begin
    for (int c = 0; c < CH; c++) begin
      level_port[c] = 0.8 * $sin(6.2831853 * (step / 50.0 + c / 8.0));
      level_port[CH+c] = level_port[c];
    end
    repeat (100) begin
      @(negedge clk_i);
      if (comp_if.over_high[0] != '0 || comp_if.under_low[0] != '0 ||
          comp_if.current_pos[0] != '0 || comp_if.current_neg[0] != '0)
        motor_flags++;
      if (comp_if.valid[1] === 1'b1) comp_valids++;
      if (comp_if.over_high[1] !== '0 || comp_if.under_low[1] !== '0 ||
          comp_if.current_pos[1] !== '0 || comp_if.current_neg[1] !== '0)
        fail("threshold flag or current sign of a lending axis");
    end
  end
  if (motor_flags == 0) fail("no flag on the motor axis");
  if (comp_valids < 20) fail("few comparator valids of the lending axis");
  if (cfg_if.sdm_status[1][0][15:12] !== 4'hF) fail("READY of the lending axis not shown");
  expect_res_settled(2, 8);
  expect_res_settled(3, 8);
endtask

// park leaves a lender running; its filter domain gated stops it, and it restarts with a start
// strobe
task automatic test_lend_park();
  int osr[NUM_AXES] = '{50, 50, 50, 50};
  int period[NUM_AXES] = '{2000, 0, 2000, 2000};
  int res_osr[NUM_RES] = '{250, 250, 40, 50, 250, 250, 250, 250};
  int res_period[NUM_RES] = '{0, 0, 4000, 4000, 0, 0, 0, 0};
  bit [31:0] pattern;
  start_lending(20, 4'b0010, osr, period, res_osr, res_period);
  wait_res_valids(2, 6);
  for (int k = 0; k < 3; k++) begin
    int earlier = u_model.res_settled_count[2];
    @(posedge clk_i);
    park_mask <= '1;
    wait_cycles(5000 + 1234 * k);
    if (sd_clk_o[3:0] !== 4'h0 || sd_clk_o[15:8] !== 8'h0) fail("pins of a parked motor axis run");
    if (u_model.res_settled_count[2] < earlier + 1) fail("lender stopped in park");
    if (pm_if.en_filter !== 4'b0010) fail($sformatf("filter enables %b in park", pm_if.en_filter));
    @(posedge clk_i);
    park_mask <= '0;
    wait_valids(0, 4);
  end
  expect_res_no_loss(2);
  expect_res_no_loss(3);
  expect_res_settled(2, 8);

  // filter domain of the lender off
  @(posedge clk_i);
  filter_off[1] <= 1'b1;
  wait_cycles(3000);
  if (sd_clk_o[7:4] !== 4'h0) fail("pins of a lender with its filter domain off run");
  @(posedge clk_i);
  filter_off[1] <= 1'b0;
  // the first mark only aligns the counter, and the interval is four decimations
  res_pattern(3, 6, pattern);
  if (pattern[5:1] != 5'b11111)
    fail($sformatf("resolver 3 settled pattern %b after the restart, expected 11111x", pattern[5:0]
         ));
  expect_res_no_loss(3);
endtask

// an axis moves from motor to lender and back
task automatic test_lend_switch();
  int osr[NUM_AXES] = '{32, 32, 32, 32};
  int period[NUM_AXES] = '{1280, 1280, 1280, 1280};
  int res_osr[NUM_RES] = '{250, 250, 250, 250, 250, 250, 50, 100};
  int res_period[NUM_RES] = '{0, 0, 0, 0, 0, 0, 4000, 4000};
  void'($urandom(41));
  start_lending(20, 4'b0000, osr, period, res_osr, res_period);
  set_marks(6, 4000, 100);
  set_marks(7, 4000, 1900);
  for (int k = 0; k < 4; k++) begin
    wait_valids(3, 5 + k);
    if (sample_if.settled[3] !== 4'hF) fail("axis 3 unsettled as a motor axis");
    set_axis(3, 1'b0);
    wait_cycles($urandom_range(1, 30));
    set_lend(3, 1'b1);
    wait_res_valids(7, 5);
    if (res_if.settled[6] !== 1'b1 || res_if.settled[7] !== 1'b1)
      fail("axis 3 pairs unsettled as a lender");
    if (k == 2) set_channels(3, 4'b1100);
    if (k == 3) set_channels(3, 4'b0011);
    wait_cycles($urandom_range(1, 3000));
    set_lend(3, 1'b0);
    set_channels(3, 4'hF);
    wait_cycles($urandom_range(1, 30));
    set_axis(3, 1'b1);
  end
  wait_valids(3, 5);
  if (cfg_if.sdm_status[3][3] !== '0) fail("SDM_PAIR of a motor axis is not zero");
  expect_no_loss(3);
  expect_res_no_loss(6);
  expect_res_no_loss(7);
endtask

// marks of the resolver on a lockable interval for the settings in the registers
task automatic lock_marks(input int r);
  int divider;
  int ratio;
  int multiple;
  @(negedge clk_i);
  divider = int'(cfg_if.sdm_div);
  ratio = int'(cfg_if.res_set[r][8:0]);
  multiple = $urandom_range(1, 4);
  divider = divider < DIV_MIN ? DIV_MIN : divider > DIV_MAX ? DIV_MAX : divider;
  ratio = ratio < OSR_MIN ? OSR_MIN : ratio > OSR_MAX ? OSR_MAX : ratio;
  if (ratio * divider * multiple > 20000) multiple = 1;
  set_marks(r, ratio * divider * multiple, $urandom_range(0, 300));
endtask

// random settings, enables, marks, events and faults on lenders and motor axes, all checked by
// the model
task automatic test_lend_random();
  int osr[NUM_AXES] = '{64, 50, 25, 128};
  int period[NUM_AXES] = '{1280, 2000, 1000, 2560};
  int res_osr[NUM_RES] = '{25, 50, 100, 125, 40, 20, 200, 250};
  int res_period[NUM_RES] = '{2000, 2000, 4000, 5000, 4000, 2000, 8000, 10000};
  void'($urandom(53));
  watchdog_cycles = 2000000;
  start_lending(20, 4'b0101, osr, period, res_osr, res_period);
  repeat (250) begin
    int axis = $urandom_range(0, NUM_AXES - 1);
    int r = $urandom_range(0, NUM_RES - 1);
    int channel = $urandom_range(0, NUM_CH - 1);
    wait_cycles($urandom_range(20, 6000));
    case ($urandom_range(
        0, 19
    ))
      0: begin
        set_div($urandom_range(14, 42));
        for (int a = 0; a < NUM_AXES; a++) lock_events(a);
        for (int k = 0; k < NUM_RES; k++) lock_marks(k);
      end
      1, 2: begin
        set_res_osr(r, $urandom_range(0, 3) == 0 ? $urandom_range(0, 511
                    ) : mix_ratios[$urandom_range(0, 11)]);
        lock_marks(r);
      end
      3, 4, 5: lock_marks(r);
      6: set_marks(r, $urandom_range(300, 6000), 0);
      7: mark_once[r] = 1'b1;
      8, 9: set_channels(axis, 4'($urandom_range(0, 15)));
      10: begin
        // an axis turns into a lender or back, always through a disabled cycle, and at most
        // two axes lend
        if (cfg_if.lend[axis] === 1'b1) begin
          set_lend(axis, 1'b0);
          set_axis(axis, 1'b1);
        end else if ($countones(cfg_if.lend) < 2) begin
          set_axis(axis, 1'b0);
          set_lend(axis, 1'b1);
        end
      end
      11: begin
        @(posedge clk_i);
        park_mask <= $urandom_range(0, 2) == 0 ? 4'($urandom_range(0, 15)) : '0;
      end
      12: begin
        @(posedge clk_i);
        filter_off[axis] <= $urandom_range(0, 3) == 0;
      end
      13: set_limits(axis, $urandom_range(0, 6), $urandom_range(0, 4), $urandom_range(0, 300));
      14: force_bit[channel] = $urandom_range(0, 2) - 1;
      15: return_on[axis*CH+return_channel[axis]] = $urandom_range(0, 3) != 0;
      16, 17: level_port[channel] = ($urandom_range(0, 1800) - 900) / 1000.0;
      18: event_once[axis] = 1'b1;
      default: begin
        @(posedge clk_i);
        rst_ni <= 1'b0;
        cfg_if.axis_enable <= '0;
        wait_cycles($urandom_range(1, 6));
        rst_ni <= 1'b1;
        for (int a = 0; a < NUM_AXES; a++) if (cfg_if.lend[a] !== 1'b1) set_axis(a, 1'b1);
      end
    endcase
  end
  for (int r = 0; r < NUM_RES; r++) begin
    if (u_model.res_valid_count[r] == 0 && cfg_if.lend[r/PAIRS_PER_AXIS] === 1'b1)
      fail($sformatf("resolver %0d: no valid", r));
  end

  // axes 0 and 2 lend, faults released and marks on the lock rule: every lent pair ends settled
  for (int a = 0; a < NUM_AXES; a++) begin
    if (a % 2 != 0 && cfg_if.lend[a] === 1'b1) begin
      set_lend(a, 1'b0);
      set_axis(a, 1'b1);
    end
  end
  for (int a = 0; a < NUM_AXES; a += 2) begin
    if (cfg_if.lend[a] !== 1'b1) begin
      set_axis(a, 1'b0);
      set_lend(a, 1'b1);
    end
  end
  for (int i = 0; i < NUM_CH; i++) begin
    force_bit[i] = -1;
    return_on[i] = 1'b1;
  end
  @(posedge clk_i);
  park_mask  <= '0;
  filter_off <= '0;
  for (int a = 0; a < NUM_AXES; a++) set_channels(a, 4'hF);
  for (int r = 0; r < NUM_RES; r++) lock_marks(r);
  for (int r = 0; r < NUM_RES; r++) begin
    if (cfg_if.lend[r/PAIRS_PER_AXIS] === 1'b1) begin
      fork
        automatic int k = r;
        begin
          wait_res_valids(k, 6);
          if (res_if.settled[k] !== 1'b1) fail($sformatf("resolver %0d unsettled at the end", k));
        end
      join_none
    end
  end
  wait fork;
endtask

task automatic run_test(input string name);
  case (name)
    "osr_min": test_osr_min();
    "osr_max": test_osr_max();
    "osr_odd": test_osr_odd();
    "div_min": test_div_min();
    "div_max": test_div_max();
    "full_scale": test_full_scale();
    "settle3": test_settle3();
    "relock_osr": test_relock_osr();
    "relock_period": test_relock_period();
    "relock_div": test_relock_div();
    "comp_orders": test_comp_orders();
    "thresholds": test_thresholds();
    "stuck": test_stuck();
    "clk_missing": test_clk_missing();
    "ch_toggle": test_ch_toggle();
    "reset_mid": test_reset_mid();
    "reset_short": test_reset_short();
    "random_init": test_osr_min();
    "events_meet": test_events_meet();
    "clamp": test_clamp();
    "park": test_park();
    "stop_in_flight": test_stop_in_flight();
    "random_mix": test_random_mix();
    "lend_lock": test_lend_lock();
    "lend_osr": test_lend_osr();
    "lend_loss": test_lend_loss();
    "lend_faults": test_lend_faults();
    "lend_thresholds": test_lend_thresholds();
    "lend_park": test_lend_park();
    "lend_switch": test_lend_switch();
    "lend_random": test_lend_random();
    default: fail({"unknown test ", name});
  endcase
endtask
