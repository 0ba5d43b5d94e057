module sid_angle
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_AXES-1:0] enc_a_i,
    input logic [NUM_AXES-1:0] enc_b_i,
    input logic [NUM_AXES-1:0] enc_z_i,
    input logic [3*NUM_AXES-1:0] hall_i,
    sid_cfg_if.angle cfg,
    sid_event_if.angle events,
    sid_angle_if.angle angle,
    sid_fault_if.angle fault,
    sid_res_if.angle res,
    sid_pm_if.unit pm
);

  localparam int CPR_W = 24;
  localparam int POLE_W = 8;
  localparam int GLITCH_W = 8;
  localparam int WINDOW_W = 3;
  localparam int TIMER_W = 24;
  localparam int EINC_W = 56;
  localparam int QUOTIENT_W = 56;
  localparam int STEPS_W = 6;
  localparam int CYCLES_W = 16;
  localparam int LATENCY_W = GLITCH_W + 1;
  localparam int PIN_LATENCY = 7;
  localparam int SPEED_STEPS = 48;
  localparam int EINC_STEPS = 56;
  localparam int MAX_SHIFT = 5;
  localparam int FINE_W = ANGLE_W + 8;

  // configuration words
  localparam int ENC_CPR = CFG_ENC_FIRST + 0;
  localparam int ENC_POLES = CFG_ENC_FIRST + 1;
  localparam int ENC_OFFSET = CFG_ENC_FIRST + 2;
  localparam int ENC_FILTER = CFG_ENC_FIRST + 3;
  localparam int ENC_INDEX = CFG_ENC_FIRST + 4;
  localparam int ENC_SPEED = CFG_ENC_FIRST + 5;
  localparam int ENC_ADVANCE = CFG_ENC_FIRST + 6;
  localparam int PWM_EVENT_DELAY = CFG_PWM_FIRST + 1;
  localparam int INDEX_CHECK_BIT = 24;
  localparam int INDEX_RESET_BIT = 25;
  localparam int ILLEGAL_CHECK_BIT = 26;
  localparam int HALL_CHECK_BIT = 27;
  localparam int TIMEOUT_LSB = 8;

  // status words and flags
  localparam int ST_THETA = 2;
  localparam int ST_OMEGA = 3;
  localparam int ST_FLAGS = 4;
  localparam int FLAG_READY = 0;
  localparam int FLAG_CFG_ERROR = 1;

  logic [NUM_AXES-1:0] einc_request;
  logic [NUM_AXES-1:0] einc_grant;
  logic [NUM_AXES-1:0] einc_done;
  logic [NUM_AXES-1:0] speed_request;
  logic [NUM_AXES-1:0] speed_grant;
  logic [NUM_AXES-1:0] speed_done;
  logic [CPR_W-1:0] cpr_used[NUM_AXES];
  logic [POLE_W-1:0] pole_used[NUM_AXES];
  logic [TIMER_W-1:0] speed_divisor[NUM_AXES];
  logic [WINDOW_W-1:0] speed_shift[NUM_AXES];
  logic [EINC_W-1:0] einc[NUM_AXES];
  logic div_overflow;
  logic [QUOTIENT_W-1:0] div_quotient;
  sid_angle_t encoder_theta[NUM_AXES];
  sid_omega_t encoder_omega[NUM_AXES];
  sid_word_t encoder_status[NUM_AXES][ST_ENC_WORDS];
  sid_angle_t resolver_theta[NUM_AXES];
  sid_omega_t resolver_omega[NUM_AXES];
  logic [NUM_AXES-1:0] resolver_valid;
  logic [NUM_AXES-1:0] resolver_fault;
  logic [NUM_AXES-1:0] resolver_source;
  sid_angle_t resolver_offset[NUM_AXES];
  logic [FINE_W-1:0] observer_angle[NUM_AXES];
  logic [NUM_AXES-1:0] observer_taken;
  logic [NUM_AXES-1:0] observer_run;
  sid_angle_t sensorless_theta[NUM_AXES];
  sid_omega_t sensorless_omega[NUM_AXES];
  logic [NUM_AXES-1:0] sensorless_valid;
  logic [NUM_AXES-1:0] sensorless_lost;
  logic [NUM_AXES-1:0] sensorless_active;
  logic [POLE_W-1:0] pole_pairs[NUM_AXES];
  sid_angle_t angle_offset[NUM_AXES];
  sid_angle_t theta[NUM_AXES];
  sid_omega_t omega[NUM_AXES];
  logic [CYCLES_W-1:0] event_delay[NUM_AXES];
  logic [CYCLES_W-1:0] advance[NUM_AXES];
  logic [LATENCY_W-1:0] latency[NUM_AXES];
  logic [NUM_AXES-1:0] index;
  logic [NUM_AXES-1:0] encoder_fault;

  // axis trackers
  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis
    sid_angle_axis #(
        .CPR_W(CPR_W),
        .POLE_W(POLE_W),
        .GLITCH_W(GLITCH_W),
        .WINDOW_W(WINDOW_W),
        .TIMER_W(TIMER_W),
        .EINC_W(EINC_W),
        .QUOTIENT_W(QUOTIENT_W)
    ) u_axis (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .enc_a_i(enc_a_i[n]),
        .enc_b_i(enc_b_i[n]),
        .enc_z_i(enc_z_i[n]),
        .hall_i(hall_i[3*n+:3]),
        .cpr_i(cfg.cfg[n][ENC_CPR][CPR_W-1:0]),
        .pole_pairs_i(pole_pairs[n]),
        .offset_i(angle_offset[n]),
        .glitch_i(cfg.cfg[n][ENC_FILTER][GLITCH_W-1:0]),
        .index_tol_i(cfg.cfg[n][ENC_INDEX][CPR_W-1:0]),
        .index_check_i(cfg.cfg[n][ENC_INDEX][INDEX_CHECK_BIT]),
        .index_reset_i(cfg.cfg[n][ENC_INDEX][INDEX_RESET_BIT]),
        .illegal_check_i(cfg.cfg[n][ENC_INDEX][ILLEGAL_CHECK_BIT]),
        .hall_check_i(cfg.cfg[n][ENC_INDEX][HALL_CHECK_BIT]),
        .hall_source_i(cfg.angle_src[n] == ANGLE_HALL),
        .window_i(cfg.cfg[n][ENC_SPEED][WINDOW_W-1:0]),
        .timeout_i(cfg.cfg[n][ENC_SPEED][TIMEOUT_LSB+:TIMER_W]),
        .einc_request_o(einc_request[n]),
        .einc_grant_i(einc_grant[n]),
        .einc_done_i(einc_done[n]),
        .cpr_o(cpr_used[n]),
        .pole_pairs_o(pole_used[n]),
        .speed_request_o(speed_request[n]),
        .speed_grant_i(speed_grant[n]),
        .speed_done_i(speed_done[n]),
        .speed_divisor_o(speed_divisor[n]),
        .speed_shift_o(speed_shift[n]),
        .einc_o(einc[n]),
        .result_overflow_i(div_overflow),
        .result_i(div_quotient),
        .theta_o(encoder_theta[n]),
        .omega_o(encoder_omega[n]),
        .index_o(index[n]),
        .fault_o(encoder_fault[n]),
        .status_o(encoder_status[n])
    );

    assign pole_pairs[n] = cfg.cfg[n][ENC_POLES][POLE_W-1:0];
    assign angle_offset[n] = cfg.cfg[n][ENC_OFFSET];
    assign event_delay[n] = cfg.cfg[n][PWM_EVENT_DELAY][CYCLES_W-1:0];
    assign advance[n] = cfg.cfg[n][ENC_ADVANCE][CYCLES_W-1:0];
  end

  // resolver source and observer slots; SENSORLESS takes precedence over RES_SOURCE
  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      resolver_source[n] = cfg.res_source[n] && !cfg.sensorless[n];
      resolver_offset[n] = cfg.sensorless[n] ? '0 : angle_offset[n];
    end
  end

  sid_angle_resolver #(
      .POLE_W(POLE_W)
  ) u_resolver (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .source_i(resolver_source),
      .select_i(cfg.res_select),
      .on_i(cfg.res_on),
      .pole_pairs_i(pole_pairs),
      .offset_i(resolver_offset),
      .observe_i(cfg.sensorless),
      .run_i(observer_run),
      .res(res),
      .theta_o(resolver_theta),
      .angle_o(observer_angle),
      .omega_o(resolver_omega),
      .valid_o(resolver_valid),
      .taken_o(observer_taken),
      .fault_o(resolver_fault)
  );

  // sensorless source
  assign sensorless_active = cfg.sensorless & cfg.axis_enable & ~{NUM_AXES{pm.parked}};

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_sensorless
    sid_angle_sensorless #(
        .FINE_W(FINE_W)
    ) u_sensorless (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .observe_i(cfg.sensorless[n]),
        .active_i(sensorless_active[n]),
        .rearm_i(cfg.rearm[n]),
        .sample_event_i(events.sample_event[n]),
        .cfg_i(cfg.sl_cfg[n]),
        .slot_valid_i(res.obs_valid[n]),
        .taken_i(observer_taken[n]),
        .observer_i(observer_angle[n]),
        .observer_omega_i(resolver_omega[n]),
        .run_o(observer_run[n]),
        .theta_o(sensorless_theta[n]),
        .omega_o(sensorless_omega[n]),
        .valid_o(sensorless_valid[n]),
        .lost_o(sensorless_lost[n]),
        .evt_mode_o(cfg.evt_sl_mode[n]),
        .evt_lost_o(cfg.evt_sl_lost[n]),
        .status_o(cfg.sl_status[n])
    );
  end

  assign res.obs_run = observer_run;

  // The resolver and observer angles already stand for their own cycle, so their axes take no pin
  // latency.
  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.enc_status[n] = encoder_status[n];
      angle.omega_obs[n] = cfg.sensorless[n] ? resolver_omega[n] : '0;
      angle.valid[n] = resolver_valid[n];
      if (cfg.sensorless[n]) begin
        theta[n] = sensorless_theta[n];
        omega[n] = sensorless_omega[n];
        latency[n] = '0;
        angle.valid[n] = sensorless_valid[n];
        fault.encoder[n] = sensorless_lost[n];
        cfg.enc_status[n][ST_THETA] = sensorless_theta[n];
        cfg.enc_status[n][ST_OMEGA] = $unsigned(sensorless_omega[n]);
        cfg.enc_status[n][ST_FLAGS][FLAG_READY] = sensorless_valid[n];
      end else if (cfg.res_source[n]) begin
        theta[n] = resolver_theta[n];
        omega[n] = resolver_omega[n];
        latency[n] = '0;
        fault.encoder[n] = resolver_fault[n];
        cfg.enc_status[n][ST_THETA] = resolver_theta[n];
        cfg.enc_status[n][ST_OMEGA] = $unsigned(resolver_omega[n]);
        cfg.enc_status[n][ST_FLAGS][FLAG_READY] = resolver_valid[n];
        cfg.enc_status[n][ST_FLAGS][FLAG_CFG_ERROR] = (pole_pairs[n] == '0);
      end else begin
        theta[n] = encoder_theta[n];
        omega[n] = encoder_omega[n];
        latency[n] = LATENCY_W'(cfg.cfg[n][ENC_FILTER][GLITCH_W-1:0]) +
            LATENCY_W'(unsigned'(PIN_LATENCY));
        fault.encoder[n] = encoder_fault[n];
      end
      angle.omega[n] = omega[n];
    end
  end

  assign cfg.evt_index = index;

  // divider arbitration, increments first, then speed round-robin
  typedef enum logic {
    DIV_EINC  = 1'b0,
    DIV_SPEED = 1'b1
  } div_kind_e;

  logic div_busy;
  logic div_done;
  logic div_start;
  logic [AXIS_W-1:0] div_axis_q;
  div_kind_e div_kind_q;
  logic [AXIS_W-1:0] round_robin_q;
  logic einc_select_valid;
  logic [AXIS_W-1:0] einc_select;
  logic speed_select_valid;
  logic [AXIS_W-1:0] speed_select;
  logic [AXIS_W-1:0] start_axis;
  div_kind_e start_kind;
  logic [CPR_W-1:0] start_remainder;
  logic [QUOTIENT_W-1:0] start_dividend;
  logic [CPR_W-1:0] start_divisor;
  logic [STEPS_W-1:0] start_steps;
  logic [EINC_W+MAX_SHIFT-1:0] speed_dividend;

  always_comb begin
    einc_select_valid = 1'b0;
    einc_select = '0;
    for (int n = NUM_AXES - 1; n >= 0; n--) begin
      if (einc_request[n]) begin
        einc_select_valid = 1'b1;
        einc_select = AXIS_W'(unsigned'(n));
      end
    end
  end

  always_comb begin
    logic [AXIS_W-1:0] candidate;
    speed_select_valid = 1'b0;
    speed_select = '0;
    for (int offset = NUM_AXES - 1; offset >= 0; offset--) begin
      candidate = round_robin_q + AXIS_W'(unsigned'(offset));
      if (speed_request[candidate]) begin
        speed_select_valid = 1'b1;
        speed_select = candidate;
      end
    end
  end

  assign div_start = !div_busy && (einc_select_valid || speed_select_valid);
  assign start_axis = einc_select_valid ? einc_select : speed_select;
  assign start_kind = einc_select_valid ? DIV_EINC : DIV_SPEED;
  assign speed_dividend = {einc[start_axis], MAX_SHIFT'(0)} >>
      (WINDOW_W'(unsigned'(MAX_SHIFT)) - speed_shift[start_axis]);

  always_comb begin
    if (start_kind == DIV_EINC) begin
      start_remainder = CPR_W'(pole_used[start_axis]);
      start_dividend = '0;
      start_divisor = cpr_used[start_axis];
      start_steps = STEPS_W'(unsigned'(EINC_STEPS));
    end else begin
      start_remainder = CPR_W'(speed_dividend[EINC_W+MAX_SHIFT-1:SPEED_STEPS]);
      start_dividend = {speed_dividend[SPEED_STEPS-1:0], (QUOTIENT_W - SPEED_STEPS)'(0)};
      start_divisor = speed_divisor[start_axis];
      start_steps = STEPS_W'(unsigned'(SPEED_STEPS));
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      einc_grant[n] = div_start && (start_kind == DIV_EINC) && (start_axis == AXIS_W'(unsigned'(n)));
      speed_grant[n] = div_start && (start_kind == DIV_SPEED) && (start_axis == AXIS_W'(unsigned'(n)));
      einc_done[n] = div_done && (div_kind_q == DIV_EINC) && (div_axis_q == AXIS_W'(unsigned'(n)));
      speed_done[n] = div_done && (div_kind_q == DIV_SPEED) && (div_axis_q == AXIS_W'(unsigned'(n)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      div_axis_q <= '0;
      div_kind_q <= DIV_EINC;
      round_robin_q <= '0;
    end else if (div_start) begin
      div_axis_q <= start_axis;
      div_kind_q <= start_kind;
      if (start_kind == DIV_SPEED) begin
        round_robin_q <= start_axis + 1'b1;
      end
    end
  end

  sid_angle_divider #(
      .DIVISOR_W(CPR_W),
      .QUOTIENT_W(QUOTIENT_W),
      .STEPS_W(STEPS_W)
  ) u_divider (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(div_start),
      .remainder_i(start_remainder),
      .dividend_i(start_dividend),
      .divisor_i(start_divisor),
      .steps_i(start_steps),
      .busy_o(div_busy),
      .done_o(div_done),
      .overflow_o(div_overflow),
      .quotient_o(div_quotient)
  );

  // event angles and cordic requests
  sid_angle_request #(
      .CYCLES_W (CYCLES_W),
      .LATENCY_W(LATENCY_W)
  ) u_request (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sample_event_i(events.sample_event),
      .job_event_i(events.job_event),
      .theta_i(theta),
      .omega_i(omega),
      .delay_i(event_delay),
      .advance_i(advance),
      .latency_i(latency),
      .parked_i(pm.parked),
      .req_valid_o(angle.req_valid),
      .req_wake_o(angle.req_wake),
      .req_ready_i(angle.req_ready),
      .req_axis_o(angle.req_axis),
      .req_pair_o(angle.req_pair),
      .req_tag_o(angle.req_tag),
      .req_angle_o(angle.req_angle),
      .busy_o(angle.busy)
  );

endmodule
