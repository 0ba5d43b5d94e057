interface sid_res_if;
  import sid_pkg::*;

  // modulator period and demodulation samples, bank to resolver unit
  logic tick;
  logic [DIV_W-1:0] div;
  logic [NUM_RES-1:0] valid;
  sid_sample_t data_sin[NUM_RES];
  sid_sample_t data_cos[NUM_RES];
  logic [NUM_RES-1:0] settled;
  logic [1:0] rail[NUM_RES];
  logic [NUM_RES-1:0] channel_fault;

  // decimation marks, resolver unit to bank
  logic [NUM_RES-1:0] mark;

  // tracking updates, resolver unit to angle unit
  logic update_valid;
  logic [RES_W-1:0] update_res;
  sid_angle_t update_angle;
  sid_omega_t update_speed;
  logic [RES_AGE_W-1:0] update_age;
  logic [NUM_RES-1:0] angle_valid;
  logic [NUM_RES-1:0] fault;

  // observer slots: update_obs marks an update of observer slot update_res[AXIS_W-1:0];
  // the angle unit holds a slot restarted while its obs_run is low
  logic update_obs;
  logic [NUM_OBS-1:0] obs_valid;
  logic [NUM_OBS-1:0] obs_run;

  modport bank(
      input mark,
      output tick, div, valid, data_sin, data_cos, settled, rail, channel_fault
  );
  modport rdc(
      input tick, div, valid, data_sin, data_cos, settled, rail, channel_fault,
      input obs_run,
      output mark, update_valid, update_res, update_angle, update_speed, update_age, angle_valid,
      output fault, update_obs, obs_valid
  );
  modport angle(
      input update_valid, update_res, update_angle, update_speed, update_age, angle_valid, fault,
      input update_obs, obs_valid,
      output obs_run
  );

endinterface
