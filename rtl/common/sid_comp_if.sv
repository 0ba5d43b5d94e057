interface sid_comp_if;
  import sid_pkg::*;

  logic [NUM_AXES-1:0] valid;
  sid_comp_t value[NUM_AXES][CH_PER_AXIS];
  logic [CH_PER_AXIS-1:0] over_high[NUM_AXES];
  logic [CH_PER_AXIS-1:0] under_low[NUM_AXES];
  logic [NUM_LEGS-1:0] current_pos[NUM_AXES];
  logic [NUM_LEGS-1:0] current_neg[NUM_AXES];

  modport bank(output valid, value, over_high, under_low, current_pos, current_neg);
  modport hyst(input valid, value);
  modport pwm(input current_pos, current_neg);
  modport prot(input over_high, under_low);

endinterface
