interface sid_trip_if;
  import sid_pkg::*;

  logic [NUM_AXES-1:0] tripped;
  logic [NUM_AXES-1:0] override;
  logic [NUM_AXES-1:0] released;

  modport prot(output tripped, override, released);
  modport unit(input tripped, override, released);

endinterface
