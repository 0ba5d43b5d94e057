function automatic string slh_law_name(input sid_law_e law);
  return law == LAW_HYST_LIM ? "hysteresis (limited)" : "hysteresis (variable)";
endfunction

// slt_measure_close names no limit in its speed check, so the window's speed is checked here
task automatic slh_check_speed(input int axis, input string label);
  real mean;
  real share;
  mean = slt_speed_count[axis] > 0 ? slt_speed_sum[axis] / real'(slt_speed_count[axis]) : 0.0;
  share = (mean - slt_speed_true[axis]) / magnitude_of(slt_speed_true[axis]);
  note($sformatf(
       "%s: %0d slot updates, speed mean %.5f pu against the rotor's %.5f, off by %.3f%% (limit %.0f%%), worst single update %.2f%%",
       label,
       slt_speed_count[axis],
       mean,
       slt_speed_true[axis],
       100.0 * share,
       100.0 * SLT_SPEED_TARGET,
       100.0 * slt_speed_worst[axis]
       ));
  check(slt_speed_count[axis] >= 20, $sformatf(
        "%s: %0d slot updates measured, at least 20 needed", label, slt_speed_count[axis]));
  check(magnitude_of(share) <= SLT_SPEED_TARGET, $sformatf(
        "%s: tracked speed off by %.3f%% (limit %.0f%%)", label, 100.0 * share,
        100.0 * SLT_SPEED_TARGET));
endtask

// one measurement window: the angle in use and the slot's speed, with the path armed in the
// expected form and switching throughout
task automatic slh_window(input int axis, input sid_law_e law, input real limit,
                          input string label);
  logic [31:0] state;
  logic [31:0] count_before;
  logic [31:0] count_after;
  int first;
  real worst_d;
  real worst_q;
  real reference_q;

  bus_read(status_addr(axis, ST_HYST_FIRST + 5), count_before);
  first = vertex_q[axis].size();
  slt_measure_open(axis);
  slt_wait_samples(axis, 80);
  slt_measure_close(axis, limit, 1'b0, label);
  slh_check_speed(axis, label);
  bus_read(status_addr(axis, ST_HYST_FIRST + 0), state);
  bus_read(status_addr(axis, ST_HYST_FIRST + 5), count_after);

  // plant current at the carrier points against the reference
  reference_q = from_q15(sb_ref[axis][31:16]);
  worst_d = 0.0;
  worst_q = 0.0;
  for (int k = first; k < vertex_q[axis].size(); k++) begin
    if (magnitude_of(vertex_d[axis][k]) > worst_d) worst_d = magnitude_of(vertex_d[axis][k]);
    if (magnitude_of(vertex_q[axis][k] - reference_q) > worst_q) begin
      worst_q = magnitude_of(vertex_q[axis][k] - reference_q);
    end
  end
  note($sformatf(
       "%s: %0d switching changes in the window, plant id within %.4f of 0 and iq within %.4f of %.2f at the carrier points",
       label,
       16'(count_after[15:0] - count_before[15:0]),
       worst_d,
       worst_q,
       reference_q
       ));
  check(state[3] && state[4] == (law == LAW_HYST_LIM), $sformatf(
        "%s: HYST_STATE %08h, armed in the %s form expected", label, state,
        law == LAW_HYST_LIM ? "limited" : "variable"));
  check(count_after[15:0] != count_before[15:0], $sformatf(
        "%s: the hysteresis path did not switch in the window", label));
endtask

// one direction: catch under PI at the handover speed, then the three speed points under the law
task automatic slh_track_direction(input int axis, input axis_setup_t setup, input sl_settings_t sl,
                                   input sid_law_e law, input real sign, input bit first,
                                   input string direction);
  string label;
  label = {slh_law_name(law), " ", direction};
  slt_catch_at(axis, setup, sl, sign * slt_speed_of_emf(SLT_EMF_HANDOVER), first,
               $sformatf("%s catch under PI", label));
  set_reference(axis, 0.0, 0.15 * sign);
  slt_wait_samples(axis, 10);
  sls_change_law(axis, law);
  slt_wait_samples(axis, 30);
  hyst_check_law_in_use(axis, 1'b1, $sformatf("%s after the law change", label));

  slh_window(axis, law, SLT_HANDOVER_TARGET, $sformatf("%s at EMF %.2f (handover speed)", label,
                                                       SLT_EMF_HANDOVER));

  slt_ramp_speed(axis, sign * slt_speed_of_emf(SLT_EMF_TRACK), 50);
  slt_wait_samples(axis, 30);
  slh_window(axis, law, SLT_TRACK_TARGET, $sformatf("%s at EMF %.2f", label, SLT_EMF_TRACK));

  slt_ramp_speed(axis, sign * slt_speed_of_emf(SLT_EMF_TOP), 60);
  slt_wait_samples(axis, 30);
  slh_window(axis, law, SLT_TRACK_TARGET, $sformatf("%s at EMF %.2f", label, SLT_EMF_TOP));

  // back to PI before the disable, so that the next catch runs under PI
  set_reference(axis, 0.0, 0.0);
  sls_change_law(axis, LAW_PI);
  slt_disable(axis);
  slt_wait_mode(axis, 2'd0, 4 * SLT_INTERVAL, $sformatf("%s disable", label));
endtask

// the plant, windows and limits of top_sl_track, with the law changed to hysteresis after
// each catch
task automatic test_sl_track_hyst();
  axis_setup_t setup;
  sl_settings_t sl;
  sl = slt_default();
  watchdog_limit = 4_000_000;
  slt_plant(0, 1'b1, 0.0, 0.0);
  plant_set_angle(0, 0.3);
  setup = slt_axis_default(0);
  hyst_write_set(0, hyst_default(LAW_HYST_VAR));
  slh_track_direction(0, setup, sl, LAW_HYST_VAR, 1.0, 1'b1, "forward");
  slh_track_direction(0, setup, sl, LAW_HYST_VAR, -1.0, 1'b0, "reverse");
  slt_check_health(0, "hysteresis tracking");
  slt_check_events(0, "hysteresis tracking");
endtask

`SID_TEST("sl_track_hyst", test_sl_track_hyst())
