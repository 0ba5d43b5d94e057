interface sid_event_if;
  import sid_pkg::*;

  logic [NUM_AXES-1:0] sample_event;
  logic [NUM_AXES-1:0] job_event;
  sid_time_t deadline[NUM_AXES];
  logic [NUM_AXES-1:0] compares_ready;

  modport pwm(output sample_event, job_event, deadline, compares_ready);
  modport bank(input sample_event);
  modport hyst(input sample_event);
  modport angle(input sample_event, job_event);
  modport sched(input sample_event, job_event, deadline, compares_ready);

endinterface
