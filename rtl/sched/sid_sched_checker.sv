module sid_sched_checker
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_issue,
    input sid_job_kind_e job_kind,
    input logic [AXIS_W-1:0] job_axis,
    input logic job_init,
    input logic job_hold,
    input logic job_restart,
    input logic job_coef_bank,
    input logic [PREP_CHUNK_W-1:0] job_chunk,
    input logic job_prep_active,
    input sid_trig_t job_sin_park,
    input sid_trig_t job_cos_park,
    input sid_trig_t job_sin_out,
    input sid_trig_t job_cos_out,
    input logic job_observe,
    input logic job_reseed,
    input sid_period_t job_ontime_obs[NUM_LEGS],
    input logic job_busy,
    input logic en_dp,
    input logic dp_request,
    input logic park_stop,
    input logic parked,
    input logic [NUM_AXES-1:0] job_event,
    input logic [NUM_AXES-1:0] axis_enable,
    input logic [NUM_AXES-1:0] issue_control,
    input logic [NUM_AXES-1:0] skip,
    input logic [NUM_AXES-1:0] refill,
    input logic [NUM_AXES-1:0] evt_skipped,
    input logic [15:0] miss_run[NUM_AXES],
    input logic [NUM_AXES-1:0] sensorless,
    input logic [NUM_AXES-1:0] async_enable,
    input sid_period_t ontime_obs[NUM_AXES][NUM_LEGS],
    input logic [NUM_AXES-1:0] apply,
    input logic [NUM_AXES-1:0] commit_pending,
    input logic host_reset,
    input logic [NUM_AXES-1:0] coef_active,
    input logic [NUM_AXES-1:0] coef_valid,
    input sid_time_t deadline[NUM_AXES],
    input logic [NUM_AXES-1:0] sample_valid,
    input logic [CH_PER_AXIS-1:0] settled[NUM_AXES],
    input logic [CH_PER_AXIS-1:0] sample_fault[NUM_AXES],
    input logic [CH_PER_AXIS-1:0] ch_enable[NUM_AXES],
    input logic [NUM_AXES-1:0][CH_PER_AXIS-1:0] ch_ignore,
    input logic res_valid,
    input logic [AXIS_W-1:0] res_axis,
    input sid_pair_e res_pair,
    input logic [EVENT_TAG_W-1:0] res_tag,
    input sid_trig_t res_sin,
    input sid_trig_t res_cos,
    input logic [NUM_AXES-1:0] angle_valid,
    input logic [NUM_AXES-1:0] slot_trig,
    input logic [NUM_AXES-1:0] ready,
    input logic reserve_valid,
    input logic [AXIS_W-1:0] reserve_axis
);

  localparam int MODEL_W = TIME_W + 1;
  localparam int WAIT_W = 4;
  localparam int WAIT_BOUND = 2 * NUM_AXES - 1;
  localparam int PREP_COUNT_W = PREP_CHUNK_W + 1;

  // A slot is refilled or emptied before it lies this far past its deadline; the formal proof
  // assumes it, and simulation checks it.
  localparam int DEADLINE_MAX = 2 * ((1 << PERIOD_W) - 1);
  localparam logic signed [MODEL_W-1:0] SLACK_MIN = MODEL_W'(-(DEADLINE_MAX - 1));

  // slack a of axis i goes before slack b of axis j
  function automatic logic goes_first(input logic signed [MODEL_W-1:0] a, input int i,
                                      input logic signed [MODEL_W-1:0] b, input int j);
    return (a < b) || ((a == b) && (i < j));
  endfunction

  // accepted triggers not yet issued, skipped or replaced
  logic [NUM_AXES-1:0] trigger;
  logic [NUM_AXES-1:0] outstanding;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      trigger[n] = job_event[n] && axis_enable[n] && !parked;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding <= '0;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (!axis_enable[n] || parked) begin
          outstanding[n] <= 1'b0;
        end else if (trigger[n]) begin
          outstanding[n] <= 1'b1;
        end else if (issue_control[n] || skip[n]) begin
          outstanding[n] <= 1'b0;
        end
      end
    end
  end

  // sample check of the latest delivery
  logic [NUM_AXES-1:0] samples_bad;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      samples_bad <= '1;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (sample_valid[n]) begin
          samples_bad[n] <= |((~settled[n] | sample_fault[n]) & ch_enable[n] & ~ch_ignore[n]);
        end
      end
    end
  end

  // deadlines on the checker's own time base, and the slack of each slot
  logic [MODEL_W-1:0] now;
  logic [NUM_AXES-1:0][MODEL_W-1:0] due;
  logic signed [MODEL_W-1:0] slack[NUM_AXES];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
    for (int n = 0; n < NUM_AXES; n++) begin
      if (trigger[n]) begin
        due[n] <= now + MODEL_W'(deadline[n]);
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      slack[n] = $signed(due[n] - now);
    end
  end

  // a ready slot that should have gone before the picked one, for every pair of slots
  logic [NUM_AXES-1:0][NUM_AXES-1:0] passed_over;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      for (int m = 0; m < NUM_AXES; m++) begin
        passed_over[n][m] = (m != n) && ready[m] && goes_first(slack[m], m, slack[n], n);
      end
    end
  end

  // free cycles a ready slot has waited
  logic datapath_free;
  logic [NUM_AXES-1:0] overtaken;
  logic [NUM_AXES-1:0] wait_restart;
  logic [NUM_AXES-1:0][WAIT_W-1:0] wait_count;
  logic apply_q;

  assign datapath_free = en_dp && !job_busy && !park_stop;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      overtaken[n] = 1'b0;
      for (int m = 0; m < NUM_AXES; m++) begin
        if ((m != n) && trigger[m] && goes_first(MODEL_W'(deadline[m]), m, slack[n], n)) begin
          overtaken[n] = 1'b1;
        end
      end
      wait_restart[n] = !ready[n] || issue_control[n] || overtaken[n] || (commit_pending != '0) ||
          (apply != '0) || apply_q;
    end
  end

  always_ff @(posedge clk_i) begin
    apply_q <= |apply;
    for (int n = 0; n < NUM_AXES; n++) begin
      if (!rst_ni || wait_restart[n]) begin
        wait_count[n] <= '0;
      end else if (datapath_free && (wait_count[n] != '1)) begin
        wait_count[n] <= wait_count[n] + 1'b1;
      end
    end
  end

  // a pick in every cycle that allows one
  logic [NUM_AXES-1:0] candidate;
  logic pick_due;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      candidate[n] = ready[n] && (!reserve_valid || (reserve_axis == AXIS_W'(unsigned'(n))));
    end
    pick_due = en_dp && !job_busy && !park_stop && !job_issue && (apply == '0) && !apply_q &&
        (commit_pending == '0) && (candidate != '0);
  end

  // Sine and cosine pairs of each axis's latest event, taken by the tag that the angle unit gives
  // the event. A pair in the event's own cycle belongs to the event before.
  logic [EVENT_TAG_W-1:0] tag_next[NUM_AXES];
  logic [EVENT_TAG_W-1:0] event_tag[NUM_AXES];
  logic [NUM_AXES-1:0] park_seen;
  logic [NUM_AXES-1:0] out_seen;
  sid_trig_t park_value[NUM_AXES][2];
  sid_trig_t out_value[NUM_AXES][2];
  sid_trig_t expected_angles[4];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        tag_next[n]  <= '0;
        event_tag[n] <= '0;
      end
      park_seen <= '0;
      out_seen  <= '0;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (job_event[n]) begin
          tag_next[n]  <= tag_next[n] + 1'b1;
          event_tag[n] <= tag_next[n];
          park_seen[n] <= 1'b0;
          out_seen[n]  <= 1'b0;
        end else if (res_valid && (res_axis == AXIS_W'(unsigned'(n))) &&
                     (res_tag == event_tag[n])) begin
          if (res_pair == PAIR_PARK) begin
            park_seen[n] <= 1'b1;
            park_value[n][0] <= res_sin;
            park_value[n][1] <= res_cos;
          end else begin
            out_seen[n] <= 1'b1;
            out_value[n][0] <= res_sin;
            out_value[n][1] <= res_cos;
          end
        end
      end
    end
    for (int n = 0; n < NUM_AXES; n++) begin
      if (issue_control[n]) begin
        expected_angles <= '{park_value[n][0], park_value[n][1], out_value[n][0], out_value[n][1]};
      end
    end
  end

  // preparation chunks of each axis in order, a whole sequence before each apply
  logic [PREP_COUNT_W-1:0] chunks_seen[NUM_AXES];
  logic [NUM_AXES-1:0] coef_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      coef_valid_q <= '0;
      for (int n = 0; n < NUM_AXES; n++) begin
        chunks_seen[n] <= '0;
      end
    end else begin
      coef_valid_q <= coef_valid;
      for (int n = 0; n < NUM_AXES; n++) begin
        if (apply[n] || host_reset || (coef_valid[n] && !coef_valid_q[n]) ||
            (coef_valid[n] && !commit_pending[n])) begin
          chunks_seen[n] <= '0;
        end else if (job_issue && (job_kind == JOB_PREPARE) &&
                     (job_axis == AXIS_W'(unsigned'(n)))) begin
          chunks_seen[n] <= chunks_seen[n] + 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_due |=> job_issue)
  else $error("no job picked in a cycle with a ready slot and a free datapath");

  // the datapath request comes with a slot's last input, so the clock runs when the slot is ready
  logic [NUM_AXES-1:0] ready_q;
  logic dp_request_q;
  logic park_stop_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q <= '1;
      dp_request_q <= 1'b0;
      park_stop_q <= 1'b0;
    end else begin
      ready_q <= ready;
      dp_request_q <= dp_request;
      park_stop_q <= park_stop;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((ready & ~ready_q) != '0) && !park_stop_q |-> dp_request_q)
  else $error("slot ready without the datapath request in the cycle of its last input");

  // issue handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_issue |-> $past(
      en_dp && !job_busy && !park_stop
  ))
  else $error("job issued while the datapath was busy, gated or stopped");

  assert property (@(posedge clk_i) disable iff (!rst_ni) job_issue |=> !job_issue)
  else $error("jobs issued in consecutive cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni) job_issue |-> !$isunknown(job_kind))
  else $error("job kind unknown at issue");

  // run of missed events after a gate skip of an enabled axis
  logic [NUM_AXES-1:0] gate_skip_q;
  logic [15:0] miss_run_q[NUM_AXES];

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      gate_skip_q[n] <= skip[n] && !angle_valid[n] && axis_enable[n] && !parked;
      miss_run_q[n]  <= miss_run[n];
    end
  end

  // observer fields: the on-times are those taken with the latest samples of the axis
  sid_period_t ontime_taken[NUM_AXES][NUM_LEGS];
  sid_period_t ontime_expected[NUM_LEGS];

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      if (sample_valid[n]) begin
        ontime_taken[n] <= ontime_obs[n];
      end
      if (issue_control[n]) begin
        ontime_expected <= ontime_taken[n];
      end
    end
  end

  // Deliveries since the last observing job, saturating at two. A job picked in cycle c uses the
  // deliveries up to c - 1, so those of its pick and issue cycles count toward the next one. A
  // restart job that does not observe counts as a lost sample.
  localparam int DELIVERY_W = 2;
  localparam logic [DELIVERY_W-1:0] DELIVERY_LOST = 2'd2;

  logic [NUM_AXES-1:0] observe_issue;
  logic [NUM_AXES-1:0] restart_unobserved;
  logic [NUM_AXES-1:0] sensorless_pick;
  logic [NUM_AXES-1:0] sample_valid_q;
  logic [NUM_AXES-1:0] slot_async;
  logic [NUM_AXES-1:0] slot_async_pick;
  logic [DELIVERY_W-1:0] deliveries[NUM_AXES];
  logic [DELIVERY_W-1:0] deliveries_pick[NUM_AXES];
  logic [NUM_AXES-1:0] missed;
  logic [NUM_AXES-1:0] missed_pick;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      observe_issue[n] = job_issue && (job_kind == JOB_CONTROL) && job_observe &&
          (job_axis == AXIS_W'(unsigned'(n)));
      restart_unobserved[n] = job_issue && (job_kind == JOB_CONTROL) && job_restart &&
          !job_observe && sensorless_pick[n] && (job_axis == AXIS_W'(unsigned'(n)));
    end
  end

  always_ff @(posedge clk_i) begin
    sensorless_pick <= sensorless;
    sample_valid_q <= sample_valid;
    slot_async_pick <= slot_async;
    missed_pick <= missed;
    for (int n = 0; n < NUM_AXES; n++) begin
      deliveries_pick[n] <= deliveries[n];
    end
    if (!rst_ni) begin
      slot_async <= '0;
      missed <= '0;
      for (int n = 0; n < NUM_AXES; n++) begin
        deliveries[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (issue_control[n]) begin
          missed[n] <= 1'b0;
        end else if (skip[n] || refill[n]) begin
          missed[n] <= 1'b1;
        end
        if (trigger[n]) begin
          slot_async[n] <= async_enable[n];
        end
        if (observe_issue[n]) begin
          deliveries[n] <= DELIVERY_W'(sample_valid_q[n]) + DELIVERY_W'(sample_valid[n]);
        end else if (restart_unobserved[n]) begin
          deliveries[n] <= DELIVERY_LOST;
        end else if (sample_valid[n] && (deliveries[n] != DELIVERY_LOST)) begin
          deliveries[n] <= deliveries[n] + 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_issue && (job_kind == JOB_PREPARE) |-> !job_observe && !job_reseed)
  else $error("preparation chunk carries observe or reseed");

  // a sensorless job on samples already observed, and a re-seed for lost samples alone
  cover_slu_job_stale :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      job_issue && (job_kind == JOB_CONTROL) && !job_observe && sensorless_pick[job_axis]);

  cover_slu_job_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      job_issue && (job_kind == JOB_CONTROL) && job_observe && slot_async_pick[job_axis] &&
      (deliveries_pick[job_axis] == DELIVERY_LOST) && !missed_pick[job_axis]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_issue && (job_kind == JOB_CONTROL) && job_observe |->
      (job_ontime_obs[0] == ontime_expected[0]) && (job_ontime_obs[1] == ontime_expected[1]) &&
      (job_ontime_obs[2] == ontime_expected[2]))
  else $error("observer on-times are not those taken with the samples");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_issue && (job_kind == JOB_CONTROL) && job_hold |-> !job_init)
  else $error("job with hold carries init");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_issue && (job_kind == JOB_CONTROL) && job_restart |-> job_init)
  else $error("job with restart lacks init");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (|apply) |=> !job_issue ##1 !job_issue)
  else $error("job issued within two cycles of apply");

  // coefficient banks
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_issue && (job_kind == JOB_CONTROL) |-> job_coef_bank == coef_active[job_axis])
  else $error("control job does not read the active bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_issue && (job_kind == JOB_PREPARE) |-> job_coef_bank != coef_active[job_axis])
  else $error("preparation chunk writes the active bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_issue && (job_kind == JOB_PREPARE) |->
      (job_prep_active == !coef_valid[job_axis]) && !job_init && !job_hold && !job_restart)
  else $error("preparation chunk with wrong parameter set or flags");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_issue && (job_kind == JOB_PREPARE) |->
      PREP_COUNT_W'(job_chunk) == chunks_seen[job_axis] &&
      chunks_seen[job_axis] < PREP_COUNT_W'(PREP_CHUNKS))
  else $error("preparation chunk out of order");

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_control[n] |-> outstanding[n])
    else $error("axis %0d issued without an outstanding trigger", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni) skip[n] |-> outstanding[n])
    else $error("axis %0d skipped without an outstanding trigger", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue_control[n] && skip[n]))
    else $error("axis %0d issued and skipped at once", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        trigger[n] && outstanding[n] && !issue_control[n] && !skip[n] |-> refill[n])
    else $error("axis %0d trigger replaced an outstanding one without an overrun", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        refill[n] |-> trigger[n] && outstanding[n])
    else $error("axis %0d overrun without a replaced trigger", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding[n] == slot_trig[n])
    else $error("axis %0d slot state differs from its outstanding trigger", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_control[n] |-> !samples_bad[n])
    else $error("axis %0d issued with unsettled or faulted samples", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_control[n] |-> coef_valid[n])
    else $error("axis %0d issued without valid coefficients", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_control[n] |-> angle_valid[n])
    else $error("axis %0d issued without a valid angle", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni) !angle_valid[n] |-> !ready[n])
    else $error("axis %0d slot ready without a valid angle", n);

    // a gate skip neither pulses evt_skipped nor moves the run of missed events
    assert property (@(posedge clk_i) disable iff (!rst_ni) skip[n] |=> evt_skipped[n] == $past(
        angle_valid[n]
    ))
    else $error("axis %0d evt_skipped differs from the kind of its skip", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        gate_skip_q[n] |-> miss_run[n] == miss_run_q[n])
    else $error("axis %0d gate skip moved the run of missed events", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_control[n] && !reserve_valid |-> passed_over[n] == '0)
    else $error("axis %0d issued ahead of a smaller slack", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_trig[n] && !trigger[n] && axis_enable[n] && !parked |-> slack[n] > SLACK_MIN)
    else $error("axis %0d slot triggered past the range of the slack order", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_count[n] <= WAIT_W'(WAIT_BOUND))
    else $error("axis %0d ready slot waited more than %0d free cycles", n, WAIT_BOUND);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_control[n] |-> park_seen[n] && out_seen[n])
    else $error("axis %0d issued without both pairs of its own event", n);

    // one observing job per delivery, and every sensorless job with fresh samples observes
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        observe_issue[n] |-> sensorless_pick[n] && (deliveries_pick[n] != '0))
    else $error("axis %0d observes without fresh samples", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_issue && (job_kind == JOB_CONTROL) && (job_axis == AXIS_W'(unsigned'(n))) |->
        job_observe == (sensorless_pick[n] && (deliveries_pick[n] != '0)))
    else $error("axis %0d observe differs from its sensorless bit and fresh samples", n);

    // a slot that waits for its own samples always has fresh ones
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_issue && (job_kind == JOB_CONTROL) && (job_axis == AXIS_W'(unsigned'(n))) &&
        !slot_async_pick[n] |-> job_observe == sensorless_pick[n])
    else $error("axis %0d observe differs from its sensorless bit in synchronous mode", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        observe_issue[n] && slot_async_pick[n] && (deliveries_pick[n] == DELIVERY_LOST) |->
        job_reseed)
    else $error("axis %0d observes after a lost sample without reseed", n);

    // reseed of a slot that waits for its own samples follows skips and refills alone
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_issue && (job_kind == JOB_CONTROL) && (job_axis == AXIS_W'(unsigned'(n))) &&
        !slot_async_pick[n] |-> job_reseed == missed_pick[n])
    else $error("axis %0d reseed differs from its skipped and refilled events", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        apply[n] |-> chunks_seen[n] == PREP_COUNT_W'(PREP_CHUNKS) && coef_valid[n])
    else $error("axis %0d applied without a whole preparation", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        coef_valid[n] && !coef_valid_q[n] |-> chunks_seen[n] == PREP_COUNT_W'(PREP_CHUNKS))
    else $error("axis %0d coefficients valid without a whole preparation", n);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) job_issue && (job_kind == JOB_CONTROL) |->
      (job_sin_park == expected_angles[0]) && (job_cos_park == expected_angles[1]) &&
      (job_sin_out == expected_angles[2]) && (job_cos_out == expected_angles[3]))
  else $error("job angles are not the pairs of its event");

endmodule
