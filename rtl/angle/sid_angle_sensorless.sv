module sid_angle_sensorless
  import sid_pkg::*;
#(
    parameter int FINE_W = ANGLE_W + 8
) (
    input logic clk_i,
    input logic rst_ni,

    // axis state and configuration
    input logic observe_i,
    input logic active_i,
    input logic rearm_i,
    input logic sample_event_i,
    input sid_word_t cfg_i[SL_CFG_WORDS],

    // observer slot
    input logic slot_valid_i,
    input logic taken_i,
    input logic [FINE_W-1:0] observer_i,
    input sid_omega_t observer_omega_i,
    output logic run_o,

    // angle and speed in use, valid, fault pulse, events and status
    output sid_angle_t theta_o,
    output sid_omega_t omega_o,
    output logic valid_o,
    output logic lost_o,
    output logic evt_mode_o,
    output logic evt_lost_o,
    output sid_word_t status_o[SL_STATUS_WORDS]
);

  localparam int WIDTH = OMEGA_W + 2;
  localparam int COUNT_W = 16;
  localparam int COUNT_SUM_W = COUNT_W + 2;
  localparam int ALIGN_W = 16;
  localparam logic [1:0] CAUSE_NONE = 2'd0;

  // configuration fields
  logic [ALIGN_W-1:0] align_angle;
  logic [ALIGN_W-1:0] align_samples;
  sid_omega_t target;
  logic [OMEGA_W-1:0] accel;
  logic [OMEGA_W-1:0] handover;
  logic [OMEGA_W-1:0] low;
  logic [ANGLE_W-1:0] step;
  logic [COUNT_W-1:0] timeout;

  assign align_angle = cfg_i[SL_CFG_ALIGN][ALIGN_W-1:0];
  assign align_samples = cfg_i[SL_CFG_ALIGN][SL_ALIGN_SAMPLES_LSB+:ALIGN_W];
  assign target = cfg_i[SL_CFG_TARGET];
  assign accel = cfg_i[SL_CFG_ACCEL];
  assign handover = cfg_i[SL_CFG_HANDOVER];
  assign low = cfg_i[SL_CFG_LOW];
  assign step = cfg_i[SL_CFG_STEP];
  assign timeout = cfg_i[SL_CFG_TIMEOUT][COUNT_W-1:0];

  // state
  sid_sl_mode_e mode_q;
  sid_sl_mode_e mode_next;
  logic [FINE_W-1:0] forced_q;
  sid_omega_t forced_omega_q;
  sid_angle_t offset_q;
  logic align_done_q;
  logic [ALIGN_W-1:0] align_count_q;
  logic [COUNT_W-1:0] timeout_count_q;
  logic [1:0] lost_cause_q;
  logic run_q;
  logic evt_mode_q;
  logic lost_q;

  function automatic logic [WIDTH-1:0] widen(input sid_omega_t value);
    return WIDTH'(value);
  endfunction

  function automatic logic [WIDTH-1:0] widen_unsigned(input logic [OMEGA_W-1:0] value);
    return {2'b00, value};
  endfunction

  // speed magnitudes against the limits
  logic obs_fast;
  logic obs_at_low;
  logic obs_slow;
  logic forced_fast;

  sid_angle_limit #(
      .WIDTH(WIDTH)
  ) u_obs_handover (
      .speed_i(widen(observer_omega_i)),
      .limit_i(widen_unsigned(handover)),
      .at_least_o(obs_fast)
  );

  sid_angle_limit #(
      .WIDTH(WIDTH)
  ) u_obs_low (
      .speed_i(widen(observer_omega_i)),
      .limit_i(widen_unsigned(low)),
      .at_least_o(obs_at_low)
  );

  sid_angle_limit #(
      .WIDTH(WIDTH)
  ) u_forced_handover (
      .speed_i(widen(forced_omega_q)),
      .limit_i(widen_unsigned(handover)),
      .at_least_o(forced_fast)
  );

  assign obs_slow = !obs_at_low;

  // forced speed ramp, one step toward the target; the stepped speed is taken only short of the
  // target, so it needs no extension
  logic [WIDTH-1:0] ramp_rise;
  logic [OMEGA_W-1:0] ramp_up;
  logic [OMEGA_W-1:0] ramp_down;
  logic [WIDTH-1:0] reach_up_sum;
  logic [WIDTH-1:0] reach_up_carry;
  logic [WIDTH-1:0] reach_up;
  logic [WIDTH-1:0] reach_down_sum;
  logic [WIDTH-1:0] reach_down_carry;
  logic [WIDTH-1:0] reach_down;
  sid_omega_t ramp_next;

  sid_prefix_adder #(
      .WIDTH(WIDTH)
  ) u_ramp_rise (
      .a_i(widen(target)),
      .b_i(~widen(forced_omega_q)),
      .carry_i(1'b1),
      .sum_o(ramp_rise)
  );

  sid_prefix_adder #(
      .WIDTH(OMEGA_W)
  ) u_ramp_up (
      .a_i(forced_omega_q),
      .b_i(accel),
      .carry_i(1'b0),
      .sum_o(ramp_up)
  );

  sid_prefix_adder #(
      .WIDTH(OMEGA_W)
  ) u_ramp_down (
      .a_i(forced_omega_q),
      .b_i(~accel),
      .carry_i(1'b1),
      .sum_o(ramp_down)
  );

  // target - omega_f - accel - 1 and target - omega_f + accel, one carry-save level each
  assign reach_up_sum = widen(target) ^ ~widen(forced_omega_q) ^ ~widen_unsigned(accel);
  assign reach_up_carry = ((widen(
      target
  ) & ~widen(
      forced_omega_q
  )) | (widen(
      target
  ) & ~widen_unsigned(
      accel
  )) | (~widen(
      forced_omega_q
  ) & ~widen_unsigned(
      accel
  ))) << 1;
  assign reach_down_sum = widen(target) ^ ~widen(forced_omega_q) ^ widen_unsigned(accel);
  assign reach_down_carry = ((widen(
      target
  ) & ~widen(
      forced_omega_q
  )) | (widen(
      target
  ) & widen_unsigned(
      accel
  )) | (~widen(
      forced_omega_q
  ) & widen_unsigned(
      accel
  ))) << 1;

  sid_prefix_adder #(
      .WIDTH(WIDTH)
  ) u_reach_up (
      .a_i(reach_up_sum),
      .b_i(reach_up_carry),
      .carry_i(1'b1),
      .sum_o(reach_up)
  );

  sid_prefix_adder #(
      .WIDTH(WIDTH)
  ) u_reach_down (
      .a_i(reach_down_sum),
      .b_i(reach_down_carry),
      .carry_i(1'b1),
      .sum_o(reach_down)
  );

  always_comb begin
    if (!ramp_rise[WIDTH-1]) begin
      ramp_next = reach_up[WIDTH-1] ? target : ramp_up;
    end else begin
      ramp_next = !reach_down[WIDTH-1] ? target : ramp_down;
    end
  end

  // offset step toward zero
  logic [WIDTH-1:0] offset_less;
  logic [WIDTH-1:0] offset_more;
  sid_angle_t offset_next;

  sid_prefix_adder #(
      .WIDTH(WIDTH)
  ) u_offset_less (
      .a_i(widen(offset_q)),
      .b_i(~widen_unsigned(step)),
      .carry_i(1'b1),
      .sum_o(offset_less)
  );

  sid_prefix_adder #(
      .WIDTH(WIDTH)
  ) u_offset_more (
      .a_i(widen(offset_q)),
      .b_i(widen_unsigned(step)),
      .carry_i(1'b0),
      .sum_o(offset_more)
  );

  always_comb begin
    if (!offset_q[ANGLE_W-1]) begin
      offset_next = offset_less[WIDTH-1] ? '0 : offset_less[ANGLE_W-1:0];
    end else begin
      offset_next = offset_more[WIDTH-1] ? offset_more[ANGLE_W-1:0] : '0;
    end
  end

  // offset at the handover, theta_f - theta_obs
  sid_angle_t handover_offset;

  sid_prefix_adder #(
      .WIDTH(ANGLE_W)
  ) u_handover_offset (
      .a_i(forced_q[FINE_W-1-:ANGLE_W]),
      .b_i(~observer_i[FINE_W-1-:ANGLE_W]),
      .carry_i(1'b1),
      .sum_o(handover_offset)
  );

  // angle in use while observing
  sid_angle_t observer_theta;

  sid_prefix_adder #(
      .WIDTH(ANGLE_W)
  ) u_observer_theta (
      .a_i(observer_i[FINE_W-1-:ANGLE_W]),
      .b_i(offset_q),
      .carry_i(1'b0),
      .sum_o(observer_theta)
  );

  // forced angle, advanced by omega_f or continued from the angle in use plus one cycle
  logic [FINE_W-1:0] forced_advance;
  logic [FINE_W-1:0] exit_offset;
  logic [FINE_W-1:0] exit_omega;
  logic [FINE_W-1:0] exit_sum;
  logic [FINE_W-1:0] exit_carry;
  logic [FINE_W-1:0] exit_angle;

  sid_prefix_adder #(
      .WIDTH(FINE_W)
  ) u_forced_advance (
      .a_i(forced_q),
      .b_i(FINE_W'(forced_omega_q)),
      .carry_i(1'b0),
      .sum_o(forced_advance)
  );

  assign exit_offset = {offset_q, 8'd0};
  assign exit_omega = FINE_W'(observer_omega_i);
  assign exit_sum = observer_i ^ exit_offset ^ exit_omega;
  assign exit_carry = ((observer_i & exit_offset) | (observer_i & exit_omega) |
      (exit_offset & exit_omega)) << 1;

  sid_prefix_adder #(
      .WIDTH(FINE_W)
  ) u_exit_angle (
      .a_i(exit_sum),
      .b_i(exit_carry),
      .carry_i(1'b0),
      .sum_o(exit_angle)
  );

  // start time-out: the count after this event, count + fast, at least TIMEOUT
  logic [COUNT_SUM_W-1:0] count_left;
  logic [COUNT_SUM_W-1:0] count_left_fast;
  logic timeout_hit;
  logic [COUNT_W-1:0] timeout_count_next;

  // TIMEOUT - count - 1 and TIMEOUT - count - 2, negative when the count reaches TIMEOUT
  sid_prefix_adder #(
      .WIDTH(COUNT_SUM_W)
  ) u_count_left (
      .a_i(COUNT_SUM_W'(timeout)),
      .b_i(~COUNT_SUM_W'(timeout_count_q)),
      .carry_i(1'b0),
      .sum_o(count_left)
  );

  sid_prefix_adder #(
      .WIDTH(COUNT_SUM_W)
  ) u_count_left_fast (
      .a_i(~(COUNT_SUM_W'(timeout) ^ ~COUNT_SUM_W'(timeout_count_q))),
      .b_i((COUNT_SUM_W'(timeout) | ~COUNT_SUM_W'(timeout_count_q)) << 1),
      .carry_i(1'b0),
      .sum_o(count_left_fast)
  );

  assign timeout_hit = (timeout != '0) &&
      (forced_fast ? count_left_fast[COUNT_SUM_W-1] : count_left[COUNT_SUM_W-1]);
  assign timeout_count_next = (forced_fast && (timeout_count_q != '1)) ? timeout_count_q + 1'b1 :
      timeout_count_q;

  // mode
  logic restart;
  logic slot_valid;
  logic forced_sample;
  logic observer_sample;
  logic handover_now;
  logic align_end;
  logic ramp_step;
  logic returning;
  logic lost_now;
  logic [1:0] cause_next;

  assign restart = active_i && ((mode_q == SL_OFF) || rearm_i);
  assign slot_valid = slot_valid_i && run_q && taken_i;
  assign forced_sample = active_i && !rearm_i && sample_event_i && (mode_q == SL_FORCED);
  assign observer_sample = active_i && !rearm_i && sample_event_i && (mode_q == SL_OBSERVER);
  assign handover_now = forced_sample && slot_valid && obs_fast;
  assign align_end = !align_done_q && (align_count_q >= align_samples);
  assign ramp_step = forced_sample && !handover_now && (align_done_q || align_end);
  assign returning = observer_sample && obs_slow;

  always_comb begin
    mode_next  = mode_q;
    cause_next = CAUSE_NONE;
    if (!active_i) begin
      mode_next = SL_OFF;
    end else if (restart) begin
      mode_next = SL_FORCED;
    end else if (handover_now) begin
      mode_next = SL_OBSERVER;
    end else if (forced_sample && timeout_hit) begin
      mode_next  = SL_LOST;
      cause_next = SL_LOST_TIMEOUT;
    end else if (returning) begin
      mode_next = SL_FORCED;
    end else if (observer_sample && !slot_valid) begin
      mode_next  = SL_LOST;
      cause_next = SL_LOST_LOSS;
    end
  end

  assign lost_now = (mode_next == SL_LOST) && (mode_q != SL_LOST);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q <= SL_OFF;
      run_q <= 1'b0;
      evt_mode_q <= 1'b0;
      lost_q <= 1'b0;
      lost_cause_q <= CAUSE_NONE;
    end else begin
      mode_q <= mode_next;
      run_q <= !restart && ((mode_next == SL_FORCED) || (mode_next == SL_OBSERVER));
      evt_mode_q <= (mode_next != mode_q);
      lost_q <= lost_now;
      if (restart) begin
        lost_cause_q <= CAUSE_NONE;
      end else if (lost_now) begin
        lost_cause_q <= cause_next;
      end
    end
  end

  // forced angle and speed
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      forced_q <= '0;
      forced_omega_q <= '0;
    end else begin
      if (restart) begin
        forced_q <= {align_angle, (FINE_W - ALIGN_W)'(0)};
      end else if (returning) begin
        forced_q <= exit_angle;
      end else begin
        forced_q <= forced_advance;
      end

      if (restart) begin
        forced_omega_q <= '0;
      end else if (returning) begin
        forced_omega_q <= observer_omega_i;
      end else if (ramp_step) begin
        forced_omega_q <= ramp_next;
      end
    end
  end

  // alignment and start time-out
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      align_done_q  <= 1'b0;
      align_count_q <= '0;
    end else if (restart) begin
      align_done_q  <= 1'b0;
      align_count_q <= '0;
    end else if (handover_now || (align_end && forced_sample)) begin
      align_done_q <= 1'b1;
    end else if (forced_sample && !align_done_q) begin
      align_count_q <= align_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !active_i || restart) begin
      timeout_count_q <= '0;
    end else if (forced_sample) begin
      timeout_count_q <= timeout_count_next;
    end
  end

  // offset of the observer angle
  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart || returning) begin
      offset_q <= '0;
    end else if (handover_now) begin
      offset_q <= handover_offset;
    end else if (observer_sample) begin
      offset_q <= slot_valid ? offset_next : '0;
    end
  end

  // outputs; no angle and no speed outside FORCED and OBSERVER
  logic forcing;
  logic observing;

  assign forcing = (mode_q == SL_FORCED);
  assign observing = (mode_q == SL_OBSERVER);
  assign theta_o = forcing ? forced_q[FINE_W-1-:ANGLE_W] : observing ? observer_theta : '0;
  assign omega_o = forcing ? forced_omega_q : observing ? observer_omega_i : '0;
  assign valid_o = forcing || observing;
  assign run_o = run_q;
  assign lost_o = lost_q;
  assign evt_mode_o = evt_mode_q;
  assign evt_lost_o = lost_q;

  always_comb begin
    status_o[SL_ST_STATE] = '0;
    status_o[SL_ST_STATE][SL_STATE_MODE_LSB+:2] = mode_q;
    status_o[SL_ST_STATE][SL_STATE_ALIGNING] = (mode_q == SL_FORCED) && !align_done_q;
    status_o[SL_ST_STATE][SL_STATE_SLOT_VALID] = slot_valid;
    status_o[SL_ST_STATE][SL_STATE_LOST_CAUSE_LSB+:2] = lost_cause_q;
    status_o[SL_ST_STATE][SL_STATE_TIMEOUT_COUNT_LSB+:COUNT_W] = timeout_count_q;
    status_o[SL_ST_FORCED_ANGLE] = forced_q[FINE_W-1-:ANGLE_W];
    status_o[SL_ST_FORCED_SPEED] = $unsigned(forced_omega_q);
    status_o[SL_ST_OBS_ANGLE] = observe_i ? observer_i[FINE_W-1-:ANGLE_W] : '0;
    status_o[SL_ST_OBS_SPEED] = observe_i ? $unsigned(observer_omega_i) : '0;
    status_o[SL_ST_OFFSET] = offset_q;
    status_o[SL_ST_ANGLE] = theta_o;
    status_o[SL_ST_SPEED] = $unsigned(omega_o);
  end

endmodule
