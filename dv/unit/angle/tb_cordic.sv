module tb_cordic;
  timeunit 1ns; timeprecision 1ps;
  import sid_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam real ONE = 1073741824.0;
  localparam real LIMIT_LSB = 64.0;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int QUEUE_DEPTH = 8;

  logic clk;
  logic rst_n;
  logic clk_cordic;
  logic force_off;
  logic en_q;

  sid_pm_if pm ();
  sid_angle_if angle ();

  initial begin
    clk = 1'b0;
    forever #1.25 clk = !clk;
  end

  // power manager model, enable forced high in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_q <= 1'b1;
    end else begin
      en_q <= !force_off && (pm.cordic_busy || angle.req_valid);
    end
  end

  assign pm.en_cordic = en_q;

  sid_clock_gate u_gate (
      .clk_i(clk),
      .en_i(en_q),
      .test_en_i(1'b0),
      .clk_o(clk_cordic)
  );

  sid_cordic u_dut (
      .clk_i(clk_cordic),
      .rst_ni(rst_n),
      .pm(pm.cordic),
      .angle(angle.cordic)
  );

  // expected results in request order
  typedef struct {
    logic [AXIS_W-1:0] axis;
    sid_pair_e pair;
    logic [EVENT_TAG_W-1:0] event_tag;
    sid_angle_t angle;
  } request_t;

  request_t expected[$];
  int accepted_cycle[$];
  int latency_min;
  int latency_max;
  int last_result_cycle;
  int errors;
  int results;
  int cycle;
  real max_error;
  bit reset_phase;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // result monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (angle.res_valid) begin
      if (!pm.cordic_busy) begin
        fail("res_valid while cordic_busy is low");
      end
      if (!rst_n || reset_phase) begin
        fail("result during or after a reset that dropped the queue");
      end else if (expected.size() == 0) begin
        fail("result without a request");
      end else begin
        request_t request;
        real turn;
        real sin_error;
        real cos_error;
        int latency;
        request = expected.pop_front();
        latency = cycle - accepted_cycle.pop_front();
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        results++;
        last_result_cycle = cycle;
        if (angle.res_axis != request.axis || angle.res_pair != request.pair ||
            angle.res_tag != request.event_tag) begin
          fail($sformatf(
               "result %0d out of order: axis %0d pair %0d tag %0d, expected axis %0d pair %0d tag %0d",
               results,
               angle.res_axis,
               angle.res_pair,
               angle.res_tag,
               request.axis,
               request.pair,
               request.event_tag
               ));
        end
        turn = real'(request.angle) / 4294967296.0;
        sin_error = real'(angle.res_sin) - $sin(2.0 * PI * turn) * ONE;
        cos_error = real'(angle.res_cos) - $cos(2.0 * PI * turn) * ONE;
        if (sin_error < 0) sin_error = -sin_error;
        if (cos_error < 0) cos_error = -cos_error;
        if (sin_error > max_error) max_error = sin_error;
        if (cos_error > max_error) max_error = cos_error;
        if (sin_error > LIMIT_LSB || cos_error > LIMIT_LSB) begin
          fail($sformatf(
               "angle 0x%08h: sin %0d cos %0d, errors %0.1f and %0.1f LSB",
               request.angle,
               angle.res_sin,
               angle.res_cos,
               sin_error,
               cos_error
               ));
        end
      end
    end
  end

  // acceptance times
  always @(posedge clk) begin
    if (!rst_n) begin
      accepted_cycle.delete();
    end else if (angle.req_valid && angle.req_ready) begin
      accepted_cycle.push_back(cycle);
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED tb_cordic");
      $finish;
    end
  end

  // one request, driven on the falling edge and held until accepted
  task automatic send(input sid_angle_t value, input int gap);
    request_t request;
    request.axis = AXIS_W'($urandom_range(NUM_AXES - 1));
    request.pair = sid_pair_e'($urandom_range(1));
    request.event_tag = EVENT_TAG_W'($urandom);
    request.angle = value;
    @(negedge clk);
    angle.req_valid = 1'b1;
    angle.req_axis  = request.axis;
    angle.req_pair  = request.pair;
    angle.req_tag   = request.event_tag;
    angle.req_angle = request.angle;
    forever begin
      @(posedge clk);
      if (angle.req_ready) break;
    end
    expected.push_back(request);
    @(negedge clk);
    angle.req_valid = 1'b0;
    repeat (gap) @(negedge clk);
  endtask

  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while ((expected.size() != 0 || pm.cordic_busy) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (expected.size() != 0) begin
      fail($sformatf("%0d results missing", expected.size()));
      expected.delete();
    end
  endtask

  initial begin
    int accepted;
    int stalled;
    int first;
    int last;
    errors = 0;
    latency_min = 1000;
    latency_max = 0;
    results = 0;
    cycle = 0;
    max_error = 0.0;
    reset_phase = 1'b0;
    force_off = 1'b0;
    angle.req_valid = 1'b0;
    angle.req_axis = '0;
    angle.req_pair = PAIR_PARK;
    angle.req_tag = '0;
    angle.req_angle = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // idle with the clock gated
    if (pm.cordic_busy || en_q) fail("busy or enabled while idle");

    // quadrant boundaries and special angles
    begin
      sid_angle_t specials[$];
      specials = '{
          32'h0000_0000,
          32'h0000_0001,
          32'hFFFF_FFFF,
          32'h1FFF_FFFF,
          32'h2000_0000,
          32'h2000_0001,
          32'h4000_0000,
          32'h5FFF_FFFF,
          32'h6000_0000,
          32'h8000_0000,
          32'hA000_0000,
          32'hC000_0000,
          32'hDFFF_FFFF,
          32'hE000_0000,
          32'h3FFF_FFFF,
          32'h7FFF_FFFF,
          32'hBFFF_FFFF,
          32'h1555_5555,
          32'h2AAA_AAAB
      };
      foreach (specials[index]) send(specials[index], 0);
    end

    // full circle, back to back
    for (int step = 0; step < 4096; step++) begin
      send(sid_angle_t'(step) << 20, 0);
    end
    for (int step = 0; step < 2000; step++) begin
      send($urandom(), $urandom_range(3) == 0 ? $urandom_range(20) : 0);
    end
    drain(2000);

    // full queue: keep valid high and count accepted requests before the first stall
    accepted = 0;
    stalled  = 0;
    @(negedge clk);
    while (stalled == 0) begin
      request_t request;
      request.axis = AXIS_W'($urandom_range(NUM_AXES - 1));
      request.pair = sid_pair_e'($urandom_range(1));
      request.event_tag = EVENT_TAG_W'($urandom);
      request.angle = $urandom();
      angle.req_valid = 1'b1;
      angle.req_axis = request.axis;
      angle.req_pair = request.pair;
      angle.req_tag = request.event_tag;
      angle.req_angle = request.angle;
      @(posedge clk);
      if (angle.req_ready) begin
        expected.push_back(request);
        accepted++;
      end else if (en_q) begin
        stalled = 1;
        if (u_dut.count_q != 4'(QUEUE_DEPTH)) fail("req_ready low before the queue is full");
      end
      @(negedge clk);
    end
    angle.req_valid = 1'b0;
    $display("full queue: %0d requests accepted before the first stall", accepted);
    if (accepted < QUEUE_DEPTH) fail("queue took fewer than eight requests");
    drain(2000);

    // one request into an idle unit, acceptance to result
    repeat (10) @(negedge clk);
    latency_min = 1000;
    latency_max = 0;
    send($urandom(), 0);
    drain(100);
    $display("one request: res_valid in cycle %0d after the cycle of acceptance", latency_max);
    if (latency_min != 23 || latency_max != 23) fail("latency of one request is not 23 cycles");

    // eight requests into an idle unit, time to the last result
    repeat (10) @(negedge clk);
    send($urandom(), 0);
    first = accepted_cycle[0];
    for (int count = 1; count < QUEUE_DEPTH; count++) send($urandom(), 0);
    drain(400);
    last = last_result_cycle;
    $display("eight requests: last res_valid in cycle %0d after the first acceptance",
             last - first);
    if (last - first > 23 + 7 * 16) fail("eight requests took longer than 23 + 7 x 16 cycles");
    repeat (4) @(negedge clk);
    if (pm.cordic_busy) fail("busy after the last result");

    // enable low: no request is accepted
    force_off = 1'b1;
    repeat (3) @(negedge clk);
    angle.req_valid = 1'b1;
    angle.req_angle = 32'h1234_5678;
    repeat (20) begin
      @(posedge clk);
      if (angle.req_ready) fail("req_ready high while en_cordic is low");
    end
    @(negedge clk);
    force_off = 1'b0;
    angle.req_valid = 1'b0;
    drain(100);

    // reset in mid-traffic: everything queued is dropped
    fork
      for (int count = 0; count < QUEUE_DEPTH; count++) send($urandom(), 0);
    join
    repeat (20) @(negedge clk);
    rst_n = 1'b0;
    reset_phase = 1'b1;
    expected.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    angle.req_valid = 1'b1;
    angle.req_axis = 2'd3;
    angle.req_pair = PAIR_OUT;
    angle.req_angle = 32'h4000_0000;
    @(posedge clk);
    if (angle.req_ready) fail("request accepted in the first cycle after reset");
    @(negedge clk);
    reset_phase = 1'b0;
    angle.req_valid = 1'b0;
    send(32'h4000_0000, 0);
    drain(200);
    repeat (50) @(posedge clk);

    $display("results %0d, largest error %0.2f LSB of Q2.30 (limit %0.0f)", results, max_error,
             LIMIT_LSB);
    if (errors == 0 && results > 6000) begin
      $display("TEST PASSED tb_cordic");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED tb_cordic");
    end
    $finish;
  end

endmodule
