module sid_pwm_out
  import sid_pkg::*;
(
    input logic clk_i,
    input logic clk_carrier_i,
    input logic rst_ni,
    input logic clock_enable_i,
    input logic rising_i,
    input sid_period_t count_next_i,
    input logic rising_next_i,
    input sid_period_t period_next_i,
    input logic transfer_i,
    input logic restart_i,
    input sid_period_t shadow_compare_i[NUM_LEGS],
    input logic shadow_hyst_i,
    input logic shadow_resume_i,
    input logic [DEAD_W-1:0] shadow_dead_high_i,
    input logic [DEAD_W-1:0] shadow_dead_low_i,
    input logic [15:0] shadow_min_pulse_i,
    input logic running_i,
    input logic clear_i,
    input logic stop_i,
    input logic changeover_start_i,
    input logic changeover_drop_i,
    input logic sw_valid_i,
    input logic [NUM_LEGS-1:0] sw_state_i,
    input logic sample_event_i,
    output logic [DEAD_W-1:0] dead_high_loaded_o,
    output logic [DEAD_W-1:0] dead_low_loaded_o,
    output logic [15:0] min_pulse_loaded_o,
    output logic [GATES_PER_AXIS-1:0] request_o,
    output logic [DEAD_W-1:0] dead_high_o[NUM_LEGS],
    output logic [DEAD_W-1:0] dead_low_o[NUM_LEGS],
    output logic [NUM_LEGS-1:0] started_o,
    output logic hyst_o,
    output logic changeover_o,
    output sid_period_t compare_o[NUM_LEGS],
    output sid_period_t ontime_o[NUM_LEGS],
    output logic [NUM_LEGS-1:0] state_o
);

  localparam logic [DEAD_W-1:0] DEAD_MAX = '1;
  localparam sid_period_t ONTIME_MAX = '1;
  localparam logic [15:0] RUN_MAX = '1;

  logic vertex;
  logic hyst_q;
  logic leave_q;
  logic changeover_q;
  logic follow;
  logic changeover_keep;
  logic enter_hyst;
  logic [NUM_LEGS-1:0] state_q;
  logic [DEAD_W-1:0] target_dead_high_q;
  logic [DEAD_W-1:0] target_dead_low_q;
  logic [15:0] target_min_pulse_q;
  logic at_zero_q;
  logic at_top_q;

  typedef struct packed {
    logic on;
    logic at;
    logic full;
  } meet_t;

  function automatic logic switch_on(input sid_period_t count, input logic rising,
                                     input sid_period_t compare);
    return rising ? (count < compare) : (count <= compare);
  endfunction

  function automatic meet_t meet(input sid_period_t count, input logic rising,
                                 input sid_period_t period, input sid_period_t compare);
    meet_t result;
    result.on   = switch_on(count, rising, compare);
    result.at   = count == compare;
    result.full = compare >= period;
    return result;
  endfunction

  // The changeover switches by the compares of the last hysteresis reference. A late hysteresis
  // reference is taken into it, and one that replaced the first compares of the new law ends it.
  assign follow = !hyst_q || changeover_q;

  // the switching states of hysteresis end a pulse of the compares only once it is whole
  assign enter_hyst = transfer_i && shadow_hyst_i && !hyst_q;
  assign changeover_keep = changeover_q && running_i && !clear_i &&
      (!transfer_i || (shadow_hyst_i && !shadow_resume_i));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      changeover_q <= 1'b0;
    end else begin
      changeover_q <= (changeover_keep || (changeover_start_i && (!transfer_i || shadow_hyst_i))) &&
          !changeover_drop_i;
    end
  end

  // the settings of the last transfer come with its compares
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hyst_q <= 1'b0;
      leave_q <= 1'b0;
      state_q <= '0;
      target_dead_high_q <= '0;
      target_dead_low_q <= '0;
      target_min_pulse_q <= '0;
    end else begin
      leave_q <= transfer_i && hyst_q && !shadow_hyst_i && !changeover_q;
      if (transfer_i) begin
        hyst_q <= shadow_hyst_i;
        target_dead_high_q <= shadow_dead_high_i;
        target_dead_low_q <= shadow_dead_low_i;
        target_min_pulse_q <= shadow_min_pulse_i;
      end
      if (sw_valid_i) begin
        state_q <= sw_state_i;
      end
    end
  end

  // per phase: compare in use, switching state, dead time
  sid_period_t target_q[NUM_LEGS];
  sid_period_t use_q[NUM_LEGS];
  logic [NUM_LEGS-1:0] pending_q;
  logic [NUM_LEGS-1:0] held_q;
  logic [NUM_LEGS-1:0] lock_q;
  logic [NUM_LEGS-1:0] started_q;
  logic [NUM_LEGS-1:0] hold_q;
  logic [NUM_LEGS-1:0] switch_q;
  logic [NUM_LEGS-1:0] guard_q;
  logic [NUM_LEGS-1:0] holding_q;
  logic [15:0] on_run_q[NUM_LEGS];
  logic [NUM_LEGS-1:0] on_use_q;
  logic [NUM_LEGS-1:0] at_use_q;
  logic [NUM_LEGS-1:0] full_use_q;
  logic [NUM_LEGS-1:0] on_target_q;
  logic [NUM_LEGS-1:0] at_target_q;
  logic [NUM_LEGS-1:0] full_target_q;
  logic [DEAD_W-1:0] dead_high_q[NUM_LEGS];
  logic [DEAD_W-1:0] dead_low_q[NUM_LEGS];
  logic [DEAD_W-1:0] dead_high_next_q[NUM_LEGS];
  logic [DEAD_W-1:0] dead_low_next_q[NUM_LEGS];
  logic [DEAD_W-1:0] dead_count_q[NUM_LEGS];
  logic [GATES_PER_AXIS-1:0] request_q;
  sid_period_t ontime_count_q[NUM_LEGS];
  sid_period_t ontime_q[NUM_LEGS];

  for (genvar k = 0; k < NUM_LEGS; k++) begin : g_phase
    logic on_use;
    logic on_target;
    logic at_use;
    logic at_target;
    logic zero_use;
    logic zero_target;
    logic full_use;
    logic full_target;
    meet_t use_keep;
    meet_t target_keep;
    meet_t shadow_meet;
    meet_t reset_meet;
    meet_t use_next;
    meet_t target_next;
    logic same;
    logic flip;
    logic take;
    sid_period_t compare;
    logic compare_zero;
    logic compare_full;
    logic compare_at;
    logic start;
    logic started_d;
    logic state_request;
    logic allowed;
    logic guarded;
    logic intended;
    logic holding;
    logic any_d;
    logic [15:0] on_run_d;
    logic hold;
    logic release_hold;
    logic carrier_state;
    logic switch_d;
    logic [DEAD_W-1:0] dead_high_next_d;
    logic [DEAD_W-1:0] dead_low_next_d;
    logic edge_d;
    logic load_dead;
    logic [DEAD_W-1:0] dead_high_d;
    logic [DEAD_W-1:0] dead_low_d;
    logic [DEAD_W-1:0] dead_count_step;
    logic [DEAD_W-1:0] dead_count_d;
    logic high_ready;
    logic low_ready;
    logic high_d;
    logic low_d;

    // both compares meet the carrier in parallel, so the take only selects results
    assign on_use = on_use_q[k];
    assign on_target = on_target_q[k];
    assign at_use = at_use_q[k];
    assign at_target = at_target_q[k];
    assign zero_use = use_q[k] == '0;
    assign zero_target = target_q[k] == '0;
    assign full_use = full_use_q[k];
    assign full_target = full_target_q[k];

    assign same = on_use == on_target;
    assign flip = vertex && held_q[k] && (zero_use || full_use) && (zero_target || full_target);
    // a hold keeps the switching state across a carrier restart or the end of hysteresis
    assign hold = hold_q[k] || (leave_q && started_q[k]);

    // Under the pulse rule a phase ends its state only with no pulse or a whole one at the gate,
    // and takes no target before.
    assign state_request = switch_q[k] ? request_q[2*k] : request_q[2*k+1];
    assign allowed = !state_request || on_run_q[k] >= target_min_pulse_q;
    assign guarded = (changeover_q || guard_q[k]) && !allowed;

    assign take = pending_q[k] && !guarded && (!started_q[k] || (hyst_q && !changeover_q) ||
        leave_q || (!hold_q[k] && (!lock_q[k] || vertex) && (same || flip)));
    assign compare = take ? target_q[k] : use_q[k];
    assign compare_zero = take ? zero_target : zero_use;
    assign compare_full = take ? full_target : full_use;
    assign compare_at = take ? at_target : at_use;
    assign carrier_state = take ? on_target : on_use;
    assign release_hold = ((compare_zero || compare_full) && (carrier_state == switch_q[k] || vertex)) ||
        (compare_at && rising_i != switch_q[k]);
    assign dead_high_next_d = take ? target_dead_high_q : dead_high_next_q[k];
    assign dead_low_next_d = take ? target_dead_low_q : dead_low_next_q[k];

    // a phase starts where its first pulse is whole
    always_comb begin
      if (hyst_q) begin
        start = 1'b1;
      end else if (compare_zero) begin
        start = at_zero_q;
      end else if (compare_full) begin
        start = at_top_q;
      end else begin
        start = !rising_i && compare_at;
      end
    end

    assign started_d = running_i && (started_q[k] || start);

    always_comb begin
      if (!follow) begin
        intended = state_q[k];
      end else if (hold && !release_hold) begin
        intended = switch_q[k];
      end else begin
        intended = carrier_state;
      end
    end

    // the guard lasts until an edge that it did not delay, so a late pulse is never cut
    assign switch_d = guarded ? switch_q[k] : intended;
    assign holding = guarded && (intended != switch_q[k]);

    // dead times change at a state edge, so a turn-on under way keeps the delay it started with,
    // and follow the taken compares while the phase is not started
    assign edge_d = switch_d != switch_q[k];
    assign load_dead = edge_d || !started_q[k];
    assign dead_high_d = load_dead ? dead_high_next_d : dead_high_q[k];
    assign dead_low_d = load_dead ? dead_low_next_d : dead_low_q[k];
    assign dead_count_step = (dead_count_q[k] == DEAD_MAX) ? DEAD_MAX : dead_count_q[k] + DEAD_W'(1);
    assign dead_count_d = edge_d ? '0 : dead_count_step;

    // Turn-on tests against every dead time the phase may use, selected late, which keeps the
    // compare off the path from the carrier through the take.
    always_comb begin
      if (edge_d) begin
        high_ready = take ? target_dead_high_q == '0 : dead_high_next_q[k] == '0;
        low_ready  = take ? target_dead_low_q == '0 : dead_low_next_q[k] == '0;
      end else if (started_q[k]) begin
        high_ready = dead_count_step >= dead_high_q[k];
        low_ready  = dead_count_step >= dead_low_q[k];
      end else begin
        high_ready = take ? dead_count_step >= target_dead_high_q :
            dead_count_step >= dead_high_next_q[k];
        low_ready = take ? dead_count_step >= target_dead_low_q :
            dead_count_step >= dead_low_next_q[k];
      end
    end

    // a gate that is on stays on while its state holds, so a new dead time never cuts it
    assign high_d = started_d && switch_d && (request_q[2*k] || high_ready);
    assign low_d  = started_d && !switch_d && (request_q[2*k+1] || low_ready);

    // cycles for which the request of the present state has been on
    assign any_d  = high_d || low_d;
    always_comb begin
      if (!any_d) begin
        on_run_d = '0;
      end else if (edge_d) begin
        on_run_d = 16'd1;
      end else begin
        on_run_d = (on_run_q[k] == RUN_MAX) ? RUN_MAX : on_run_q[k] + 16'd1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        target_q[k] <= '0;
        use_q[k] <= '0;
        pending_q[k] <= 1'b0;
        held_q[k] <= 1'b0;
        lock_q[k] <= 1'b0;
        started_q[k] <= 1'b0;
        hold_q[k] <= 1'b0;
        switch_q[k] <= 1'b0;
        guard_q[k] <= 1'b0;
        holding_q[k] <= 1'b0;
        on_run_q[k] <= '0;
        dead_high_q[k] <= '0;
        dead_low_q[k] <= '0;
        dead_high_next_q[k] <= '0;
        dead_low_next_q[k] <= '0;
        dead_count_q[k] <= '0;
        request_q[2*k] <= 1'b0;
        request_q[2*k+1] <= 1'b0;
      end else begin
        use_q[k] <= compare;
        if (transfer_i) begin
          target_q[k]  <= shadow_compare_i[k];
          pending_q[k] <= 1'b1;
        end else if (take) begin
          pending_q[k] <= 1'b0;
        end

        if (vertex) begin
          held_q[k] <= 1'b1;
        end else if (take) begin
          held_q[k] <= 1'b0;
        end

        if (take && started_q[k] && !same && follow) begin
          lock_q[k] <= 1'b1;
        end else if (vertex) begin
          lock_q[k] <= 1'b0;
        end

        started_q[k] <= started_d;
        if (restart_i && follow) begin
          hold_q[k] <= started_q[k];
        end else begin
          hold_q[k] <= started_d && hold && !release_hold && follow;
        end
        switch_q[k] <= switch_d;
        guard_q[k] <= running_i && !clear_i &&
            (changeover_q || enter_hyst || (guard_q[k] && !(edge_d && !holding_q[k])));
        holding_q[k] <= holding;
        on_run_q[k] <= on_run_d;
        dead_high_q[k] <= dead_high_d;
        dead_low_q[k] <= dead_low_d;
        dead_high_next_q[k] <= dead_high_next_d;
        dead_low_next_q[k] <= dead_low_next_d;
        dead_count_q[k] <= dead_count_d;
        request_q[2*k] <= high_d;
        request_q[2*k+1] <= low_d;
      end
    end

    // compares of the next carrier value
    assign use_keep = meet(count_next_i, rising_next_i, period_next_i, use_q[k]);
    assign target_keep = meet(count_next_i, rising_next_i, period_next_i, target_q[k]);
    assign shadow_meet = meet(count_next_i, rising_next_i, period_next_i, shadow_compare_i[k]);
    assign reset_meet = meet(count_next_i, rising_next_i, period_next_i, '0);

    // while the axis clock is gated both compares hold and the carrier moves on
    always_comb begin
      if (!clock_enable_i) begin
        use_next = use_keep;
        target_next = target_keep;
      end else if (!rst_ni) begin
        use_next = reset_meet;
        target_next = reset_meet;
      end else begin
        use_next = take ? target_keep : use_keep;
        target_next = transfer_i ? shadow_meet : target_keep;
      end
    end

    always_ff @(posedge clk_carrier_i) begin
      {on_use_q[k], at_use_q[k], full_use_q[k]} <= use_next;
      {on_target_q[k], at_target_q[k], full_target_q[k]} <= target_next;
    end

    assign state_o[k] = switch_d;

    // on-time over the sample interval, restarted when the axis clock stops
    always_ff @(posedge clk_i) begin
      if (!rst_ni || stop_i) begin
        ontime_count_q[k] <= '0;
      end else if (sample_event_i) begin
        ontime_count_q[k] <= sid_period_t'(switch_d);
      end else if (switch_d && ontime_count_q[k] != ONTIME_MAX) begin
        ontime_count_q[k] <= ontime_count_q[k] + sid_period_t'(1);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        ontime_q[k] <= '0;
      end else if (sample_event_i) begin
        ontime_q[k] <= ontime_count_q[k];
      end
    end
  end

  // Every test of the carrier is taken a cycle ahead from its next value, which keeps the compares
  // off the path through the take. These registers run on the free clock like the carrier, and
  // take its reset position through the next value.
  always_ff @(posedge clk_carrier_i) begin
    at_zero_q <= rising_next_i && count_next_i == '0;
    at_top_q  <= !rising_next_i && count_next_i == period_next_i;
  end

  assign vertex = at_zero_q || at_top_q;

  assign dead_high_loaded_o = target_dead_high_q;
  assign dead_low_loaded_o = target_dead_low_q;
  assign min_pulse_loaded_o = target_min_pulse_q;
  assign request_o = request_q;
  assign dead_high_o = dead_high_q;
  assign dead_low_o = dead_low_q;
  assign started_o = started_q;
  assign hyst_o = hyst_q;
  assign changeover_o = changeover_q;
  assign compare_o = use_q;
  assign ontime_o = ontime_q;

endmodule
