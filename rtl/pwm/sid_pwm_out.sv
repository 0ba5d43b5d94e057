module sid_pwm_out
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input sid_period_t count_i,
    input logic rising_i,
    input sid_period_t period_i,
    input logic transfer_i,
    input sid_period_t shadow_compare_i[NUM_LEGS],
    input logic shadow_hyst_i,
    input logic running_i,
    input logic sw_valid_i,
    input logic [NUM_LEGS-1:0] sw_state_i,
    input logic sample_event_i,
    input logic [DEAD_W-1:0] dead_high_i,
    input logic [DEAD_W-1:0] dead_low_i,
    output logic [GATES_PER_AXIS-1:0] request_o,
    output logic [NUM_LEGS-1:0] started_o,
    output logic hyst_o,
    output sid_period_t compare_o[NUM_LEGS],
    output sid_period_t ontime_o[NUM_LEGS],
    output logic ontime_valid_o
);

  localparam logic [DEAD_W-1:0] DEAD_MAX = '1;
  localparam sid_period_t ONTIME_MAX = '1;

  logic vertex;
  logic hyst_q;
  logic [NUM_LEGS-1:0] state_q;

  assign vertex = (rising_i && count_i == '0) || (!rising_i && count_i == period_i);

  function automatic logic switch_on(input sid_period_t count, input logic rising,
                                     input sid_period_t compare);
    return rising ? (count < compare) : (count <= compare);
  endfunction

  function automatic logic extreme(input sid_period_t compare, input sid_period_t period);
    return compare == '0 || compare >= period;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hyst_q  <= 1'b0;
      state_q <= '0;
    end else begin
      if (transfer_i) begin
        hyst_q <= shadow_hyst_i;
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
  logic [NUM_LEGS-1:0] switch_q;
  logic [DEAD_W-1:0] dead_count_q[NUM_LEGS];
  logic [GATES_PER_AXIS-1:0] request_q;
  sid_period_t ontime_count_q[NUM_LEGS];
  sid_period_t ontime_q[NUM_LEGS];
  logic ontime_valid_q;

  for (genvar k = 0; k < NUM_LEGS; k++) begin : g_phase
    logic on_use;
    logic on_target;
    logic same;
    logic flip;
    logic take;
    sid_period_t compare;
    logic start;
    logic started_d;
    logic switch_d;
    logic [DEAD_W-1:0] dead_count_d;

    assign on_use = switch_on(count_i, rising_i, use_q[k]);
    assign on_target = switch_on(count_i, rising_i, target_q[k]);
    assign same = on_use == on_target;
    assign flip = vertex && held_q[k] && extreme(
        use_q[k], period_i
    ) && extreme(
        target_q[k], period_i
    );
    assign take = pending_q[k] && (!started_q[k] || ((!lock_q[k] || vertex) && (same || flip)));
    assign compare = take ? target_q[k] : use_q[k];

    // a phase starts where its first pulse is whole
    always_comb begin
      if (hyst_q) begin
        start = 1'b1;
      end else if (extreme(compare, period_i)) begin
        start = vertex;
      end else begin
        start = !rising_i && count_i == compare;
      end
    end

    assign started_d = running_i && (started_q[k] || start);
    assign switch_d = hyst_q ? state_q[k] : (take ? on_target : on_use);
    assign dead_count_d = (switch_d != switch_q[k]) ? '0 :
        (dead_count_q[k] == DEAD_MAX) ? DEAD_MAX : dead_count_q[k] + DEAD_W'(1);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        target_q[k] <= '0;
        use_q[k] <= '0;
        pending_q[k] <= 1'b0;
        held_q[k] <= 1'b0;
        lock_q[k] <= 1'b0;
        started_q[k] <= 1'b0;
        switch_q[k] <= 1'b0;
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
        switch_q[k] <= switch_d;
        dead_count_q[k] <= dead_count_d;
        request_q[2*k] <= started_d && switch_d && dead_count_d >= dead_high_i;
        request_q[2*k+1] <= started_d && !switch_d && dead_count_d >= dead_low_i;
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

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ontime_valid_q <= 1'b0;
    end else begin
      ontime_valid_q <= sample_event_i;
    end
  end

  assign request_o = request_q;
  assign started_o = started_q;
  assign hyst_o = hyst_q;
  assign compare_o = use_q;
  assign ontime_o = ontime_q;
  assign ontime_valid_o = ontime_valid_q;

endmodule
