interface sid_sample_if;
  import sid_pkg::*;

  logic [NUM_AXES-1:0] valid;
  sid_sample_t data[NUM_AXES][CH_PER_AXIS];
  logic [CH_PER_AXIS-1:0] settled[NUM_AXES];
  logic [CH_PER_AXIS-1:0] fault[NUM_AXES];

  modport bank(output valid, data, settled, fault);
  modport sched(input valid, data, settled, fault);

endinterface
