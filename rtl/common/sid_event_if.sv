interface sid_event_if;
  import sid_pkg::*;

  logic [NUM_AXES-1:0] sample_event;
  logic [NUM_AXES-1:0] job_event;
  logic [NUM_AXES-1:0] job_apply;
  sid_time_t deadline[NUM_AXES];
  logic [NUM_AXES-1:0] compares_ready;
  logic [NUM_AXES-1:0] apply_next;

  modport pwm(
      input apply_next,
      output sample_event, job_event, job_apply, deadline, compares_ready
  );
  modport bank(input sample_event);
  modport hyst(input sample_event);
  modport angle(input sample_event, job_event);
  modport sched(
      input sample_event, job_event, job_apply, deadline, compares_ready,
      output apply_next
  );

endinterface
