interface sid_obs_if;
  import sid_pkg::*;

  // observer entries, datapath to resolver unit
  logic valid;
  logic [AXIS_W-1:0] axis;
  sid_wide_t e_alpha;
  sid_wide_t e_beta;
  logic [OBS_AGE_W-1:0] age;

  modport dp(output valid, axis, e_alpha, e_beta, age);
  modport rdc(input valid, axis, e_alpha, e_beta, age);

endinterface
