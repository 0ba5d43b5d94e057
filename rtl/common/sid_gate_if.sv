interface sid_gate_if;
  import sid_pkg::*;

  logic [GATES_PER_AXIS-1:0] request[NUM_AXES];
  logic [DEAD_W-1:0] dead_high[NUM_AXES][NUM_LEGS];
  logic [DEAD_W-1:0] dead_low[NUM_AXES][NUM_LEGS];

  modport pwm(output request, dead_high, dead_low);
  modport prot(input request, dead_high, dead_low);

endinterface
