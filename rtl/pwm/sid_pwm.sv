module sid_pwm
  import sid_pkg::*;
#(
    parameter int AXIS = 0
) (
    input logic clk_i,
    input logic clk_axis_i,
    input logic rst_ni,
    sid_cfg_if.pwm cfg,
    sid_event_if.pwm events,
    sid_vref_if.pwm vref,
    sid_comp_if.pwm comp,
    sid_switch_if.pwm sw,
    sid_trip_if.unit trip,
    sid_gate_if.pwm gate,
    sid_pm_if.unit pm
);

  localparam int PHASE_W = PERIOD_W + 1;
  localparam int SLOTS = 4;
  localparam int COUNT_W = 16;
  localparam sid_period_t PERIOD_MIN = sid_period_t'(16);

  typedef enum logic [1:0] {
    POINT_ZERO = 2'd0,
    POINT_RISE_MID = 2'd1,
    POINT_PERIOD = 2'd2,
    POINT_FALL_MID = 2'd3
  } point_e;

  // configuration fields
  // law and reserved bits of the mode word are read by other units
  /* verilator lint_off UNUSEDSIGNAL */
  sid_prm_mode_t mode;
  /* verilator lint_on UNUSEDSIGNAL */
  sid_period_t prm_period;
  sid_period_t prm_timer;
  logic [PHASE_W-1:0] phase_offset;
  logic [15:0] event_delay;
  logic [DEAD_W-1:0] dead_high;
  logic [DEAD_W-1:0] dead_low;
  logic [15:0] min_pulse;
  logic [7:0] comp_amount;

  assign mode = sid_prm_mode_t'(cfg.prm[AXIS][PRM_MODE]);
  assign prm_period = clamp_period(cfg.prm[AXIS][PRM_PERIOD][PERIOD_W-1:0]);
  assign prm_timer = clamp_period(cfg.prm[AXIS][PRM_TIMER][PERIOD_W-1:0]);
  assign phase_offset = cfg.cfg[AXIS][CFG_PWM_FIRST][PHASE_W-1:0];
  assign event_delay = cfg.cfg[AXIS][CFG_PWM_FIRST+1][15:0];
  assign dead_high = cfg.cfg[AXIS][CFG_PWM_FIRST+2][7:0];
  assign dead_low = cfg.cfg[AXIS][CFG_PWM_FIRST+2][15:8];
  assign min_pulse = cfg.cfg[AXIS][CFG_PWM_FIRST+3][15:0];
  assign comp_amount = cfg.cfg[AXIS][CFG_PWM_FIRST+4][7:0];

  function automatic sid_period_t clamp_period(input sid_period_t value);
    return (value < PERIOD_MIN) ? PERIOD_MIN : value;
  endfunction

  // carrier position for a phase index
  function automatic logic [PERIOD_W:0] restart_position(input logic [PHASE_W-1:0] phase,
                                                         input sid_period_t period);
    logic [PHASE_W-1:0] index;
    logic [PHASE_W-1:0] two_period;
    two_period = {period, 1'b0};
    index = (phase >= two_period) ? '0 : phase;
    if (index < PHASE_W'(period)) begin
      return {1'b1, index[PERIOD_W-1:0]};
    end
    return {1'b0, PERIOD_W'(two_period - index)};
  endfunction

  // carrier
  sid_period_t count_q;
  sid_period_t count_d;
  logic rising_q;
  logic rising_d;
  sid_period_t period_q;
  sid_period_t period_d;
  sid_period_t period_pending_q;
  logic period_pending_flag_q;
  logic [PERIOD_W:0] restart_now;
  logic [PERIOD_W:0] restart_reset;
  logic turning;
  logic zero_next;
  logic top_next;
  logic vertex_next;
  logic rise_mid_next;
  logic fall_mid_next;
  sid_period_t half_period;

  // shadow and gate enable
  logic sample_event_q;
  logic job_event_q;
  logic running_q;
  logic shadow_full_q;
  logic outstanding_q;
  logic compares_ready;
  logic ready_toggle;
  logic ready_seen_q;
  sid_period_t shadow_period;
  logic load_vertex;
  logic shadow_has;
  logic transfer;
  logic lost_loop;
  logic clear_now;

  assign restart_now = restart_position(phase_offset, period_q);
  assign restart_reset = restart_position(phase_offset, prm_period);
  assign half_period = period_q >> 1;

  assign turning = rising_q && (count_q >= period_q - sid_period_t'(1));
  assign zero_next = cfg.restart ? (restart_now[PERIOD_W] && restart_now[PERIOD_W-1:0] == '0) :
      (!rising_q && count_q <= sid_period_t'(1));
  assign top_next = cfg.restart ? (!restart_now[PERIOD_W] &&
                                   restart_now[PERIOD_W-1:0] == period_q) : turning;
  assign vertex_next = zero_next || top_next;

  // load points
  always_comb begin
    unique case (mode.load_mode)
      LOAD_ZERO: load_vertex = zero_next;
      LOAD_PERIOD: load_vertex = top_next;
      LOAD_BOTH: load_vertex = vertex_next;
      default: load_vertex = 1'b0;
    endcase
  end

  assign shadow_has = shadow_full_q || compares_ready;
  assign lost_loop = job_event_q && outstanding_q && !compares_ready;
  assign clear_now = !cfg.axis_enable[AXIS] || pm.parked || trip.released[AXIS] || lost_loop;
  assign transfer = shadow_has && !clear_now && pm.en_axis[AXIS] &&
      (load_vertex || mode.load_mode == LOAD_IMMEDIATE);

  always_comb begin
    if (transfer && vertex_next) begin
      period_d = shadow_period;
    end else if (period_pending_flag_q && vertex_next) begin
      period_d = period_pending_q;
    end else if (!running_q && zero_next) begin
      period_d = prm_period;
    end else begin
      period_d = period_q;
    end
  end

  always_comb begin
    if (cfg.restart) begin
      rising_d = restart_now[PERIOD_W];
      count_d  = restart_now[PERIOD_W-1:0];
    end else if (rising_q) begin
      rising_d = !turning;
      count_d  = turning ? period_d : count_q + sid_period_t'(1);
    end else begin
      rising_d = count_q <= sid_period_t'(1);
      count_d  = (count_q <= sid_period_t'(1)) ? '0 : count_q - sid_period_t'(1);
    end
  end

  assign rise_mid_next = rising_d && !zero_next && count_d == half_period;
  assign fall_mid_next = !rising_d && !top_next && count_d == half_period;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= restart_reset[PERIOD_W-1:0];
      rising_q <= restart_reset[PERIOD_W];
      period_q <= prm_period;
      period_pending_q <= '0;
      period_pending_flag_q <= 1'b0;
    end else begin
      count_q  <= count_d;
      rising_q <= rising_d;
      period_q <= period_d;
      if (transfer && !vertex_next) begin
        period_pending_q <= shadow_period;
        period_pending_flag_q <= 1'b1;
      end else if (vertex_next) begin
        period_pending_flag_q <= 1'b0;
      end
    end
  end

  // gate enable
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      shadow_full_q <= 1'b0;
      outstanding_q <= 1'b0;
    end else begin
      if (clear_now) begin
        running_q <= 1'b0;
      end else if (transfer) begin
        running_q <= 1'b1;
      end

      if (clear_now || transfer) begin
        shadow_full_q <= 1'b0;
      end else if (compares_ready) begin
        shadow_full_q <= 1'b1;
      end

      if (job_event_q) begin
        outstanding_q <= 1'b1;
      end else if (compares_ready || !cfg.axis_enable[AXIS] || pm.parked ||
                   trip.released[AXIS]) begin
        outstanding_q <= 1'b0;
      end
    end
  end

  // carrier points and event delays
  logic point_next;
  point_e point_kind;
  logic [SLOTS-1:0] slot_active_q;
  logic [15:0] slot_remain_q[SLOTS];
  point_e slot_kind_q[SLOTS];
  logic fire;
  point_e fire_kind;
  logic slot_free;
  logic [$clog2(SLOTS)-1:0] free_index;
  sid_time_t deadline_q;
  sid_time_t deadline_d;
  logic load_point_q;
  logic [15:0] dropped_q;

  always_comb begin
    point_next = 1'b0;
    point_kind = POINT_ZERO;
    unique case (mode.sample_mode)
      SMP_ZERO: begin
        point_next = zero_next;
      end
      SMP_PERIOD: begin
        point_next = top_next;
        point_kind = POINT_PERIOD;
      end
      SMP_BOTH: begin
        point_next = vertex_next;
        point_kind = top_next ? POINT_PERIOD : POINT_ZERO;
      end
      default: begin
        point_next = vertex_next || rise_mid_next || fall_mid_next;
        if (top_next) begin
          point_kind = POINT_PERIOD;
        end else if (rise_mid_next) begin
          point_kind = POINT_RISE_MID;
        end else if (fall_mid_next) begin
          point_kind = POINT_FALL_MID;
        end
      end
    endcase
  end

  always_comb begin
    fire = point_next && event_delay == '0;
    fire_kind = point_kind;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (slot_active_q[i] && slot_remain_q[i] == 16'd1) begin
        fire = 1'b1;
        fire_kind = slot_kind_q[i];
      end
    end
  end

  always_comb begin
    slot_free  = 1'b0;
    free_index = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (!slot_active_q[i]) begin
        slot_free  = 1'b1;
        free_index = i[$clog2(SLOTS)-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_active_q <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_remain_q[i] <= '0;
        slot_kind_q[i]   <= POINT_ZERO;
      end
      dropped_q <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (slot_active_q[i]) begin
          slot_remain_q[i] <= slot_remain_q[i] - 16'd1;
          if (slot_remain_q[i] == 16'd1) begin
            slot_active_q[i] <= 1'b0;
          end
        end
      end
      if (point_next && event_delay != '0) begin
        if (slot_free) begin
          slot_active_q[free_index] <= 1'b1;
          slot_remain_q[free_index] <= event_delay;
          slot_kind_q[free_index]   <= point_kind;
        end else begin
          dropped_q <= dropped_q + 16'd1;
        end
      end
    end
  end

  // loop timer
  sid_period_t timer_q;
  logic timer_wrap;
  assign timer_wrap = (timer_q + sid_period_t'(1)) >= prm_timer;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || cfg.restart) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_wrap ? '0 : timer_q + sid_period_t'(1);
    end
  end

  // deadline of the job event being issued
  always_comb begin
    sid_time_t period_t;
    sid_time_t count_t;
    sid_time_t to_zero;
    sid_time_t to_top;
    sid_time_t half_t;
    period_t = sid_time_t'(period_d);
    count_t  = sid_time_t'(count_d);
    half_t   = sid_time_t'(period_d) >> 1;
    to_zero  = rising_d ? (period_t + period_t - count_t) : count_t;
    to_top   = rising_d ? (period_t - count_t) : (count_t + period_t);
    if (mode.async_enable) begin
      deadline_d = sid_time_t'(prm_timer);
    end else if (mode.load_mode == LOAD_IMMEDIATE) begin
      unique case (mode.sample_mode)
        SMP_ZERO, SMP_PERIOD: deadline_d = period_t + period_t;
        SMP_BOTH: deadline_d = period_t;
        default: begin
          deadline_d = (fire_kind == POINT_ZERO || fire_kind == POINT_FALL_MID) ? half_t :
              period_t - half_t;
        end
      endcase
    end else if (mode.load_mode == LOAD_ZERO) begin
      deadline_d = to_zero;
    end else if (mode.load_mode == LOAD_PERIOD) begin
      deadline_d = to_top;
    end else begin
      deadline_d = (to_zero < to_top) ? to_zero : to_top;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sample_event_q <= 1'b0;
      job_event_q <= 1'b0;
      deadline_q <= '0;
      load_point_q <= 1'b0;
    end else begin
      sample_event_q <= fire;
      job_event_q <= mode.async_enable ? (timer_wrap && !cfg.restart) : fire;
      deadline_q <= deadline_d;
      load_point_q <= (mode.load_mode == LOAD_IMMEDIATE) ? transfer : load_vertex;
    end
  end

  // reference stage and compare shadow
  sid_period_t shadow_compare[NUM_LEGS];
  logic shadow_hyst;

  sid_pwm_ref u_ref (
      .clk_i(clk_axis_i),
      .rst_ni(rst_ni),
      .valid_i(vref.valid[AXIS]),
      .law_i(vref.law[AXIS]),
      .v_alpha_i(vref.v_alpha[AXIS]),
      .v_beta_i(vref.v_beta[AXIS]),
      .period_i(prm_period),
      .current_pos_i(comp.current_pos[AXIS]),
      .current_neg_i(comp.current_neg[AXIS]),
      .dead_high_i(dead_high),
      .dead_low_i(dead_low),
      .min_pulse_i(min_pulse),
      .amount_i(comp_amount),
      .compare_o(shadow_compare),
      .period_o(shadow_period),
      .hyst_o(shadow_hyst),
      .ready_toggle_o(ready_toggle)
  );

  // the result toggles in the axis domain, so a pulse is seen once even if the clock stops
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_seen_q <= 1'b0;
    end else begin
      ready_seen_q <= ready_toggle;
    end
  end

  assign compares_ready = ready_toggle ^ ready_seen_q;

  // compares in use, dead time, on-time
  logic [GATES_PER_AXIS-1:0] request;
  logic [NUM_LEGS-1:0] started;
  logic hyst_active;
  sid_period_t compare_in_use[NUM_LEGS];
  sid_period_t ontime[NUM_LEGS];
  logic ontime_valid;

  sid_pwm_out u_out (
      .clk_i(clk_axis_i),
      .rst_ni(rst_ni),
      .count_i(count_q),
      .rising_i(rising_q),
      .period_i(period_q),
      .transfer_i(transfer),
      .shadow_compare_i(shadow_compare),
      .shadow_hyst_i(shadow_hyst),
      .running_i(running_q),
      .sw_valid_i(sw.valid[AXIS]),
      .sw_state_i(sw.state[AXIS]),
      .sample_event_i(sample_event_q),
      .dead_high_i(dead_high),
      .dead_low_i(dead_low),
      .request_o(request),
      .started_o(started),
      .hyst_o(hyst_active),
      .compare_o(compare_in_use),
      .ontime_o(ontime),
      .ontime_valid_o(ontime_valid)
  );

  logic [GATES_PER_AXIS-1:0] gate_request;
  assign gate_request = running_q ? request : '0;

  // status counters
  logic [COUNT_W-1:0] transfers_q;
  logic [COUNT_W-1:0] lost_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      transfers_q <= '0;
      lost_q <= '0;
    end else begin
      if (transfer) begin
        transfers_q <= transfers_q + COUNT_W'(1);
      end
      if (lost_loop) begin
        lost_q <= lost_q + COUNT_W'(1);
      end
    end
  end

  // outputs
  assign events.sample_event[AXIS] = sample_event_q;
  assign events.job_event[AXIS] = job_event_q;
  assign events.deadline[AXIS] = deadline_q;
  assign events.load_point[AXIS] = load_point_q;
  assign events.compares_ready[AXIS] = compares_ready;

  assign gate.request[AXIS] = gate_request;
  assign gate.running[AXIS] = running_q;

  assign sw.ontime_valid[AXIS] = ontime_valid;
  for (genvar k = 0; k < NUM_LEGS; k++) begin : g_ontime
    assign sw.ontime[AXIS][k] = ontime[k];
  end

  assign cfg.pwm_status[AXIS][0] = {
    9'd0, period_pending_flag_q, hyst_active, started, running_q, rising_q, count_q
  };
  assign cfg.pwm_status[AXIS][1] = {shadow_period, period_q};
  assign cfg.pwm_status[AXIS][2] = {compare_in_use[1], compare_in_use[0]};
  assign cfg.pwm_status[AXIS][3] = {16'd0, compare_in_use[2]};
  assign cfg.pwm_status[AXIS][4] = {lost_q, transfers_q};
  assign cfg.pwm_status[AXIS][5] = {16'd0, dropped_q};
  assign cfg.pwm_status[AXIS][6] = '0;
  assign cfg.pwm_status[AXIS][7] = '0;

endmodule
