  // events around the rising edge of parked
  localparam int PARK_FIRST = -10;
  localparam int PARK_LAST = 6;
  localparam int PARK_KINDS = 3;
  localparam int PARK_POINTS = (PARK_LAST - PARK_FIRST + 1) * PARK_KINDS;
  localparam int PARK_CYCLES = 16;

  typedef enum int {
    PARK_SAMPLE = 0,
    PARK_JOB = 1,
    PARK_BOTH = 2
  } park_kind_e;

  int park_points;
  int park_tags_checked;
  int reference_park[NUM_AXES];
  int reference_out[NUM_AXES];

  function automatic bit requests_waiting();
    for (int n = 0; n < NUM_AXES; n++) begin
      if (park_waiting[n] || out_waiting[n]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_quiet(input string name);
    int waited;
    waited = 0;
    @(negedge clk);
    #0.3;
    while ((angle.busy !== 1'b0 || requests_waiting()) && waited < 200) begin
      @(negedge clk);
      #0.3;
      waited++;
    end
    if (waited >= 200) fail({name, ": work never finished"});
    wait_cycles(2);
  endtask

  task automatic pulse_events(input logic [NUM_AXES-1:0] sample, input logic [NUM_AXES-1:0] job);
    @(negedge clk);
    events.sample_event = sample;
    events.job_event = job;
    @(negedge clk);
    events.sample_event = '0;
    events.job_event = '0;
  endtask

  // One event of the given kind at cycle offset from the first parked cycle, a park of
  // PARK_CYCLES cycles, and a job event in the first cycle after it.
  task automatic park_point(input int n, input park_kind_e kind, input int offset, input bit stall);
    string name;
    int checked_before;
    int expected_requests;
    bit job_in_park;
    bit job_only;
    name = $sformatf("park axis %0d kind %0d offset %0d%s", n, kind, offset,
                     stall ? " stalled" : "");
    wait_quiet(name);
    checked_before = requests_checked;
    job_in_park = (offset >= 0) && (kind != PARK_SAMPLE);
    expected_requests = ((offset < 0) && (kind != PARK_SAMPLE)) ? 4 : 2;

    for (int step = (offset < 0 ? offset : 0) - 1; step < PARK_CYCLES; step++) begin
      @(negedge clk);
      pm.parked = step >= 0;
      events.sample_event = ((step == offset) && (kind != PARK_JOB)) ? 4'(1 << n) : '0;
      events.job_event = ((step == offset) && (kind != PARK_SAMPLE)) ? 4'(1 << n) : '0;
      if (stall) ready = !((step >= offset) && (step < offset + 10));
      #0.3;
      // with no work before the park, an event in park starts none
      if ((offset >= 0) && (step >= 0)) begin
        if (angle.req_valid || angle.req_wake) fail({name, ": request or wake in park"});
        if (angle.busy !== 1'b0)
          fail($sformatf("%s: busy %b in park step %0d", name, angle.busy, step));
      end
    end
    ready = 1'b1;
    if ((offset < 0) && (kind == PARK_BOTH) && !stall &&
        (park_latency_last[n] != reference_park[n] || out_latency_last[n] != reference_out[n]))
      fail($sformatf("%s: requests %0d and %0d cycles after the event, expected %0d and %0d",
                     name, park_latency_last[n], out_latency_last[n], reference_park[n],
                     reference_out[n]));

    // After the park a job event alone takes the vertex from before it, so a sample event in park
    // must have left VERTEX alone.
    job_only = (kind == PARK_SAMPLE) && (offset >= 0);
    @(negedge clk);
    pm.parked = 1'b0;
    events.sample_event = job_only ? '0 : 4'(1 << n);
    events.job_event = 4'(1 << n);
    @(negedge clk);
    events.sample_event = '0;
    events.job_event = '0;
    wait_quiet(name);

    if (requests_checked - checked_before != expected_requests)
      fail($sformatf("%s: %0d requests, expected %0d", name, requests_checked - checked_before,
                     expected_requests));
    if (!job_only && (park_latency_last[n] != reference_park[n] ||
                         out_latency_last[n] != reference_out[n]))
      fail($sformatf("%s: after the park %0d and %0d cycles, expected %0d and %0d", name,
                     park_latency_last[n], out_latency_last[n], reference_park[n],
                     reference_out[n]));
    if (job_in_park) park_tags_checked++;
    park_points++;
  endtask

  task automatic test_park_events();
    $display("park: events around the rising edge of parked");
    park_points = 0;
    park_tags_checked = 0;
    for (int n = 0; n < NUM_AXES; n++) begin
      configure(n, 4096 + 1000 * n, n + 1, 0, 0, 2, 100000);
      cfg.cfg[n][ENC_OFFSET]  = $urandom();
      cfg.cfg[n][ENC_ADVANCE] = 500 + 250 * n;
      cfg.cfg[n][PWM_DELAY]   = 384 + 16 * n;
      set_speed(n, (n % 2 == 0) ? 1 : -1, 3 + 5 * n);
    end
    for (int n = 0; n < NUM_AXES; n++) wait_ready(n);
    wait_cycles(3000);
    for (int n = 0; n < NUM_AXES; n++) begin
      align(n);
      check_theta[n] = 1'b1;
    end

    // latencies outside park
    ready = 1'b1;
    for (int n = 0; n < NUM_AXES; n++) begin
      pulse_events(4'(1 << n), 4'(1 << n));
      wait_quiet("reference");
      reference_park[n] = park_latency_last[n];
      reference_out[n]  = out_latency_last[n];
    end
    $display("  job_event to PAIR_PARK %0d cycles, to PAIR_OUT %0d cycles", reference_park[0],
             reference_out[0]);

    for (int kind = 0; kind < PARK_KINDS; kind++) begin
      for (int offset = PARK_FIRST; offset <= PARK_LAST; offset++) begin
        park_point((kind + offset - PARK_FIRST) % NUM_AXES, park_kind_e'(kind), offset,
                   (offset % 3) == 0);
      end
    end

    // a request held into park keeps busy until it is accepted
    @(negedge clk);
    ready = 1'b0;
    pulse_events('1, '1);
    wait_cycles(3);
    pm.parked = 1'b1;
    wait_cycles(30);
    if (angle.busy !== 1'b1 || !angle.req_valid) fail("held request: busy or request low in park");
    pulse_events('1, '1);
    ready = 1'b1;
    wait_quiet("held request");
    pulse_events('1, '1);
    wait_cycles(30);
    if (angle.busy !== 1'b0 || angle.req_valid) fail("held request: work after the park events");
    pm.parked = 1'b0;
    pulse_events('1, '1);
    wait_quiet("held request after the park");
    $display("  %0d points, %0d with a job event in park", park_points, park_tags_checked);
    if (park_tags_checked != 2 * (PARK_LAST + 1)) fail("park: job events in park not all swept");
  endtask
