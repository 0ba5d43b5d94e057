// rotor angles in electrical turns: sixteen over the turn, then 0.179, 0.08 (the angle of
// top_deadbeat_step), 0.84, and 0.179 plus a third of a turn, where the phases trade places
localparam int STEP_ANGLE_COUNT = 20;
localparam int STEP_ANGLE_ROUNDS = STEP_ANGLE_COUNT / NUM_AXES;

function automatic real step_angle_at(input int index);
  case (index)
    16: return 0.179;
    17: return 0.08;
    18: return 0.84;
    19: return 0.179 + 1.0 / 3.0;
    default: return real'(index) / 16.0;
  endcase
endfunction

// references in the order they are stepped to at every angle: iq steps of each size from
// zero and back, then the iq step and the id and iq step of top_deadbeat_step and back to
// zero, so that every size is stepped with both signs
localparam int STEP_ANGLE_STEPS = 11;

// carrier points from the step sample on, the last one the twelfth sample after it
localparam int STEP_ANGLE_SAMPLES = 13;

function automatic void step_angle_reference(input int step, output real id_ref,
                                              output real iq_ref);
  real iq_steps[5];
  iq_steps = '{0.1, -0.15, 0.2, -0.189, 0.15};
  id_ref = 0.0;
  iq_ref = 0.0;
  if (step == STEP_ANGLE_STEPS - 2) begin
    id_ref = 0.1;
    iq_ref = -0.05;
  end else if (step < STEP_ANGLE_STEPS - 2 && step % 2 == 0) begin
    iq_ref = iq_steps[step/2];
  end
  id_ref = from_q15(q15(id_ref));
  iq_ref = from_q15(q15(iq_ref));
endfunction

// The rotors are turned on frozen plants, so the currents stay at zero whatever voltage the
// speed terms give meanwhile. At most one electrical turn in this time keeps the speed inside
// the range of the deadbeat law.
localparam int STEP_ANGLE_TURN_CYCLES = 16000;
localparam int STEP_ANGLE_POLE_PAIRS = 4;
localparam int STEP_ANGLE_SETTLE_CYCLES = 16000;

typedef struct {
  real angle;
  real d_from;
  real q_from;
  real d_to;
  real q_to;
  real step;
  real worst;
  int worst_at;
} step_angle_point_t;

step_angle_point_t step_angle_points[NUM_AXES][$];

function automatic real plant_electrical_turns(input int axis);
  real turns;
  case (axis)
    0: turns = g_axis[0].u_plant.angle;
    1: turns = g_axis[1].u_plant.angle;
    2: turns = g_axis[2].u_plant.angle;
    default: turns = g_axis[3].u_plant.angle;
  endcase
  turns = turns * real'(STEP_ANGLE_POLE_PAIRS);
  return turns - $floor(turns);
endfunction

function automatic string step_angle_label(input step_angle_point_t point);
  if (point.d_from == 0.0 && point.d_to == 0.0) begin
    return $sformatf("iq step %.3f from %.3f at %.4f turn", point.q_to - point.q_from,
                     point.q_from, point.angle);
  end
  return $sformatf("id and iq step to %.3f/%.3f from %.3f/%.3f at %.4f turn", point.d_to,
                   point.q_to, point.d_from, point.q_from, point.angle);
endfunction

// turn every rotor forward to its angle, wait for the speed estimates to fall to zero and
// let the currents settle at zero reference
task automatic step_angle_position(input real targets[NUM_AXES], input int speed_timeout);
  real move;
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    plant_freeze(axis, 1'b1);
    plant_set_currents(axis, 0.0, 0.0);
  end
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    move = targets[axis] - plant_electrical_turns(axis);
    move = move - $floor(move);
    move = move / real'(STEP_ANGLE_POLE_PAIRS);
    plant_set_speed(axis, move / (real'(STEP_ANGLE_TURN_CYCLES) * CYCLE_TIME));
  end
  wait_cycles(STEP_ANGLE_TURN_CYCLES);
  for (int axis = 0; axis < NUM_AXES; axis++) plant_set_speed(axis, 0.0);
  wait_cycles(speed_timeout + 4000);
  for (int axis = 0; axis < NUM_AXES; axis++) plant_freeze(axis, 1'b0);
  wait_cycles(STEP_ANGLE_SETTLE_CYCLES);
endtask

// one step on one axis: the plant current at the carrier points against the reference,
// from the second sample after the step sample on
task automatic step_angle_measure(input int axis, input real angle, input real d_from,
                                  input real q_from, input real d_to, input real q_to);
  step_angle_point_t point;
  int step_index;
  real error;
  string figures;
  step_after_compares(axis, d_to, q_to, step_index);
  wait_vertices(axis, step_index + STEP_ANGLE_SAMPLES);
  point.angle = angle;
  point.d_from = d_from;
  point.q_from = q_from;
  point.d_to = d_to;
  point.q_to = q_to;
  point.step = vector_error(d_from, q_from, d_to, q_to);
  point.worst = 0.0;
  point.worst_at = DB_STEP_REACH;
  figures = "";
  for (int k = DB_STEP_REACH; k < STEP_ANGLE_SAMPLES; k++) begin
    error = vector_error(vertex_d[axis][step_index+k], vertex_q[axis][step_index+k], d_to, q_to)
        / point.step;
    figures = {figures, $sformatf(" %.2f", 100.0 * error)};
    if (error > point.worst) begin
      point.worst = error;
      point.worst_at = k;
    end
  end
  note($sformatf("%s (axis %0d): worst %.2f%% at sample %0d; samples %0d to %0d:%s",
                 step_angle_label(point), axis, 100.0 * point.worst, point.worst_at,
                 DB_STEP_REACH, STEP_ANGLE_SAMPLES - 1, figures));
  check(point.worst <= DB_STEP_SHARE, $sformatf(
        "%s, sample %0d: %.2f%% of the step (limit %.0f%%)", step_angle_label(point),
        point.worst_at, 100.0 * point.worst, 100.0 * DB_STEP_SHARE));
  step_angle_points[axis].push_back(point);
endtask

task automatic step_angle_chain(input int axis, input real angle);
  real d_from;
  real q_from;
  real d_to;
  real q_to;
  d_from = 0.0;
  q_from = 0.0;
  for (int step = 0; step < STEP_ANGLE_STEPS; step++) begin
    step_angle_reference(step, d_to, q_to);
    step_angle_measure(axis, angle, d_from, q_from, d_to, q_to);
    d_from = d_to;
    q_from = q_to;
  end
endtask

// matched plants without dead time on four staggered axes, each at its own rotor angle
task automatic test_deadbeat_step_angle();
  axis_setup_t setups[NUM_AXES];
  logic [31:0] skipped[NUM_AXES];
  real targets[NUM_AXES];
  step_angle_point_t worst[2];
  int worst_axis[2];
  int points;
  int over;
  real lowest;
  real highest;
  foreach (setups[i]) begin
    setups[i] = deadbeat_setup();
    setups[i].phase = 500 * i;
    setups[i].dt_high = 0;
    setups[i].dt_low = 0;
    setups[i].min_pulse = 2;
    setups[i].dead_comp = 0;
  end
  watchdog_limit = 2_200_000;
  deadbeat_bring_up(4'b1111, setups);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    bus_read(status_addr(axis, ST_SCHED_FIRST + 2), skipped[axis]);
  end
  check_share_field(0, setups[0]);

  for (int round = 0; round < STEP_ANGLE_ROUNDS; round++) begin
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      targets[axis] = step_angle_at(NUM_AXES * round + axis);
    end
    step_angle_position(targets, setups[0].speed_timeout);
    fork
      step_angle_chain(0, targets[0]);
      step_angle_chain(1, targets[1]);
      step_angle_chain(2, targets[2]);
      step_angle_chain(3, targets[3]);
    join
  end

  // worst of the iq steps and of the id and iq steps
  points = 0;
  over = 0;
  lowest = 1.0;
  highest = 0.0;
  worst[0].worst = -1.0;
  worst[1].worst = -1.0;
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    for (int i = 0; i < step_angle_points[axis].size(); i++) begin
      step_angle_point_t point;
      int kind;
      point = step_angle_points[axis][i];
      kind = (point.d_from == 0.0 && point.d_to == 0.0) ? 0 : 1;
      points++;
      if (point.worst > DB_STEP_SHARE) over++;
      if (point.angle < lowest) lowest = point.angle;
      if (point.angle > highest) highest = point.angle;
      if (point.worst > worst[kind].worst) begin
        worst[kind] = point;
        worst_axis[kind] = axis;
      end
    end
  end
  check(points == STEP_ANGLE_COUNT * STEP_ANGLE_STEPS, $sformatf(
        "%0d step points measured of %0d", points, STEP_ANGLE_COUNT * STEP_ANGLE_STEPS));
  for (int kind = 0; kind < 2; kind++) begin
    if (worst[kind].worst < 0.0) continue;
    note($sformatf("worst %s: %.2f%% of the step at sample %0d (axis %0d)",
                   step_angle_label(worst[kind]), 100.0 * worst[kind].worst,
                   worst[kind].worst_at, worst_axis[kind]));
  end
  begin
    int kind;
    kind = worst[1].worst > worst[0].worst ? 1 : 0;
    note($sformatf(
         "step over rotor angle: worst %.2f%% of the step at sample %0d, %s; %0d of %0d points above %.0f%%, %0d rotor angles from %.4f to %.4f electrical turn",
         100.0 * worst[kind].worst, worst[kind].worst_at, step_angle_label(worst[kind]), over,
         points, 100.0 * DB_STEP_SHARE, STEP_ANGLE_COUNT, lowest, highest));
  end
  for (int axis = 0; axis < NUM_AXES; axis++) check_axis_health(axis, skipped[axis]);
endtask

`SID_TEST("deadbeat_step_angle", test_deadbeat_step_angle())
