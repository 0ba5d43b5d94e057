interface sid_fault_if;
  import sid_pkg::*;

  logic [NUM_AXES-1:0] stuck;
  logic [NUM_AXES-1:0] clk_missing;
  logic [NUM_AXES-1:0] lock_fault;
  logic [NUM_AXES-1:0] encoder;
  logic [NUM_AXES-1:0] overrun;
  logic [NUM_AXES-1:0] missed;

  modport sdm(output stuck, clk_missing, lock_fault);
  modport angle(output encoder);
  modport sched(output overrun, missed);
  modport prot(input stuck, clk_missing, lock_fault, encoder, overrun, missed);

endinterface
