module sid_pwm_out
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input sid_period_t count_i,
    input logic rising_i,
    input sid_period_t period_i,
    input logic transfer_i,
    input logic restart_i,
    input sid_period_t shadow_compare_i[NUM_LEGS],
    input logic shadow_hyst_i,
    input logic [DEAD_W-1:0] shadow_dead_high_i,
    input logic [DEAD_W-1:0] shadow_dead_low_i,
    input logic [15:0] shadow_min_pulse_i,
    input logic running_i,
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
    output sid_period_t compare_o[NUM_LEGS],
    output sid_period_t ontime_o[NUM_LEGS]
);

  localparam logic [DEAD_W-1:0] DEAD_MAX = '1;
  localparam sid_period_t ONTIME_MAX = '1;

  logic vertex;
  logic hyst_q;
  logic leave_q;
  logic [NUM_LEGS-1:0] state_q;
  logic [DEAD_W-1:0] target_dead_high_q;
  logic [DEAD_W-1:0] target_dead_low_q;
  logic [15:0] target_min_pulse_q;

  assign vertex = (rising_i && count_i == '0) || (!rising_i && count_i == period_i);

  function automatic logic switch_on(input sid_period_t count, input logic rising,
                                     input sid_period_t compare);
    return rising ? (count < compare) : (count <= compare);
  endfunction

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
      leave_q <= transfer_i && hyst_q && !shadow_hyst_i;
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
    logic same;
    logic flip;
    logic take;
    sid_period_t compare;
    logic compare_zero;
    logic compare_full;
    logic compare_at;
    logic start;
    logic started_d;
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
    assign on_use = switch_on(count_i, rising_i, use_q[k]);
    assign on_target = switch_on(count_i, rising_i, target_q[k]);
    assign at_use = count_i == use_q[k];
    assign at_target = count_i == target_q[k];
    assign zero_use = use_q[k] == '0;
    assign zero_target = target_q[k] == '0;
    assign full_use = use_q[k] >= period_i;
    assign full_target = target_q[k] >= period_i;

    assign same = on_use == on_target;
    assign flip = vertex && held_q[k] && (zero_use || full_use) && (zero_target || full_target);
    // a hold keeps the switching state across a carrier restart or the end of hysteresis
    assign hold = hold_q[k] || (leave_q && started_q[k]);
    assign take = pending_q[k] && (!started_q[k] || hyst_q || leave_q ||
        (!hold_q[k] && (!lock_q[k] || vertex) && (same || flip)));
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
        start = rising_i && count_i == '0;
      end else if (compare_full) begin
        start = !rising_i && count_i == period_i;
      end else begin
        start = !rising_i && compare_at;
      end
    end

    assign started_d = running_i && (started_q[k] || start);
    assign switch_d = hyst_q ? state_q[k] : (hold && !release_hold) ? switch_q[k] : carrier_state;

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
    assign low_d = started_d && !switch_d && (request_q[2*k+1] || low_ready);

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

        if (take && started_q[k] && !same) begin
          lock_q[k] <= 1'b1;
        end else if (vertex) begin
          lock_q[k] <= 1'b0;
        end

        started_q[k] <= started_d;
        if (restart_i && !hyst_q) begin
          hold_q[k] <= started_q[k];
        end else begin
          hold_q[k] <= started_d && hold && !release_hold && !hyst_q;
        end
        switch_q[k] <= switch_d;
        dead_high_q[k] <= dead_high_d;
        dead_low_q[k] <= dead_low_d;
        dead_high_next_q[k] <= dead_high_next_d;
        dead_low_next_q[k] <= dead_low_next_d;
        dead_count_q[k] <= dead_count_d;
        request_q[2*k] <= high_d;
        request_q[2*k+1] <= low_d;
      end
    end

    // on-time over the sample interval
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        ontime_count_q[k] <= '0;
        ontime_q[k] <= '0;
      end else if (sample_event_i) begin
        ontime_count_q[k] <= sid_period_t'(switch_d);
        ontime_q[k] <= ontime_count_q[k];
      end else if (switch_d && ontime_count_q[k] != ONTIME_MAX) begin
        ontime_count_q[k] <= ontime_count_q[k] + sid_period_t'(1);
      end
    end
  end

  assign dead_high_loaded_o = target_dead_high_q;
  assign dead_low_loaded_o = target_dead_low_q;
  assign min_pulse_loaded_o = target_min_pulse_q;
  assign request_o = request_q;
  assign dead_high_o = dead_high_q;
  assign dead_low_o = dead_low_q;
  assign started_o = started_q;
  assign hyst_o = hyst_q;
  assign compare_o = use_q;
  assign ontime_o = ontime_q;

endmodule
