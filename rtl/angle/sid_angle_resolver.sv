module sid_angle_resolver
  import sid_pkg::*;
#(
    parameter int POLE_W = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // angle source and axis configuration
    input logic [NUM_AXES-1:0] source_i,
    input logic [RES_W-1:0] select_i[NUM_AXES],
    input logic [NUM_RES-1:0] on_i,
    input logic [POLE_W-1:0] pole_pairs_i[NUM_AXES],
    input sid_angle_t offset_i[NUM_AXES],

    // sensorless axes and their running observer slots
    input logic [NUM_AXES-1:0] observe_i,
    input logic [NUM_AXES-1:0] run_i,

    // tracking updates and resolver state
    sid_res_if.angle res,

    // electrical angle, speed, valid and fault per axis
    output sid_angle_t theta_o[NUM_AXES],
    output logic [ANGLE_W+7:0] angle_o[NUM_AXES],
    output sid_omega_t omega_o[NUM_AXES],
    output logic [NUM_AXES-1:0] valid_o,
    output logic [NUM_AXES-1:0] taken_o,
    output logic [NUM_AXES-1:0] fault_o
);

  localparam int ACCUMULATOR_W = ANGLE_W + 8;
  localparam int FACTOR_W = RES_AGE_W + 2;
  localparam int POLE_FACTOR_W = POLE_W + 1;

  // An update in cycle u loads the accumulator at the end of u + 3 with the angle of cycle u + 4.
  localparam logic [FACTOR_W-1:0] AGE_LEAD = FACTOR_W'(4);

  localparam sid_omega_t OMEGA_MAX = sid_omega_t'({1'b0, {(OMEGA_W - 1) {1'b1}}});
  localparam sid_omega_t OMEGA_MIN = -OMEGA_MAX;

  // selection per axis
  logic [RES_W-1:0] select_q[NUM_AXES];
  logic [NUM_AXES-1:0] observe_q;
  logic [NUM_AXES-1:0] clear;
  logic [NUM_AXES-1:0] hit;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        select_q[n] <= '0;
      end
      observe_q <= '0;
    end else begin
      select_q  <= select_i;
      observe_q <= observe_i;
    end
  end

  // An axis is cleared while it takes no resolver angle, when its selection changes, and while its
  // resolver is off or shows a fault level. Every fault restarts the acquisition, so the angle
  // waits at OFFSET for the first update after it. A sensorless axis is cleared while its observer
  // slot is held restarted, and either kind when the axis changes between them.
  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      if (observe_i[n]) begin
        clear[n] = !run_i[n] || !observe_q[n];
        hit[n] = res.update_obs && run_i[n] &&
            (res.update_res[AXIS_W-1:0] == AXIS_W'(unsigned'(n)));
      end else begin
        clear[n] = !source_i[n] || observe_q[n] || (select_i[n] != select_q[n]) ||
            !on_i[select_i[n]] || res.fault[select_i[n]];
        hit[n] = source_i[n] && !res.update_obs && (select_i[n] == res.update_res);
      end
    end
  end

  // the host lets one axis at most take a resolver; the lowest axis wins otherwise
  logic capture;
  logic [AXIS_W-1:0] capture_axis;

  always_comb begin
    capture_axis = '0;
    for (int n = NUM_AXES - 1; n >= 0; n--) begin
      if (hit[n]) begin
        capture_axis = AXIS_W'(unsigned'(n));
      end
    end
    capture = res.update_valid && (|hit) && (res.update_obs || on_i[res.update_res]);
  end

  // pole pairs times angle and speed as carry-save pairs, ahead of the capture register
  logic signed [POLE_FACTOR_W-1:0] pole_factor;
  logic [ANGLE_W-1:0] base_sum;
  logic [ANGLE_W-1:0] base_carry;
  logic [ACCUMULATOR_W-1:0] speed_sum;
  logic [ACCUMULATOR_W-1:0] speed_carry;

  assign pole_factor = observe_i[capture_axis] ? POLE_FACTOR_W'(1) : $signed(
      {1'b0, pole_pairs_i[capture_axis]}
  );

  sid_angle_multiplier #(
      .A_W  (ANGLE_W),
      .B_W  (POLE_FACTOR_W),
      .OUT_W(ANGLE_W)
  ) u_base_multiplier (
      .a_i(res.update_angle),
      .b_i(pole_factor),
      .sum_o(base_sum),
      .carry_o(base_carry)
  );

  sid_angle_multiplier #(
      .A_W  (OMEGA_W),
      .B_W  (POLE_FACTOR_W),
      .OUT_W(ACCUMULATOR_W)
  ) u_speed_multiplier (
      .a_i(res.update_speed),
      .b_i(pole_factor),
      .sum_o(speed_sum),
      .carry_o(speed_carry)
  );

  // capture
  logic capture_valid_q;
  logic [AXIS_W-1:0] capture_axis_q;
  logic [ANGLE_W-1:0] base_sum_q;
  logic [ANGLE_W-1:0] base_carry_q;
  logic [ACCUMULATOR_W-1:0] speed_sum_q;
  logic [ACCUMULATOR_W-1:0] speed_carry_q;
  logic [RES_AGE_W-1:0] capture_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= capture;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      capture_axis_q <= capture_axis;
      base_sum_q     <= base_sum;
      base_carry_q   <= base_carry;
      speed_sum_q    <= speed_sum;
      speed_carry_q  <= speed_carry;
      capture_age_q  <= res.update_age;
    end
  end

  // the products, the speed saturated
  logic [ANGLE_W-1:0] base;
  logic [ACCUMULATOR_W-1:0] speed_product;
  logic speed_high;
  logic speed_low;
  sid_omega_t speed_electrical;
  logic [FACTOR_W-1:0] factor;

  sid_prefix_adder #(
      .WIDTH(ANGLE_W)
  ) u_base_adder (
      .a_i(base_sum_q),
      .b_i(base_carry_q),
      .carry_i(1'b0),
      .sum_o(base)
  );

  sid_prefix_adder #(
      .WIDTH(ACCUMULATOR_W)
  ) u_speed_adder (
      .a_i(speed_sum_q),
      .b_i(speed_carry_q),
      .carry_i(1'b0),
      .sum_o(speed_product)
  );

  // the product fits 40 bits; -2^31 saturates as well, to keep the range symmetric
  assign speed_high = !speed_product[ACCUMULATOR_W-1] &&
      (speed_product[ACCUMULATOR_W-2:OMEGA_W-1] != '0);
  assign speed_low = speed_product[ACCUMULATOR_W-1] &&
      ((speed_product[ACCUMULATOR_W-2:OMEGA_W-1] != '1) || (speed_product[OMEGA_W-2:0] == '0));

  always_comb begin
    if (speed_high) begin
      speed_electrical = OMEGA_MAX;
    end else if (speed_low) begin
      speed_electrical = OMEGA_MIN;
    end else begin
      speed_electrical = sid_omega_t'(speed_product[OMEGA_W-1:0]);
    end
  end

  assign factor = FACTOR_W'(capture_age_q) + AGE_LEAD;

  logic speed_valid_q;
  logic [AXIS_W-1:0] speed_axis_q;
  sid_angle_t base_q;
  sid_omega_t speed_q;
  logic signed [FACTOR_W-1:0] factor_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      speed_valid_q <= 1'b0;
    end else begin
      speed_valid_q <= capture_valid_q && !clear[capture_axis_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      speed_axis_q <= capture_axis_q;
      base_q <= base;
      speed_q <= speed_electrical;
      factor_q <= $signed(factor);
    end
  end

  // travel from the stamp to cycle u + 4, left as a carry-save pair
  logic [ACCUMULATOR_W-1:0] travel_sum;
  logic [ACCUMULATOR_W-1:0] travel_carry;
  logic travel_valid_q;
  logic [AXIS_W-1:0] travel_axis_q;
  sid_angle_t travel_base_q;
  sid_omega_t travel_speed_q;
  logic [ACCUMULATOR_W-1:0] travel_sum_q;
  logic [ACCUMULATOR_W-1:0] travel_carry_q;
  logic [1:0] quarter;

  // the observer angle trails the back EMF by a quarter turn in the direction of rotation
  assign quarter = !observe_i[speed_axis_q] ? 2'b00 : speed_q[OMEGA_W-1] ? 2'b01 : 2'b11;

  sid_angle_multiplier #(
      .A_W  (OMEGA_W),
      .B_W  (FACTOR_W),
      .OUT_W(ACCUMULATOR_W)
  ) u_travel_multiplier (
      .a_i(speed_q),
      .b_i(factor_q),
      .sum_o(travel_sum),
      .carry_o(travel_carry)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      travel_valid_q <= 1'b0;
    end else begin
      travel_valid_q <= speed_valid_q && !clear[speed_axis_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (speed_valid_q) begin
      travel_axis_q  <= speed_axis_q;
      travel_base_q  <= {base_q[ANGLE_W-1-:2] + quarter, base_q[ANGLE_W-3:0]};
      travel_speed_q <= speed_q;
      travel_sum_q   <= travel_sum;
      travel_carry_q <= travel_carry;
    end
  end

  logic write;

  assign write = travel_valid_q && !clear[travel_axis_q];

  // Per-axis accumulator with the offset inside it, so theta leaves straight from a register. An
  // offset change reaches it as a difference one cycle later, and a load takes the offset that the
  // difference of the next cycle starts from.
  logic [ACCUMULATOR_W-1:0] angle_q[NUM_AXES];
  sid_omega_t omega_q[NUM_AXES];
  sid_angle_t offset_seen_q[NUM_AXES];
  sid_angle_t offset_step_q[NUM_AXES];
  logic [NUM_AXES-1:0] taken_q;
  logic [NUM_AXES-1:0] valid_q;

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis
    logic written;
    logic [ACCUMULATOR_W-1:0] advance_a;
    logic [ACCUMULATOR_W-1:0] advance_b;
    logic [ACCUMULATOR_W-1:0] advance_c;
    logic [ACCUMULATOR_W-1:0] advance_sum;
    logic [ACCUMULATOR_W-1:0] advance_carry;
    logic [ACCUMULATOR_W-1:0] angle_next;
    logic [ACCUMULATOR_W-1:0] start_base;
    logic [ACCUMULATOR_W-1:0] start_offset;
    logic [ACCUMULATOR_W-1:0] start_sum;
    logic [ACCUMULATOR_W-1:0] start_carry;
    logic [ACCUMULATOR_W-1:0] level_sum;
    logic [ACCUMULATOR_W-1:0] level_carry;
    logic [ACCUMULATOR_W-1:0] start_angle;

    assign written = write && (travel_axis_q == AXIS_W'(unsigned'(n)));

    // advance by the speed and the offset difference
    assign advance_a = angle_q[n];
    assign advance_b = ACCUMULATOR_W'(omega_q[n]);
    assign advance_c = {offset_step_q[n], 8'd0};
    assign advance_sum = advance_a ^ advance_b ^ advance_c;
    assign advance_carry = ((advance_a & advance_b) | (advance_a & advance_c) |
        (advance_b & advance_c)) << 1;

    sid_prefix_adder #(
        .WIDTH(ACCUMULATOR_W)
    ) u_advance (
        .a_i(advance_sum),
        .b_i(advance_carry),
        .carry_i(1'b0),
        .sum_o(angle_next)
    );

    // angle of cycle u + 4, four rows to two in two carry-save levels
    assign start_base = {travel_base_q, 8'd0};
    assign start_offset = {offset_seen_q[n], 8'd0};
    assign level_sum = travel_sum_q ^ travel_carry_q ^ start_base;
    assign level_carry = ((travel_sum_q & travel_carry_q) | (travel_sum_q & start_base) |
        (travel_carry_q & start_base)) << 1;
    assign start_sum = level_sum ^ level_carry ^ start_offset;
    assign start_carry = ((level_sum & level_carry) | (level_sum & start_offset) |
        (level_carry & start_offset)) << 1;

    sid_prefix_adder #(
        .WIDTH(ACCUMULATOR_W)
    ) u_start (
        .a_i(start_sum),
        .b_i(start_carry),
        .carry_i(1'b0),
        .sum_o(start_angle)
    );

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        offset_seen_q[n] <= '0;
        offset_step_q[n] <= '0;
      end else begin
        offset_seen_q[n] <= offset_i[n];
        offset_step_q[n] <= offset_i[n] - offset_seen_q[n];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        angle_q[n] <= '0;
        omega_q[n] <= '0;
        taken_q[n] <= 1'b0;
      end else if (clear[n]) begin
        angle_q[n] <= {offset_seen_q[n], 8'd0};
        omega_q[n] <= '0;
        taken_q[n] <= 1'b0;
      end else if (written) begin
        angle_q[n] <= start_angle;
        omega_q[n] <= travel_speed_q;
        taken_q[n] <= 1'b1;
      end else begin
        angle_q[n] <= angle_next;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        valid_q[n] <= 1'b0;
      end else begin
        valid_q[n] <= !source_i[n] || (res.angle_valid[select_i[n]] && on_i[select_i[n]] &&
            (pole_pairs_i[n] != '0) && (taken_q[n] || written) && !clear[n]);
      end
    end

    assign theta_o[n] = angle_q[n][ACCUMULATOR_W-1-:ANGLE_W];
    assign angle_o[n] = angle_q[n];
    assign fault_o[n] = res.fault[select_i[n]] && on_i[select_i[n]];
  end

  assign omega_o = omega_q;
  assign valid_o = valid_q;
  assign taken_o = taken_q;

endmodule
