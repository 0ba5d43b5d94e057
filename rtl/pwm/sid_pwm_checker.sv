module sid_pwm_checker
  import sid_pkg::*;
(
    input logic clk_i,
    input logic clk_axis_i,
    input logic rst_ni,
    input logic en_axis,
    input logic stop,
    input logic reference_busy,
    input logic [GATES_PER_AXIS-1:0] request,
    input logic running,
    input logic [DEAD_W-1:0] dead_high[NUM_LEGS],
    input logic [DEAD_W-1:0] dead_low[NUM_LEGS],
    input logic vref_valid,
    input logic compares_ready,
    input sid_period_t count,
    input sid_period_t period,
    input logic rising,
    input logic turning,
    input logic changeover,
    input logic hyst,
    input logic angle_valid,
    input logic sample_event,
    input sid_period_t ontime_obs[NUM_LEGS],
    input sid_period_t use_compare[NUM_LEGS],
    input sid_period_t target_compare[NUM_LEGS],
    input logic [NUM_LEGS-1:0] on_use,
    input logic [NUM_LEGS-1:0] at_use,
    input logic [NUM_LEGS-1:0] full_use,
    input logic [NUM_LEGS-1:0] on_target,
    input logic [NUM_LEGS-1:0] at_target,
    input logic [NUM_LEGS-1:0] full_target,
    input logic at_zero,
    input logic at_top
);

  localparam int REFERENCE_LATENCY = 10;
  localparam logic [DEAD_W:0] OFF_MAX = '1;

  // cycles each request has been low
  logic [DEAD_W:0] off_count[GATES_PER_AXIS];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int g = 0; g < GATES_PER_AXIS; g++) begin
        off_count[g] <= '0;
      end
    end else begin
      for (int g = 0; g < GATES_PER_AXIS; g++) begin
        if (request[g]) begin
          off_count[g] <= '0;
        end else if (off_count[g] != OFF_MAX) begin
          off_count[g] <= off_count[g] + 1'b1;
        end
      end
    end
  end

  // valids seen by the reference stage with no stop cause since
  logic [REFERENCE_LATENCY-1:0] valid_history;

  always_ff @(posedge clk_axis_i) begin
    if (!rst_ni) begin
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[REFERENCE_LATENCY-2:0] & {(REFERENCE_LATENCY - 1){!stop}},
                        vref_valid && !stop};
    end
  end

  // a cycle of the axis clock that follows one in which the clock was gated
  logic gated_before;

  always_ff @(posedge clk_i) begin
    gated_before <= !en_axis;
  end

  for (genvar k = 0; k < NUM_LEGS; k++) begin : g_leg
    a_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(request[2*k] && request[2*k+1]));

    // every turn-on waits for the dead time in use by its phase
    a_gap_high :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        request[2*k]
    ) |-> off_count[2*k+1] >= {1'b0, dead_high[k]});

    a_gap_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        request[2*k+1]
    ) |-> off_count[2*k] >= {1'b0, dead_low[k]});
  end

  a_idle_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !running |-> request == '0);

  // an axis without a valid angle switches nothing from the next cycle on
  a_angle_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !angle_valid |=> !running);

  // the observer on-times change only after a sample event
  logic sample_event_q;
  sid_period_t ontime_obs_q[NUM_LEGS];

  // a reset clears the counts, so the cycle after one is excused like an event
  always_ff @(posedge clk_axis_i) begin
    sample_event_q <= sample_event || !rst_ni;
    ontime_obs_q   <= ontime_obs;
  end

  for (genvar k = 0; k < NUM_LEGS; k++) begin : g_ontime
    a_ontime_obs_hold :
    assert property (@(posedge clk_axis_i) disable iff (!rst_ni)
        !sample_event_q |-> ontime_obs[k] == ontime_obs_q[k]);
  end

  a_carrier_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count <= period && (rising || count != '0));

  // the carrier tests registered a cycle ahead equal those of the present carrier
  a_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_zero == (rising && count == '0));

  a_at_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_top == (!rising && count == period));

  for (genvar k = 0; k < NUM_LEGS; k++) begin : g_meet
    a_on_use :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        on_use[k] == (rising ? count < use_compare[k] : count <= use_compare[k]));

    a_at_use :
    assert property (@(posedge clk_i) disable iff (!rst_ni) at_use[k] == (count == use_compare[k]));

    a_full_use :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        full_use[k] == (use_compare[k] >= period));

    a_on_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        on_target[k] == (rising ? count < target_compare[k] : count <= target_compare[k]));

    a_at_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        at_target[k] == (count == target_compare[k]));

    a_full_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        full_target[k] == (target_compare[k] >= period));
  end

  a_turning :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turning == (rising && count >= period - 16'd1));

  // a changeover starts only while the gates run, and ends with the law of hysteresis
  a_changeover_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(changeover) |-> running);

  a_changeover_law :
  assert property (@(posedge clk_axis_i) disable iff (!rst_ni) changeover |-> hyst);

  // A result comes REFERENCE_LATENCY cycles of the axis clock after its valid unless a stop cause
  // came between. A ready in a cycle without an axis clock edge is seen by no edge, so the first
  // edge after a gap is excused.
  a_reference_latency :
  assert property (@(posedge clk_axis_i) disable iff (!rst_ni)
      valid_history[REFERENCE_LATENCY-1] && !gated_before |-> compares_ready);

  a_ready_cause :
  assert property (@(posedge clk_axis_i) disable iff (!rst_ni)
      compares_ready |-> valid_history[REFERENCE_LATENCY-1]);

  // nothing is left in flight when the axis clock stops
  a_reference_stop :
  assert property (@(posedge clk_axis_i) disable iff (!rst_ni) stop |=> !reference_busy);

endmodule
