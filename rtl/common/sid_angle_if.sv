interface sid_angle_if;
  import sid_pkg::*;

  logic req_valid;
  logic req_wake;
  logic busy;
  logic req_ready;
  logic [AXIS_W-1:0] req_axis;
  sid_pair_e req_pair;
  logic [EVENT_TAG_W-1:0] req_tag;
  sid_angle_t req_angle;

  logic res_valid;
  logic [AXIS_W-1:0] res_axis;
  sid_pair_e res_pair;
  logic [EVENT_TAG_W-1:0] res_tag;
  sid_trig_t res_sin;
  sid_trig_t res_cos;

  sid_omega_t omega[NUM_AXES];
  sid_omega_t omega_obs[NUM_AXES];
  logic [NUM_AXES-1:0] valid;

  modport angle(
      output req_valid, req_wake, busy, req_axis, req_pair, req_tag, req_angle, omega, omega_obs,
      output valid,
      input req_ready
  );
  modport cordic(
      input req_valid, req_axis, req_pair, req_tag, req_angle,
      output req_ready, res_valid, res_axis, res_pair, res_tag, res_sin, res_cos
  );
  modport sched(
      input res_valid, res_axis, res_pair, res_tag, res_sin, res_cos, omega, omega_obs, valid
  );
  modport pwm(input valid);
  modport pm(input req_valid, req_wake, busy);

endinterface
