interface sid_pm_if;
  import sid_pkg::*;

  logic en_dp;
  logic en_cordic;
  logic [NUM_AXES-1:0] en_axis;
  logic [NUM_AXES-1:0] en_filter;
  logic en_res;
  logic en_cap;
  logic isolate_dp;
  logic parked;
  logic park_stop;

  logic dp_request;
  logic dp_busy;
  logic cordic_busy;
  logic cap_busy;
  logic res_busy;
  logic res_work;

  modport pm(
      output en_dp, en_cordic, en_axis, en_filter, en_res, en_cap, isolate_dp, parked, park_stop,
      input dp_request, dp_busy, cordic_busy, cap_busy, res_busy, res_work
  );
  modport sched(input en_dp, parked, park_stop, output dp_request);
  modport dp(input isolate_dp, output dp_busy);
  modport cordic(input en_cordic, output cordic_busy);
  modport cap(input en_cap, parked, output cap_busy);
  modport unit(input en_axis, parked);
  modport bank(input en_filter, parked);
  modport rdc(input en_res, parked, park_stop, output res_busy, res_work);

endinterface
