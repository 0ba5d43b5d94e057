interface sid_switch_if;
  import sid_pkg::*;

  logic [NUM_AXES-1:0] valid;
  logic [NUM_LEGS-1:0] state[NUM_AXES];
  logic [NUM_AXES-1:0] hyst_active;
  sid_period_t ontime[NUM_AXES][NUM_LEGS];
  sid_period_t ontime_obs[NUM_AXES][NUM_LEGS];

  modport hyst(output valid, state, input hyst_active);
  modport pwm(input valid, state, output hyst_active, ontime, ontime_obs);
  modport sched(input ontime_obs);
  modport dp(input ontime);

endinterface
