module sid_pm_formal
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,
    input logic park_request,
    input logic [NUM_AXES-1:0] axis_enable,
    input logic dp_request,
    input logic dp_busy,
    input logic cordic_busy,
    input logic cap_busy,
    input logic req_valid,
    input logic req_wake,
    input logic angle_busy,
    input logic res_work,
    input logic [NUM_AXES-1:0] lend,
    input logic [NUM_AXES*CH_PER_AXIS-1:0] ch_enable,
    input logic [NUM_RES-1:0] res_on,
    input logic res_busy,
    input logic [NUM_AXES-1:0] sensorless
);

  // unit under proof
  sid_cfg_if cfg ();
  sid_pm_if pm ();
  sid_angle_if angle ();
  logic clk_dp;
  logic clk_cordic;
  logic [NUM_AXES-1:0] clk_axis;
  logic [NUM_AXES-1:0] clk_filter;
  logic clk_res;
  logic clk_cap;
  logic [NUM_AXES-1:0] lend_active;

  always_comb begin
    cfg.park_request = park_request;
    cfg.axis_enable = axis_enable;
    pm.dp_request = dp_request;
    pm.dp_busy = dp_busy;
    pm.cordic_busy = cordic_busy;
    pm.cap_busy = cap_busy;
    angle.req_valid = req_valid;
    angle.req_wake = req_wake;
    angle.busy = angle_busy;
    pm.res_work = res_work;
    cfg.lend = lend;
    cfg.res_on = res_on;
    pm.res_busy = res_busy;
    cfg.sensorless = sensorless;
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.ch_enable[n] = ch_enable[n*CH_PER_AXIS+:CH_PER_AXIS];
      lend_active[n]   = lend[n] && (|ch_enable[n*CH_PER_AXIS+:CH_PER_AXIS]);
    end
  end

  sid_pm u_pm (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .presetn_i(presetn_i),
      .cfg(cfg),
      .pm(pm),
      .angle(angle),
      .clk_dp_o(clk_dp),
      .clk_cordic_o(clk_cordic),
      .clk_axis_o(clk_axis),
      .clk_filter_o(clk_filter),
      .clk_res_o(clk_res),
      .clk_cap_o(clk_cap)
  );

  // history of the requests and resets
  logic initialized = 1'b0;
  logic core_run_q;
  logic dp_want_q;
  logic cordic_want_q;
  logic cap_want_q;
  logic res_want_q;
  logic observer_want_q;
  logic [NUM_AXES-1:0] lend_q;
  logic parked_state;
  logic parked_state_q;
  logic work_q;
  logic cordic_queue_q;

  // state field of GLB_STATUS
  assign parked_state = cfg.glb_status[3:2] == 2'd2;

  always_ff @(posedge clk_i) begin
    initialized <= 1'b1;
    parked_state_q <= parked_state;
    work_q <= angle_busy || res_work;
    cordic_queue_q <= req_valid || cordic_busy;
    core_run_q <= rst_ni && presetn_i;
    dp_want_q <= dp_request || dp_busy;
    cordic_want_q <= req_valid || req_wake || cordic_busy;
    cap_want_q <= cap_busy && !pm.parked;
    res_want_q <= (res_on != '0) || res_busy;
    observer_want_q <= ((sensorless & axis_enable) != '0) && !pm.parked;
    lend_q <= lend_active;
  end

  always_comb begin
    if (!initialized) begin
      assume (!rst_ni);
    end
  end

  // The angle unit raises a request or a wake only with work in hand, and none in park. The CORDIC
  // is busy only after a request or while it was busy.
  assume property (@(posedge clk_i) !(req_valid || req_wake) || angle_busy);
  assume property (@(posedge clk_i) !pm.parked || !(req_valid || req_wake));
  assume property (@(posedge clk_i) !initialized || !cordic_busy || cordic_queue_q);

  // every enable high while either reset is asserted
  assert property (@(posedge clk_i) (rst_ni && presetn_i) || pm.en_dp);
  assert property (@(posedge clk_i) (rst_ni && presetn_i) || pm.en_cordic);
  assert property (@(posedge clk_i) (rst_ni && presetn_i) || (&pm.en_axis));
  assert property (@(posedge clk_i) (rst_ni && presetn_i) || pm.en_cap);
  assert property (@(posedge clk_i) (rst_ni && presetn_i) || (&pm.en_filter));
  assert property (@(posedge clk_i) (rst_ni && presetn_i) || pm.en_res);

  // a modulator domain never runs without its filter domain
  assert property (@(posedge clk_i) !initialized || ((pm.en_axis & ~pm.en_filter) == '0));

  // datapath, cordic and capture enables follow their requests one cycle later
  assert property (@(posedge clk_i) !initialized || !core_run_q || !dp_want_q || pm.en_dp);
  assert property (@(posedge clk_i) !initialized || !core_run_q || !cordic_want_q || pm.en_cordic);
  assert property (@(posedge clk_i) !initialized || !cap_want_q || pm.en_cap);

  // operand isolation is the inverse of the datapath enable outside reset
  assert property (@(posedge clk_i)
      !initialized || !core_run_q || !(rst_ni && presetn_i) || (pm.isolate_dp == !pm.en_dp));

  // lent channels and resolvers stay clocked in every park state
  assert property (@(posedge clk_i) !initialized || !res_want_q || pm.en_res);

  // the resolver domain runs for an enabled sensorless axis outside park, and only then when no
  // resolver is on and the unit is idle
  assert property (@(posedge clk_i) !initialized || !observer_want_q || pm.en_res);
  assert property (@(posedge clk_i)
      !initialized || !core_run_q || !(rst_ni && presetn_i) || res_want_q || observer_want_q ||
      !pm.en_res);
  assert property (@(posedge clk_i) !initialized || ((lend_q & ~pm.en_filter) == '0));

  // park entry follows a cycle without angle or observer work, and the cordic stays stopped
  assert property (@(posedge clk_i) !initialized || !parked_state || parked_state_q || !work_q);
  assert property (@(posedge clk_i) !initialized || !parked_state || !cordic_busy);
  assert property (@(posedge clk_i)
      !initialized || !core_run_q || !(rst_ni && presetn_i) || !parked_state || !pm.en_cordic);

endmodule
