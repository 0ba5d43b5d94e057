interface sid_gate_if;
  import sid_pkg::*;

  logic [GATES_PER_AXIS-1:0] request[NUM_AXES];
  logic [NUM_AXES-1:0] running;

  modport pwm(output request, running);
  modport prot(input request, running);

endinterface
