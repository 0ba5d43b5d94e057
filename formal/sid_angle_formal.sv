module sid_angle_formal
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_AXES-1:0] sample_event,
    input logic [NUM_AXES-1:0] job_event,
    input logic parked,
    input logic req_ready
);

  localparam int CYCLES_W = 16;
  localparam int LATENCY_W = 9;

  // unit under proof, datapath inputs tied to zero
  sid_angle_t theta[NUM_AXES];
  sid_omega_t omega[NUM_AXES];
  logic [CYCLES_W-1:0] delay[NUM_AXES];
  logic [CYCLES_W-1:0] advance[NUM_AXES];
  logic [LATENCY_W-1:0] latency[NUM_AXES];
  logic busy;
  logic req_valid;
  logic req_wake;
  logic [AXIS_W-1:0] req_axis;
  sid_pair_e req_pair;
  logic [EVENT_TAG_W-1:0] req_tag;
  sid_angle_t req_angle;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      theta[n] = '0;
      omega[n] = '0;
      delay[n] = '0;
      advance[n] = '0;
      latency[n] = '0;
    end
  end

  sid_angle_request #(
      .CYCLES_W (CYCLES_W),
      .LATENCY_W(LATENCY_W)
  ) u_request (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sample_event_i(sample_event),
      .job_event_i(job_event),
      .parked_i(parked),
      .theta_i(theta),
      .omega_i(omega),
      .delay_i(delay),
      .advance_i(advance),
      .latency_i(latency),
      .busy_o(busy),
      .req_valid_o(req_valid),
      .req_wake_o(req_wake),
      .req_ready_i(req_ready),
      .req_axis_o(req_axis),
      .req_pair_o(req_pair),
      .req_tag_o(req_tag),
      .req_angle_o(req_angle)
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

  logic checking;
  assign checking = initialized && rst_ni && rst_q;

  // history of the previous cycle
  logic parked_q;
  logic busy_q;
  logic park_idle_q;
  logic [NUM_AXES-1:0] job_start;

  assign job_start = parked ? '0 : job_event;

  // park_idle_q is high while parked has stayed high since a cycle with busy low
  always_ff @(posedge clk_i) begin
    parked_q <= parked;
    busy_q <= busy;
    park_idle_q <= !busy || (park_idle_q && parked);
  end

  // reference event tags, counted on every job event, parked or not
  logic [NUM_AXES-1:0][EVENT_TAG_W-1:0] job_count_q;
  logic [NUM_AXES-1:0][EVENT_TAG_W-1:0] start_tag_q;
  logic [NUM_AXES-1:0][EVENT_TAG_W-1:0] tag_count;
  logic [NUM_AXES-1:0][EVENT_TAG_W-1:0] event_tag;
  logic [NUM_AXES-1:0] start_since_load_q;
  logic load;

  assign load = !req_valid || req_ready;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      tag_count[n] = u_request.tag_count_q[n];
      event_tag[n] = u_request.event_tag_q[n];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        job_count_q[n] <= '0;
        start_tag_q[n] <= '0;
      end
      start_since_load_q <= '0;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (job_event[n]) begin
          job_count_q[n] <= job_count_q[n] + 1'b1;
        end
        if (job_start[n]) begin
          start_tag_q[n] <= job_count_q[n];
        end
      end
      start_since_load_q <= load ? job_start : (start_since_load_q | job_start);
    end
  end

  // no request and no wake without busy
  assert property (@(posedge clk_i) !checking || busy || (!req_valid && !req_wake));

  // idle stays idle in park
  assert property (@(posedge clk_i)
      !checking || !(parked && parked_q && !busy_q) || (!busy && !req_valid && !req_wake));
  assert property (@(posedge clk_i)
      !checking || !(parked && park_idle_q) || (!req_valid && !req_wake));
  assert property (@(posedge clk_i)
      !checking || !(parked && park_idle_q) || !busy || (sample_event != '0) || (job_event != '0));

  // a request or wake only after a cycle with work in hand
  assert property (@(posedge clk_i) !checking || !req_valid || busy_q);
  assert property (@(posedge clk_i) !checking || !req_wake || busy_q);

  // busy rises only in a cycle with a job event
  assert property (@(posedge clk_i) !checking || !busy || busy_q || (job_event != '0));

  // A unit that is idle in park holds no work that ends in a request, although a vertex may still
  // be formed. This makes the park property inductive.
  assert property (@(posedge clk_i)
      !checking || !(parked && park_idle_q) ||
      ((u_request.out_need_q == '0) &&
       !(u_request.stage0_valid_q && u_request.stage0_kind_q == 1'b1) &&
       !(u_request.stage1_valid_q && u_request.stage1_kind_q == 1'b1) &&
       !(u_request.stage2_valid_q && u_request.stage2_kind_q == 1'b1) &&
       (u_request.park_pending_q == '0) && (u_request.out_pending_q == '0)));

  // a Park request carries the tag of the last job event of its axis outside park before its load
  for (genvar n = 0; n < NUM_AXES; n++) begin : g_tag
    assert property (@(posedge clk_i)
        !checking || !req_valid || (req_pair != PAIR_PARK) || (req_axis != AXIS_W'(n)) ||
        start_since_load_q[n] || (req_tag == start_tag_q[n]));

    // the unit's tag counters equal the reference
    assert property (@(posedge clk_i) !checking || (tag_count[n] == job_count_q[n]));
    assert property (@(posedge clk_i) !checking || (event_tag[n] == start_tag_q[n]));
  end

endmodule
