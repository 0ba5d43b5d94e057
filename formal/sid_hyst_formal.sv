module sid_hyst_formal
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic comp_valid,
    input sid_comp_t comp_value[NUM_LEGS],
    input logic vref_valid,
    input sid_law_e vref_law,
    input sid_hyst_ref_t ref_alpha,
    input sid_hyst_ref_t ref_beta,
    input sid_law_e law,
    input logic [15:0] band_alpha,
    input logic [15:0] band_beta,
    input logic [15:0] dwell,
    input logic [15:0] rate_period,
    input logic [7:0] burst,
    input logic sample_event,
    input logic hyst_active,
    input logic override
);

  localparam int AXIS = 0;
  localparam int VALUE_LIMIT = 64;
  localparam logic [15:0] SINCE_MAX = '1;

  // unit under proof
  sid_cfg_if cfg ();
  sid_comp_if comp ();
  sid_vref_if vref ();
  sid_event_if events ();
  sid_switch_if sw ();
  sid_trip_if trip ();

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.prm[n] = '0;
      comp.valid[n] = 1'b0;
      vref.valid[n] = 1'b0;
      vref.law[n] = LAW_PI;
      vref.i_alpha_ref[n] = '0;
      vref.i_beta_ref[n] = '0;
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        comp.value[n][c] = '0;
      end
    end
    cfg.prm[AXIS][PRM_MODE] = 32'(law);
    cfg.prm[AXIS][PRM_HYST_BAND] = {band_beta, band_alpha};
    cfg.prm[AXIS][PRM_HYST_DWELL] = 32'(dwell);
    cfg.prm[AXIS][PRM_HYST_RATE] = {8'd0, burst, rate_period};
    comp.valid[AXIS] = comp_valid;
    for (int k = 0; k < NUM_LEGS; k++) begin
      comp.value[AXIS][k] = comp_value[k];
    end
    vref.valid[AXIS] = vref_valid;
    vref.law[AXIS] = vref_law;
    vref.i_alpha_ref[AXIS] = ref_alpha;
    vref.i_beta_ref[AXIS] = ref_beta;
    events.sample_event = NUM_AXES'(sample_event);
    sw.hyst_active = NUM_AXES'(hyst_active);
    trip.override = NUM_AXES'(override);
    trip.tripped = '0;
    trip.released = '0;
  end

  sid_hyst #(
      .AXIS(AXIS)
  ) u_hyst (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg(cfg),
      .comp(comp),
      .vref(vref),
      .events(events),
      .sw(sw),
      .trip(trip)
  );

  // reset in the first cycle, free afterwards
  logic initialized = 1'b0;
  logic rst_q;

  always_ff @(posedge clk_i) begin
    initialized <= 1'b1;
    rst_q <= rst_ni;
  end

  always_comb begin
    if (!initialized) begin
      assume (!rst_ni);
    end
  end

  // Comparator values are kept small, which leaves every level, selection and table row reachable
  // while the Clarke products stay cheap for the solver.
  for (genvar k = 0; k < NUM_LEGS; k++) begin : g_value
    always_comb begin
      assume (comp_value[k] < VALUE_LIMIT && comp_value[k] > -VALUE_LIMIT);
    end
  end

  logic checking;
  assign checking = initialized && rst_ni && rst_q;

  // the specification's view of the path
  logic [NUM_LEGS-1:0] state;
  logic armed;
  logic law_hyst;
  logic disarm;
  logic [7:0] capacity;
  logic [7:0] status_tokens;
  logic status_limited;

  assign state = sw.state[AXIS];
  assign armed = sw.valid[AXIS];
  assign law_hyst = law == LAW_HYST_VAR || law == LAW_HYST_LIM;
  assign disarm = override || (!law_hyst && !hyst_active);
  assign capacity = (burst == '0) ? 8'd1 : burst;
  assign status_tokens = cfg.hyst_status[AXIS][0][23:16];
  assign status_limited = cfg.hyst_status[AXIS][0][4];

  // previous cycle
  logic [NUM_LEGS-1:0] state_q;
  logic idle_q;
  logic [15:0] dwell_q;
  logic [15:0] rate_period_q;
  logic [7:0] capacity_q;
  logic hold_form_q;

  // a change of Q at the end of the previous cycle
  logic changed;
  assign changed = armed && state != state_q;

  // form in use: the active law while it is a hysteresis law, held otherwise
  logic limited;
  logic limited_q;
  assign limited = law_hyst ? law == LAW_HYST_LIM : limited_q;

  // cycles since the previous change, as the dwell rule counts them
  logic [15:0] since;
  logic [15:0] since_q;

  always_comb begin
    if (!rst_q || idle_q) begin
      since = SINCE_MAX;
    end else if (changed) begin
      since = 16'd1;
    end else if (since_q == SINCE_MAX) begin
      since = SINCE_MAX;
    end else begin
      since = since_q + 16'd1;
    end
  end

  // token bucket and refill counter K of the specification
  logic [15:0] refill;
  logic [15:0] refill_q;
  logic added_q;
  logic [7:0] bucket;
  logic [7:0] bucket_q;
  logic [7:0] tokens;
  logic [8:0] bucket_sum;

  always_comb begin
    bucket_sum = {1'b0, bucket_q} + 9'(added_q) - 9'(changed && rate_period_q != '0);
    if (!rst_q || idle_q || rate_period_q == '0) begin
      bucket = capacity_q;
    end else if (bucket_sum >= 9'(capacity_q)) begin
      bucket = capacity_q;
    end else begin
      bucket = bucket_sum[7:0];
    end
    if (!rst_q || idle_q || rate_period_q == '0) begin
      refill = '0;
    end else if (added_q) begin
      refill = '0;
    end else begin
      refill = refill_q + 16'd1;
    end
  end

  // a lower capacity cuts the bucket in the cycle it applies
  assign tokens = (bucket > capacity) ? capacity : bucket;

  always_ff @(posedge clk_i) begin
    state_q <= state;
    idle_q <= !armed || disarm;
    dwell_q <= dwell;
    rate_period_q <= rate_period;
    capacity_q <= capacity;
    hold_form_q <= armed && !disarm && limited && !sample_event;
    limited_q <= rst_ni ? limited : 1'b0;
    since_q <= since;
    refill_q <= refill;
    added_q <= rate_period != '0 && {1'b0, refill} + 17'd1 >= {1'b0, rate_period};
    bucket_q <= tokens;
  end

  logic tokens_start_q;
  always_ff @(posedge clk_i) begin
    tokens_start_q <= tokens != '0;
  end

  // properties
  always_comb begin
    if (checking) begin
      // dwell never broken
      assert (!changed || since_q >= dwell_q);
      // no change without a token while the rate limit is on
      assert (!changed || rate_period_q == '0 || tokens_start_q);
      // the bucket never holds more than its capacity, and follows the token bucket
      assert (status_tokens <= capacity);
      assert (status_tokens == ((armed && rate_period != '0) ? tokens : capacity));
      // the limited form changes Q only at sample events
      assert (!hold_form_q || state == state_q);
      assert (status_limited == limited);
      // not armed means Q = 000
      assert (armed || state == '0);
      // helpers tying the model to the unit
      assert (since == u_hyst.u_limit.since_q);
      assert (refill == u_hyst.u_limit.refill_q);
      assert (bucket == u_hyst.u_limit.tokens_q);
    end
  end

endmodule
