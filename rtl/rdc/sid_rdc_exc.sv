module sid_rdc_exc
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_RES-1:0] res_on_i,
    input logic tick_i,
    input logic [DIV_W-1:0] div_i,
    input logic [RES_AMPL_W-1:0] ampl_i,
    input logic [RES_PERIOD_W-1:0] period_i,
    input logic [RES_PERIOD_W-1:0] period_shadow_i,
    input sid_word_t set_i[NUM_RES],
    input sid_word_t set_shadow_i[NUM_RES],
    input logic commit_pending_i,
    output logic apply_o,
    output logic running_o,
    output logic [31:0] time_o,
    output logic [NUM_RES-1:0] mark_o,
    output logic [31:0] mark_stamp_o[NUM_RES],
    output logic [NUM_RES-1:0] mark_positive_o,
    output logic exc_o,
    output logic exc_en_o
);

  // quarter-wave table and phase index
  localparam int SINE_POINTS = 512;
  localparam int SINE_ADDR_W = 10;
  localparam int SINE_W = 16;
  localparam int INDEX_W = 11;
  localparam int QUADRANT_ODD = INDEX_W - 2;
  localparam int HALF_NEGATIVE = INDEX_W - 1;
  localparam logic [RES_PERIOD_W-1:0] TURN_STEPS = RES_PERIOD_W'(4 * SINE_POINTS);

  // The phase index runs LEAD cycles ahead of X to cover the table, the two multiply stages and the
  // rounding stage.
  localparam int LEAD = 4;
  localparam logic [RES_PERIOD_W-1:0] START_OFFSET = RES_PERIOD_W'(LEAD * 4 * SINE_POINTS);
  localparam logic [RES_PERIOD_W-1:0] PEAK_OFFSET_EVEN = RES_PERIOD_W'(LEAD * 4 * SINE_POINTS);
  localparam logic [RES_PERIOD_W-1:0] PEAK_OFFSET_ODD =
      RES_PERIOD_W'(LEAD * 4 * SINE_POINTS - 2 * SINE_POINTS);

  // excitation value and modulator, full scale 2^15
  localparam int VALUE_W = 16;
  localparam int PRODUCT_W = SINE_W + RES_AMPL_W;
  localparam int ROUND_W = PRODUCT_W + 1;
  localparam logic [RES_AMPL_W-1:0] AMPL_MAX = 16'h6666;
  localparam int INTEGRATOR_W = 21;
  localparam int STEP_W = VALUE_W + 1;

  // stamps and marks
  localparam int DIV3_W = DIV_W + 2;
  localparam int GROUP_PRODUCT_W = OSR_W + DIV3_W;
  localparam int MARK_COUNT_W = GROUP_PRODUCT_W - 1;
  localparam int MARK_PIPE = 3;

  typedef logic signed [INTEGRATOR_W-1:0] integrator_t;
  typedef logic signed [INTEGRATOR_W+1:0] integrator_sum_t;

  localparam integrator_t INTEGRATOR_MAX = {1'b0, {(INTEGRATOR_W - 1) {1'b1}}};
  localparam integrator_t INTEGRATOR_MIN = -INTEGRATOR_MAX;

  logic any_on;
  logic running_q;
  logic [31:0] time_q;

  assign any_on = |res_on_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      time_q <= '0;
    end else begin
      running_q <= any_on;
      time_q <= time_q + 1'b1;
    end
  end

  // phase counter and peaks
  logic [RES_PERIOD_W-1:0] x_q;
  logic [RES_PERIOD_W-1:0] positive_x_q;
  logic [RES_PERIOD_W-1:0] negative_x_q;
  logic [RES_PERIOD_W-1:0] last_q;
  logic [RES_PERIOD_W-1:0] threshold_q;
  logic [RES_PERIOD_W-1:0] period_next;
  logic peak_positive;
  logic peak_negative;
  logic peak_stamp;
  logic wrap;
  logic apply;
  logic apply_q;

  assign peak_positive = running_q && (x_q == positive_x_q);
  assign peak_negative = running_q && (x_q == negative_x_q);
  assign wrap = x_q == last_q;

  // The cycle after an apply has X = floor(P/4) of the new period. It is the positive peak of the
  // new set, so the apply cycle itself takes no stamp and the peaks stay half a period apart.
  assign apply = peak_positive && commit_pending_i && !apply_q;
  assign peak_stamp = (peak_positive && !apply) || peak_negative;
  assign period_next = apply ? period_shadow_i : period_i;

  always_ff @(posedge clk_i) begin
    positive_x_q <= period_next >> 2;
    negative_x_q <= (period_next >> 2) + (period_next >> 1);
    last_q <= period_next - 1'b1;
    threshold_q <= period_next - TURN_STEPS;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      apply_q <= 1'b0;
    end else begin
      apply_q <= apply;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !running_q) begin
      x_q <= '0;
    end else if (apply) begin
      x_q <= period_shadow_i >> 2;
    end else if (wrap) begin
      x_q <= '0;
    end else begin
      x_q <= x_q + 1'b1;
    end
  end

  // phase index, floor((4 x 512 x (X + LEAD) + floor(P/2)) / P) by remainder steps
  logic [INDEX_W-1:0] index_q;
  logic [SINE_ADDR_W-1:0] addr_q;
  logic [RES_PERIOD_W-1:0] rem_q;
  logic [RES_PERIOD_W-1:0] start_rem;
  logic [RES_PERIOD_W-1:0] apply_rem;
  logic index_step;

  // The start value comes from the live period, because the registered copies are stale in the
  // first cycle after the clock has been gated off.
  assign index_step = rem_q >= threshold_q;
  assign start_rem = (period_i >> 1) + START_OFFSET;
  assign apply_rem = (period_shadow_i >> 1) +
      (period_shadow_i[1] ? PEAK_OFFSET_ODD : PEAK_OFFSET_EVEN);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !running_q || (wrap && !apply)) begin
      index_q <= '0;
      addr_q  <= '0;
      rem_q   <= start_rem;
    end else if (apply) begin
      index_q <= INDEX_W'(SINE_POINTS);
      addr_q  <= SINE_ADDR_W'(SINE_POINTS);
      rem_q   <= apply_rem;
    end else if (index_step) begin
      index_q <= index_q + 1'b1;
      addr_q  <= index_q[QUADRANT_ODD] ? addr_q - 1'b1 : addr_q + 1'b1;
      rem_q   <= rem_q - threshold_q;
    end else begin
      rem_q <= rem_q + TURN_STEPS;
    end
  end

  // table, amplitude and rounding stages
  logic [SINE_W-1:0] sine;
  logic [SINE_W-1:0] magnitude_q;
  logic [PRODUCT_W-1:0] product_q;
  logic [RES_AMPL_W-1:0] ampl_q;
  logic [2:0] negative_pipe_q;
  logic negative;
  logic signed [ROUND_W-1:0] flipped;
  logic signed [ROUND_W-1:0] rounded;
  logic signed [VALUE_W-1:0] value_q;

  sid_rdc_sine u_sine (
      .addr_i (addr_q),
      .value_o(sine)
  );

  // -p rounds as (~p + 1 + half), so one adder serves both signs
  assign negative = negative_pipe_q[2];
  assign flipped  = {negative, product_q ^ {PRODUCT_W{negative}}};
  assign rounded  = flipped + ROUND_W'(negative) + ROUND_W'(1 << (SINE_W - 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ampl_q <= '0;
    end else begin
      ampl_q <= (ampl_i > AMPL_MAX) ? AMPL_MAX : ampl_i;
    end
  end

  // The first multiply stage leaves the product as a sum and a carry word: one row per amplitude
  // bit, reduced by full adders in six levels, because a written multiply came out too deep.
  typedef logic [PRODUCT_W-1:0] row_t;

  function automatic row_t save_sum(input row_t x, input row_t y, input row_t z);
    return x ^ y ^ z;
  endfunction

  function automatic row_t save_carry(input row_t x, input row_t y, input row_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  row_t row[RES_AMPL_W];
  row_t level1[11];
  row_t level2[8];
  row_t level3[6];
  row_t level4[4];
  row_t level5[3];
  row_t level6[2];
  row_t partial_sum_q;
  row_t partial_carry_q;

  always_comb begin
    for (int j = 0; j < RES_AMPL_W; j++) begin
      row[j] = (PRODUCT_W'(magnitude_q) & {PRODUCT_W{ampl_q[j]}}) << j;
    end

    for (int g = 0; g < 5; g++) begin
      level1[2*g]   = save_sum(row[3*g], row[3*g+1], row[3*g+2]);
      level1[2*g+1] = save_carry(row[3*g], row[3*g+1], row[3*g+2]);
    end
    level1[10] = row[15];

    for (int g = 0; g < 3; g++) begin
      level2[2*g]   = save_sum(level1[3*g], level1[3*g+1], level1[3*g+2]);
      level2[2*g+1] = save_carry(level1[3*g], level1[3*g+1], level1[3*g+2]);
    end
    level2[6] = level1[9];
    level2[7] = level1[10];

    for (int g = 0; g < 2; g++) begin
      level3[2*g]   = save_sum(level2[3*g], level2[3*g+1], level2[3*g+2]);
      level3[2*g+1] = save_carry(level2[3*g], level2[3*g+1], level2[3*g+2]);
    end
    level3[4] = level2[6];
    level3[5] = level2[7];

    for (int g = 0; g < 2; g++) begin
      level4[2*g]   = save_sum(level3[3*g], level3[3*g+1], level3[3*g+2]);
      level4[2*g+1] = save_carry(level3[3*g], level3[3*g+1], level3[3*g+2]);
    end

    level5[0] = save_sum(level4[0], level4[1], level4[2]);
    level5[1] = save_carry(level4[0], level4[1], level4[2]);
    level5[2] = level4[3];

    level6[0] = save_sum(level5[0], level5[1], level5[2]);
    level6[1] = save_carry(level5[0], level5[1], level5[2]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !running_q) begin
      magnitude_q <= '0;
      partial_sum_q <= '0;
      partial_carry_q <= '0;
      product_q <= '0;
      value_q <= '0;
      negative_pipe_q <= '0;
    end else begin
      magnitude_q <= sine;
      partial_sum_q <= level6[0];
      partial_carry_q <= level6[1];
      product_q <= partial_sum_q + partial_carry_q;
      value_q <= VALUE_W'(rounded >>> SINE_W);
      negative_pipe_q <= {negative_pipe_q[1:0], index_q[HALF_NEGATIVE]};
    end
  end

  // second-order modulator, one bit per tick
  integrator_t x1_q;
  integrator_t x2_q;
  logic exc_q;
  logic tick_d_q;
  logic bit_next;
  logic signed [STEP_W-1:0] x1_step;
  logic signed [STEP_W-1:0] x2_step;
  integrator_sum_t x1_sum;
  integrator_sum_t x2_sum;

  // the states stay far inside the range at the clamp, the limits only keep a fault from wrapping
  function automatic integrator_t saturate(input integrator_sum_t sum);
    if (sum > integrator_sum_t'(INTEGRATOR_MAX)) return INTEGRATOR_MAX;
    if (sum < integrator_sum_t'(INTEGRATOR_MIN)) return INTEGRATOR_MIN;
    return integrator_t'(sum);
  endfunction

  // v - y as a 17-bit number: the feedback of +-2^15 only changes the top bits of v
  assign bit_next = !x2_q[INTEGRATOR_W-1];
  assign x1_step  = {bit_next, !value_q[VALUE_W-1], value_q[VALUE_W-2:0]};
  assign x2_step  = exc_q ? -STEP_W'(1 << (VALUE_W - 1)) : STEP_W'(1 << (VALUE_W - 1));
  assign x1_sum   = integrator_sum_t'(x1_q) + integrator_sum_t'(x1_step);
  assign x2_sum   = integrator_sum_t'(x2_q) + integrator_sum_t'(x1_q) + integrator_sum_t'(x2_step);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !any_on) begin
      x1_q <= '0;
      x2_q <= '0;
      exc_q <= 1'b0;
      tick_d_q <= 1'b0;
    end else begin
      tick_d_q <= tick_i && running_q;
      if (tick_i && running_q) begin
        exc_q <= bit_next;
        x1_q  <= saturate(x1_sum);
      end
      if (tick_d_q) begin
        x2_q <= saturate(x2_sum);
      end
    end
  end

  // stamps at peak + D and marks at stamp + floor(3 x OSR x DIV / 2), per resolver
  logic [NUM_RES-1:0] mark;

  for (genvar r = 0; r < NUM_RES; r++) begin : g_res
    logic [RES_DELAY_W-1:0] delay;
    logic [OSR_W-1:0] osr;
    logic delay_active_q;
    logic [RES_DELAY_W-1:0] delay_count_q;
    logic delay_positive_q;
    logic stamp_fire;
    logic stamp_positive;
    logic stamp_take;
    logic [1:0] group_stage_q;
    logic [OSR_W-1:0] group_osr_q;
    logic [DIV3_W-1:0] group_div3_q;
    logic [GROUP_PRODUCT_W-1:0] group_product_q;
    logic mark_active_q;
    logic [MARK_COUNT_W-1:0] mark_count_q;
    logic [MARK_COUNT_W-1:0] group_half;
    logic [31:0] stamp_q;
    logic positive_q;

    assign delay = set_i[r][RES_SET_DELAY_LSB+:RES_DELAY_W];
    assign osr = set_i[r][RES_SET_OSR_LSB+:OSR_W];

    assign stamp_fire = res_on_i[r] && ((peak_stamp && (delay == '0)) ||
                                        (delay_active_q && (delay_count_q == RES_DELAY_W'(1))));
    assign stamp_positive = delay_active_q ? delay_positive_q : peak_positive;
    assign mark[r] = res_on_i[r] && mark_active_q && (mark_count_q == '0);

    // A stamp whose predecessor's mark is still due is skipped. Only an apply that shortens D
    // with a long group delay can bring that about, and the older mark keeps its timing.
    assign stamp_take = stamp_fire && (group_stage_q == '0) && (!mark_active_q || mark[r]);

    assign group_half = MARK_COUNT_W'(group_product_q >> 1);

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !res_on_i[r]) begin
        delay_active_q <= 1'b0;
        delay_count_q <= '0;
        delay_positive_q <= 1'b0;
      end else if (peak_stamp && (delay != '0)) begin
        delay_active_q <= 1'b1;
        delay_count_q <= delay;
        delay_positive_q <= peak_positive;
      end else if (delay_active_q) begin
        delay_active_q <= delay_count_q != RES_DELAY_W'(1);
        delay_count_q  <= delay_count_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !res_on_i[r]) begin
        group_stage_q <= '0;
      end else begin
        group_stage_q <= {group_stage_q[0], stamp_take};
      end
    end

    always_ff @(posedge clk_i) begin
      if (stamp_take) begin
        stamp_q <= time_q;
        positive_q <= stamp_positive;
        group_osr_q <= osr;
        group_div3_q <= DIV3_W'(div_i) + DIV3_W'({div_i, 1'b0});
      end
      if (group_stage_q[0]) begin
        group_product_q <= group_osr_q * group_div3_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !res_on_i[r]) begin
        mark_active_q <= 1'b0;
        mark_count_q  <= '0;
      end else if (group_stage_q[1]) begin
        mark_active_q <= 1'b1;
        mark_count_q <= (group_half > MARK_COUNT_W'(MARK_PIPE)) ?
            group_half - MARK_COUNT_W'(MARK_PIPE) : '0;
      end else if (mark_active_q) begin
        mark_active_q <= mark_count_q != '0;
        mark_count_q  <= mark_count_q - 1'b1;
      end
    end

    assign mark_stamp_o[r] = stamp_q;
    assign mark_positive_o[r] = positive_q;
  end

  // the new set is active from the cycle after the apply, before its first stamp
  logic unused_set_shadow;

  always_comb begin
    unused_set_shadow = 1'b0;
    for (int r = 0; r < NUM_RES; r++) begin
      unused_set_shadow = unused_set_shadow ^ (^set_shadow_i[r]);
    end
  end

  assign apply_o = apply;
  assign running_o = running_q;
  assign time_o = time_q;
  assign mark_o = mark;
  assign exc_o = exc_q;
  assign exc_en_o = running_q;

endmodule
