module sid_pm_checker
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,
    input logic en_dp,
    input logic en_cordic,
    input logic [NUM_AXES-1:0] en_axis,
    input logic [NUM_AXES-1:0] en_filter,
    input logic en_res,
    input logic en_cap,
    input logic dp_request,
    input logic dp_busy,
    input logic parked,
    input logic park_stop,
    input logic parked_state,
    input logic stop_state,
    input logic guard_done,
    input logic park_request,
    input logic evt_parked,
    input logic req_valid,
    input logic req_wake,
    input logic angle_busy,
    input logic res_work,
    input logic isolate_dp,
    input logic cordic_busy,
    input logic cap_busy,
    input logic [NUM_AXES-1:0] lend,
    input logic [CH_PER_AXIS-1:0] ch_enable[NUM_AXES],
    input logic [NUM_RES-1:0] res_on,
    input logic res_busy,
    input logic [NUM_AXES-1:0] sensorless,
    input logic [NUM_AXES-1:0] axis_enable
);

  logic reset_active;
  logic [NUM_AXES-1:0] lend_active;

  assign reset_active = !rst_ni || !presetn_i;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      lend_active[n] = lend[n] && (|ch_enable[n]);
    end
  end

  assert property (@(posedge clk_i) reset_active |-> en_dp && en_cordic && (&en_axis) && en_cap)
  else $error("clock enable low during reset");

  assert property (@(posedge clk_i) reset_active |-> (&en_filter) && en_res)
  else $error("filter or resolver enable low during reset");

  assert property (@(posedge clk_i) (res_on != '0) || res_busy |=> en_res)
  else $error("resolver enable low while a resolver is on or busy");

  assert property (@(posedge clk_i) ((sensorless & axis_enable) != '0) && !parked |=> en_res)
  else $error("resolver enable low while a sensorless axis runs");

  // the resolver domain was wanted in the previous cycle
  logic res_wanted_q;

  always_ff @(posedge clk_i) begin
    res_wanted_q <= reset_active || (res_on != '0) || res_busy ||
        (((sensorless & axis_enable) != '0) && !parked);
  end

  // A reset cycle is excluded through the sampled reset, not through disable iff, which reads the
  // current value. A one-cycle reset released at the clock edge would otherwise be missed.
  assert property (@(posedge clk_i) !reset_active && !res_wanted_q |-> !en_res)
  else $error("resolver enable high without a resolver, a busy unit or a sensorless axis");

  assert property (@(posedge clk_i) (en_filter & en_axis) == en_axis)
  else $error("modulator domain enabled without its filter domain");

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_filter
    assert property (@(posedge clk_i) lend_active[n] |=> en_filter[n])
    else $error("filter enable low while axis %0d lends", n);

    assert property (@(posedge clk_i) !reset_active && parked_state && $past(
        parked_state
    ) && !$past(
        reset_active
    ) && !$past(
        lend_active[n]
    ) |-> !en_filter[n])
    else $error("filter domain of axis %0d enabled while parked", n);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) dp_request || dp_busy |=> en_dp)
  else $error("datapath enable low after a request");

  assert property (@(posedge clk_i) !reset_active && parked_state && $past(
      parked_state
  ) && !$past(
      reset_active
  ) |-> (en_axis == '0) && !en_dp)
  else $error("axis or datapath domain enabled while parked");

  assert property (@(posedge clk_i) !reset_active && parked && $past(
      parked
  ) && !$past(
      reset_active
  ) |-> !en_cap)
  else $error("capture domain enabled while parked");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid || req_wake || cordic_busy |=> en_cordic)
  else $error("cordic enable low after a request or a wake");

  // park entry waits for the angle unit and the observers
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      parked_state && !$past(parked_state) |-> !$past(angle_busy) && !$past(res_work))
  else $error("park entered with angle or observer work in hand");

  assert property (@(posedge clk_i) !reset_active && parked_state && !$past(reset_active)
      |-> !en_cordic)
  else $error("cordic domain enabled while parked");

  // A resolver on since the second cycle before the entry excuses the resolver domain, because
  // the work of a resolver turned off in park runs on after the turn-off.
  logic res_on_q;
  logic res_since_q;

  always_ff @(posedge clk_i) begin
    res_on_q <= res_on != '0;
    res_since_q <= (res_on != '0) || (parked_state ? res_since_q : res_on_q);
  end

  assert property (@(posedge clk_i) !reset_active && parked_state && $past(
      parked_state
  ) && !$past(
      reset_active
  ) && (res_on == '0) && !res_since_q |-> !en_res)
  else $error("resolver domain enabled while parked with no resolver on");

  // entry held by angle work alone
  cover_prk_entry_held_angle :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      stop_state && park_request && guard_done && !dp_request && !dp_busy && !req_valid &&
      !cordic_busy && !res_work && angle_busy);

  // operand isolation outside reset cycles and the cycle after them
  logic reset_q;

  always_ff @(posedge clk_i) begin
    reset_q <= reset_active;
  end

  assert property (@(posedge clk_i) !reset_active && !reset_q |-> isolate_dp == !en_dp)
  else $error("isolate_dp not the inverse of en_dp");

  assert property (@(posedge clk_i) cap_busy && !parked |=> en_cap)
  else $error("capture enable low after a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) parked |-> park_stop)
  else $error("parked without park stop");

  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_parked |-> parked && !$past(parked))
  else $error("parked event outside park entry");

endmodule
