// The progress run takes the properties that the safety run proves as given.
`ifdef FORMAL_PROGRESS
`define SID_PROVEN(expr) assume property (@(posedge clk_i) expr)
`else
`define SID_PROVEN(expr) assert property (@(posedge clk_i) expr)
`endif

module sid_sched_formal
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_AXES-1:0] axis_enable,
    input logic [CH_PER_AXIS-1:0] ch_enable[NUM_AXES],
    input logic [NUM_AXES-1:0] commit_pending,
    input sid_word_t sched_ctrl[NUM_AXES],
    input sid_word_t prm_mode[NUM_AXES],
    input logic en_dp,
    input logic park_stop,
    input logic parked,
    input logic [NUM_AXES-1:0] job_event,
    input logic [NUM_AXES-1:0] job_apply,
    input sid_time_t deadline[NUM_AXES],
    input logic [NUM_AXES-1:0] sample_valid,
    input logic [CH_PER_AXIS-1:0] settled[NUM_AXES],
    input logic [CH_PER_AXIS-1:0] fault[NUM_AXES],
    input logic res_valid,
    input logic [AXIS_W-1:0] res_axis,
    input sid_pair_e res_pair,
    input logic [EVENT_TAG_W-1:0] res_tag,
    input logic [NUM_AXES-1:0] angle_valid,
    input logic [NUM_AXES-1:0] sensorless,
    input logic [NUM_AXES-1:0] compares_ready,
    input logic [NUM_AXES-1:0] vref_valid,
    input logic job_busy,
    input logic job_done,
    input logic [NUM_AXES-1:0] tripped,
    input logic [NUM_AXES-1:0] override,
    input logic [NUM_AXES-1:0] released
);

  localparam int MODEL_W = TIME_W + 1;
  localparam int WAIT_W = 4;
  localparam int WAIT_BOUND = 2 * NUM_AXES - 1;

  // unit under proof
  sid_cfg_if cfg ();
  sid_pm_if pm ();
  sid_event_if events ();
  sid_sample_if sample ();
  sid_angle_if angle ();
  sid_switch_if sw ();
  sid_job_if job ();
  sid_vref_if vref ();
  sid_trip_if trip ();
  sid_fault_if faults ();

  always_comb begin
    cfg.axis_enable = axis_enable;
    cfg.commit_pending = commit_pending;
    cfg.host_reset = 1'b0;
    cfg.sensorless = sensorless;
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.ch_enable[n] = ch_enable[n];
      cfg.ref_dq[n] = '0;
      cfg.cfg[n] = '0;
      cfg.cfg[n][CFG_SCHED_FIRST] = sched_ctrl[n];
      cfg.prm[n] = '0;
      cfg.prm[n][PRM_MODE] = prm_mode[n];
      events.deadline[n] = deadline[n];
      sample.settled[n] = settled[n];
      sample.fault[n] = fault[n];
      angle.omega[n] = '0;
      angle.omega_obs[n] = '0;
      for (int k = 0; k < NUM_LEGS; k++) begin
        sw.ontime_obs[n][k] = '0;
      end
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        sample.data[n][c] = '0;
      end
    end
    pm.en_dp = en_dp;
    pm.park_stop = park_stop;
    pm.parked = parked;
    events.job_event = job_event;
    events.job_apply = job_apply;
    events.sample_event = '0;
    events.compares_ready = compares_ready;
    vref.valid = vref_valid;
    sample.valid = sample_valid;
    angle.res_valid = res_valid;
    angle.res_axis = res_axis;
    angle.res_pair = res_pair;
    angle.res_tag = res_tag;
    angle.res_sin = '0;
    angle.res_cos = '0;
    angle.valid = angle_valid;
    job.busy = job_busy;
    job.done = job_done;
    trip.tripped = tripped;
    trip.override = override;
    trip.released = released;
  end

  sid_sched u_sched (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg(cfg),
      .pm(pm),
      .events(events),
      .sample(sample),
      .angle(angle),
      .sw(sw),
      .job(job),
      .vref(vref),
      .trip(trip),
      .fault(faults)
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

  // A deadline lies after its event and at most one carrier period of the largest PERIOD away.
  localparam int DEADLINE_MAX = 2 * ((1 << PERIOD_W) - 1);

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      assume (deadline[n] != '0);
      assume (deadline[n] <= TIME_W'(DEADLINE_MAX));
    end
  end

  // inputs of the previous cycle
  logic [NUM_AXES-1:0] trigger;
  logic [NUM_AXES-1:0] emptied;
  logic [NUM_AXES-1:0] trigger_q;
  logic [NUM_AXES-1:0] emptied_q;
  logic busy_q;
  logic en_dp_q;
  logic park_stop_q;
  logic issue_q;
  logic [NUM_AXES-1:0] slot_trig_q;
  logic [NUM_AXES-1:0] ready_q;
  logic reserve_q;
  logic dp_request_q;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      trigger[n] = job_event[n] && axis_enable[n] && !parked;
      emptied[n] = !axis_enable[n] || parked;
    end
  end

  always_ff @(posedge clk_i) begin
    trigger_q <= trigger;
    emptied_q <= emptied;
    busy_q <= job_busy;
    en_dp_q <= en_dp;
    park_stop_q <= park_stop;
    issue_q <= job.issue;
    slot_trig_q <= u_sched.slot_trig;
    ready_q <= u_sched.ready;
    reserve_q <= u_sched.reserve_valid;
    dp_request_q <= pm.dp_request;
  end

  // Outcome of each slot one cycle after the pick. A gate skip gives no evt_skipped, so skips are
  // taken from the unit.
  logic [NUM_AXES-1:0] issued;
  logic [NUM_AXES-1:0] skipped;
  logic [NUM_AXES-1:0] overrun;

  always_ff @(posedge clk_i) begin
    skipped <= u_sched.skip;
  end

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      issued[n]  = job.issue && (job.kind == JOB_CONTROL) && (job.axis == AXIS_W'(unsigned'(n)));
      overrun[n] = cfg.evt_overrun[n];
    end
  end

  // Outstanding triggers as of the previous cycle. The model lags one cycle because issue and
  // skip reach the ports one cycle after the pick.
  logic [NUM_AXES-1:0] outstanding;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !rst_q) begin
      outstanding <= '0;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (emptied_q[n]) begin
          outstanding[n] <= 1'b0;
        end else if (trigger_q[n]) begin
          outstanding[n] <= 1'b1;
        end else if (issued[n] || skipped[n]) begin
          outstanding[n] <= 1'b0;
        end
      end
    end
  end

  // sample check of the latest delivery
  logic [NUM_AXES-1:0] samples_bad;
  logic [NUM_AXES-1:0] samples_bad_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      samples_bad <= '1;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (sample_valid[n]) begin
          samples_bad[n] <= |((~settled[n] | fault[n]) & ch_enable[n] & ~sched_ctrl[n][15:12]);
        end
      end
    end
    samples_bad_q <= samples_bad;
  end

  // absolute deadlines on the model's own time base, and the slack of each slot
  logic [MODEL_W-1:0] time_model;
  logic [NUM_AXES-1:0][MODEL_W-1:0] due;
  logic signed [MODEL_W-1:0] slack_model[NUM_AXES];
  logic signed [MODEL_W-1:0] slack_model_q[NUM_AXES];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      time_model <= '0;
    end else begin
      time_model <= time_model + 1'b1;
    end
    for (int n = 0; n < NUM_AXES; n++) begin
      if (trigger[n]) begin
        due[n] <= time_model + MODEL_W'(deadline[n]);
      end
      slack_model_q[n] <= slack_model[n];
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      slack_model[n] = $signed(due[n] - time_model);
    end
  end

  // slack a of axis i goes before slack b of axis j
  function automatic logic goes_first(input logic signed [MODEL_W-1:0] a, input int i,
                                      input logic signed [MODEL_W-1:0] b, input int j);
    return (a < b) || ((a == b) && (i < j));
  endfunction

  // A slot still triggered LATE_MAX cycles after its deadline is refilled or emptied. Job events
  // of a running axis come at least once per carrier period or timer period, so a slot that is
  // neither issued nor skipped is refilled long before.
  localparam int LATE_MAX = DEADLINE_MAX - 1;
  localparam logic signed [MODEL_W-1:0] SLACK_MIN = MODEL_W'(-LATE_MAX);
  localparam logic signed [MODEL_W-1:0] SLACK_MAX = MODEL_W'(DEADLINE_MAX - 1);

  logic [NUM_AXES-1:0] slack_low;
  logic [NUM_AXES-1:0] slack_legal;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      slack_low[n]   = slack_model[n] <= SLACK_MIN;
      slack_legal[n] = (slack_model[n] >= SLACK_MIN) && (slack_model[n] <= SLACK_MAX);
    end
  end

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_late
    assume property (@(posedge clk_i)
        !(u_sched.slot_trig[n] && slack_low[n]) || trigger[n] || emptied[n]);
  end

  // The model's time, deadlines and sample check match the unit's registers, the slack of every
  // triggered slot lies from -LATE_MAX to DEADLINE_MAX - 1 and equals the unit's slack, and the
  // registered order is the slack order of the cycle before. These make the proofs inductive.
  sid_time_t [NUM_AXES-1:0] slot_deadline;
  logic signed [TIME_W-1:0] slack_unit_q[NUM_AXES];
  logic [NUM_AXES-1:0][NUM_AXES-1:0] earlier_unit_q;
  logic [NUM_AXES-1:0][NUM_AXES-1:0] slack_order_q;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      slot_deadline[n]  = u_sched.slot_deadline[n];
      earlier_unit_q[n] = u_sched.earlier_q[n];
      for (int m = 0; m < NUM_AXES; m++) begin
        slack_order_q[n][m] = (slack_unit_q[n] < slack_unit_q[m]) ||
            ((slack_unit_q[n] == slack_unit_q[m]) && (n <= m));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      slack_unit_q[n] <= u_sched.slack[n];
    end
  end

  // Slots triggered in both cycles keep their deadlines, so for them the registered order is also
  // the order of the model's slack in this cycle.
  logic [NUM_AXES-1:0] held;
  logic [NUM_AXES-1:0][NUM_AXES-1:0] slack_order;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      held[n] = u_sched.slot_trig[n] && !trigger_q[n];
      for (int m = 0; m < NUM_AXES; m++) begin
        slack_order[n][m] = (m == n) || goes_first(slack_model[n], n, slack_model[m], m);
      end
    end
  end

  `SID_PROVEN(!checking || (time_model[TIME_W-1:0] == u_sched.time_q));
  `SID_PROVEN(!checking || (samples_bad == u_sched.sample_bad));

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_deadline
    `SID_PROVEN(!checking || !u_sched.slot_trig[n] || (due[n][TIME_W-1:0] == slot_deadline[n]));
    `SID_PROVEN(!checking || !u_sched.slot_trig[n] || slack_legal[n]);
    `SID_PROVEN(
        !checking || !u_sched.slot_trig[n] || (slack_model[n] == MODEL_W'(u_sched.slack[n])));
    `SID_PROVEN(!checking || (earlier_unit_q[n] == slack_order_q[n]));
    `SID_PROVEN(!checking || !held[n] || (((earlier_unit_q[n] ^ slack_order[n]) & held) == '0));
  end

  `SID_PROVEN(!checking || !(u_sched.reserve_valid && u_sched.issue_q));

  // issue handshake
  `SID_PROVEN(!checking || !job.issue || (en_dp_q && !busy_q && !park_stop_q));
  `SID_PROVEN(!checking || !(job.issue && issue_q));

  // the datapath request comes with a slot's last input
  `SID_PROVEN(!checking || ((u_sched.ready & ~ready_q) == '0) || park_stop_q || dp_request_q);

  // exactly once per trigger
  for (genvar n = 0; n < NUM_AXES; n++) begin : g_once
    `SID_PROVEN(!checking || !issued[n] || outstanding[n]);
    `SID_PROVEN(!checking || !skipped[n] || outstanding[n]);
    `SID_PROVEN(!checking || !(issued[n] && skipped[n]));
    `SID_PROVEN(
        !checking || !(trigger_q[n] && outstanding[n] && !issued[n] && !skipped[n]) || overrun[n]);
    `SID_PROVEN(!checking || (outstanding[n] == slot_trig_q[n]));
    `SID_PROVEN(!checking || !issued[n] || !samples_bad_q[n]);
  end

`ifndef FORMAL_PICK
`ifndef FORMAL_PROGRESS
  // A gate skip gives no evt_skipped and no missed cause, and leaves the run of missed events of
  // an enabled axis as it was. Every other skip pulses evt_skipped. Only the safety run proves
  // this, because the other runs do not need it. The two low bits of the run stand for the whole
  // count to keep the proof short. A step of the run below saturation changes them, and so does a
  // clear unless the run was a multiple of four. The bound checker compares the whole count.
  localparam int RUN_BITS = 2;

  logic [NUM_AXES-1:0][RUN_BITS-1:0] run;
  logic [NUM_AXES-1:0][RUN_BITS-1:0] run_q;
  logic [NUM_AXES-1:0] gate_skipped;

  always_ff @(posedge clk_i) begin
    gate_skipped <= u_sched.skip & ~angle_valid;
  end

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      run[n] = cfg.sched_status[n][2][16+:RUN_BITS];
    end
  end

  always_ff @(posedge clk_i) begin
    run_q <= run;
  end

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_gate
    `SID_PROVEN(!checking || (cfg.evt_skipped[n] == (skipped[n] && !gate_skipped[n])));
    `SID_PROVEN(!checking || !(gate_skipped[n] && faults.missed[n]));
    `SID_PROVEN(!checking || !gate_skipped[n] || emptied_q[n] || (run[n] == run_q[n]));
  end
`endif
`endif

  // Pairs of each axis's latest event, by the event tag that the angle unit counts. A slot holds a
  // pair only when one with its event's tag has come, so every issued job has both of its own.
  logic [NUM_AXES-1:0][EVENT_TAG_W-1:0] tag_next;
  logic [NUM_AXES-1:0][EVENT_TAG_W-1:0] event_tag;
  logic [NUM_AXES-1:0][EVENT_TAG_W-1:0] unit_tag_next;
  logic [NUM_AXES-1:0][EVENT_TAG_W-1:0] unit_event_tag;
  logic [NUM_AXES-1:0] park_seen;
  logic [NUM_AXES-1:0] out_seen;
  logic [NUM_AXES-1:0] pairs_q;
  logic [NUM_AXES-1:0] coef_valid_q;
  logic [NUM_AXES-1:0] angle_valid_q;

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
          end else begin
            out_seen[n] <= 1'b1;
          end
        end
      end
    end
    pairs_q <= park_seen & out_seen;
    coef_valid_q <= cfg.coef_valid;
    angle_valid_q <= angle_valid;
  end

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      unit_tag_next[n]  = u_sched.tag_count_q[n];
      unit_event_tag[n] = u_sched.event_tag_q[n];
    end
  end

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_tag
    `SID_PROVEN(!checking || (event_tag[n] == unit_event_tag[n]));
    `SID_PROVEN(!checking || (tag_next[n] == unit_tag_next[n]));
    `SID_PROVEN(!checking || !(u_sched.slot_trig[n] && u_sched.slot_park[n]) || park_seen[n]);
    `SID_PROVEN(!checking || !(u_sched.slot_trig[n] && u_sched.slot_out[n]) || out_seen[n]);
    `SID_PROVEN(!checking || !issued[n] || pairs_q[n]);
    `SID_PROVEN(!checking || !issued[n] || coef_valid_q[n]);
    `SID_PROVEN(!checking || !issued[n] || angle_valid_q[n]);
  end

  // earliest deadline first, by slack, among the slots that may be picked
  logic [NUM_AXES-1:0][NUM_AXES-1:0] passed_over;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      for (int m = 0; m < NUM_AXES; m++) begin
        passed_over[n][m] = (m != n) && ready_q[m] &&
            goes_first(slack_model_q[m], m, slack_model_q[n], n);
      end
    end
  end

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_order
    `SID_PROVEN(!checking || !issued[n] || reserve_q || (passed_over[n] == '0));
  end

`ifdef FORMAL_PICK
  // A slot is picked in every cycle with a candidate, the datapath free, no issue in the cycle
  // before and no apply in this cycle or the one before. Commits are left out because an apply
  // may be given instead.
  logic [NUM_AXES-1:0] candidate;
  logic pick_due;
  logic pick_due_q;
  logic apply_before;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      candidate[n] = u_sched.ready[n] &&
          (!u_sched.reserve_valid || (u_sched.reserve_axis == AXIS_W'(unsigned'(n))));
    end
    pick_due = en_dp && !job_busy && !park_stop && !job.issue && (cfg.apply == '0) &&
        !apply_before && (commit_pending == '0) && (candidate != '0);
  end

  always_ff @(posedge clk_i) begin
    apply_before <= |cfg.apply;
    pick_due_q   <= rst_ni && pick_due;
  end

  assert property (@(posedge clk_i) !checking || !pick_due_q || job.issue);
`endif

`ifdef FORMAL_PROGRESS
  // Free cycles that a ready slot has waited. The count restarts while a commit is prepared or
  // applied, and when another axis is triggered with a smaller slack.
  logic datapath_free;
  logic apply_q;
  logic [NUM_AXES-1:0] overtaken;
  logic [NUM_AXES-1:0] restart;
  logic [NUM_AXES-1:0][WAIT_W-1:0] wait_count;

  assign datapath_free = en_dp && !job_busy && !park_stop;

  // The proof holds the datapath free, which makes the count inductive. The checker counts the
  // same free cycles in simulation.
  assume property (@(posedge clk_i) datapath_free);

  always_ff @(posedge clk_i) begin
    apply_q <= |cfg.apply;
  end

  assert property (@(posedge clk_i) !checking || (apply_q == |u_sched.apply_hold_q));

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      overtaken[n] = 1'b0;
      for (int m = 0; m < NUM_AXES; m++) begin
        logic first;
        first = goes_first(MODEL_W'(deadline[m]), m, slack_model[n], n);
        if ((m != n) && trigger[m] && first) begin
          overtaken[n] = 1'b1;
        end
      end
      restart[n] = !rst_ni || !u_sched.ready[n] || u_sched.issue_control[n] || overtaken[n] ||
          (commit_pending != '0) || (cfg.apply != '0) || apply_q;
    end
  end

  // The wait so far plus two cycles for every triggered slot ahead, one for a blocking issue, two
  // for a reservation of a ready slot not ahead and one for a reservation to be dropped never
  // exceeds the bound. This makes the count inductive.
  localparam int WORST_W = WAIT_W + 2;

  logic [NUM_AXES-1:0][WORST_W-1:0] wait_worst;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      wait_worst[n] = WORST_W'(wait_count[n]) + WORST_W'(u_sched.issue_q);
      for (int m = 0; m < NUM_AXES; m++) begin
        logic ahead;
        logic reserved;
        ahead = (m != n) && u_sched.slot_trig[m] &&
            goes_first(slack_model[m], m, slack_model[n], n);
        if (ahead) begin
          wait_worst[n] = wait_worst[n] + WORST_W'(2);
        end
        reserved = (m != n) && u_sched.reserve_valid &&
            (u_sched.reserve_axis == AXIS_W'(unsigned'(m)));
        if (reserved && !u_sched.ready[m]) begin
          wait_worst[n] = wait_worst[n] + WORST_W'(1);
        end else if (reserved && !ahead) begin
          wait_worst[n] = wait_worst[n] + WORST_W'(2);
        end
      end
    end
  end

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_progress
    always_ff @(posedge clk_i) begin
      if (restart[n]) begin
        wait_count[n] <= '0;
      end else if (datapath_free && (wait_count[n] != '1)) begin
        wait_count[n] <= wait_count[n] + 1'b1;
      end
    end

    assert property (@(posedge clk_i) !checking || (wait_count[n] <= WAIT_W'(WAIT_BOUND)));
    assert property (@(posedge clk_i)
        !checking || !u_sched.ready[n] || (wait_worst[n] <= WORST_W'(WAIT_BOUND)));
  end
`endif

endmodule
