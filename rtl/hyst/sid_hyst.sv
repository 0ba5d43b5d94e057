module sid_hyst
  import sid_pkg::*;
#(
    parameter int AXIS = 0
) (
    input logic clk_i,
    input logic rst_ni,
    sid_cfg_if.hyst cfg,
    sid_comp_if.hyst comp,
    sid_vref_if.hyst vref,
    sid_event_if.hyst events,
    sid_switch_if.hyst sw,
    sid_trip_if.unit trip
);

  localparam int SUM_ALPHA_W = COMP_W + 2;
  localparam int SUM_BETA_W = COMP_W + 1;
  localparam int PRODUCT_W = 32;
  localparam int CURRENT_W = 16;
  localparam int ERROR_W = HYST_REF_W + 1;
  localparam int BAND_W = 16;
  localparam int ROUND_SHIFT = 16;

  // 1/3 and 1/sqrt(3) with 16 fraction bits
  localparam logic signed [17:0] THIRD = 18'sd21845;
  localparam logic signed [17:0] INV_SQRT3 = 18'sd37837;

  typedef logic signed [CURRENT_W-1:0] current_t;
  typedef logic signed [ERROR_W-1:0] error_t;

  localparam error_t ERROR_ZERO = '0;
  localparam error_t STATUS_HIGH = 32767;
  localparam error_t STATUS_LOW = -32768;

  // active parameters
  // only the law of the mode word is used here
  /* verilator lint_off UNUSEDSIGNAL */
  sid_prm_mode_t mode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic law_hyst;
  logic [BAND_W-1:0] band_alpha;
  logic [BAND_W-1:0] band_beta;
  logic [15:0] dwell;
  logic [15:0] rate_period;
  logic [7:0] burst;

  assign mode = sid_prm_mode_t'(cfg.prm[AXIS][PRM_MODE]);
  assign law_hyst = mode.law == LAW_HYST_VAR || mode.law == LAW_HYST_LIM;
  assign band_alpha = cfg.prm[AXIS][PRM_HYST_BAND][15:0];
  assign band_beta = cfg.prm[AXIS][PRM_HYST_BAND][31:16];
  assign dwell = cfg.prm[AXIS][PRM_HYST_DWELL][15:0];
  assign rate_period = cfg.prm[AXIS][PRM_HYST_RATE][15:0];
  assign burst = cfg.prm[AXIS][PRM_HYST_RATE][23:16];

  // arming
  logic armed_q;
  logic limited_q;
  logic limited;
  logic arm;
  logic disarm;

  assign arm = vref.valid[AXIS] && (vref.law[AXIS] == LAW_HYST_VAR ||
      vref.law[AXIS] == LAW_HYST_LIM);
  assign disarm = trip.override[AXIS] || (!law_hyst && !sw.hyst_active[AXIS]);

  // the form follows the active law at once and holds while the law is PI or deadbeat
  assign limited = law_hyst ? mode.law == LAW_HYST_LIM : limited_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      limited_q <= 1'b0;
    end else begin
      armed_q   <= !disarm && (armed_q || arm);
      limited_q <= limited;
    end
  end

  // reference register
  sid_hyst_ref_t ref_alpha_q;
  sid_hyst_ref_t ref_beta_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_alpha_q <= '0;
      ref_beta_q  <= '0;
    end else if (arm) begin
      ref_alpha_q <= vref.i_alpha_ref[AXIS];
      ref_beta_q  <= vref.i_beta_ref[AXIS];
    end
  end

  // clarke sums
  logic valid1_q;
  logic signed [SUM_ALPHA_W-1:0] sum_alpha1_q;
  logic signed [SUM_BETA_W-1:0] sum_beta1_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      sum_alpha1_q <= '0;
      sum_beta1_q <= '0;
    end else begin
      valid1_q <= comp.valid[AXIS];
      if (comp.valid[AXIS]) begin
        sum_alpha1_q <= (SUM_ALPHA_W'(comp.value[AXIS][0]) <<< 1) -
            SUM_ALPHA_W'(comp.value[AXIS][1]) - SUM_ALPHA_W'(comp.value[AXIS][2]);
        sum_beta1_q <= SUM_BETA_W'(comp.value[AXIS][1]) - SUM_BETA_W'(comp.value[AXIS][2]);
      end
    end
  end

  // constant products in two parts, joined with the rounding in the next stage
  localparam int PART_W = 28;
  localparam int SPLIT = 8;
  localparam logic signed [SPLIT:0] THIRD_LOW = {1'b0, THIRD[SPLIT-1:0]};
  localparam logic signed [17-SPLIT:0] THIRD_HIGH = THIRD[17:SPLIT];
  localparam logic signed [SPLIT:0] INV_SQRT3_LOW = {1'b0, INV_SQRT3[SPLIT-1:0]};
  localparam logic signed [17-SPLIT:0] INV_SQRT3_HIGH = INV_SQRT3[17:SPLIT];

  logic valid2_q;
  logic signed [PART_W-1:0] part_alpha_low2_q;
  logic signed [PART_W-1:0] part_alpha_high2_q;
  logic signed [PART_W-1:0] part_beta_low2_q;
  logic signed [PART_W-1:0] part_beta_high2_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
      part_alpha_low2_q <= '0;
      part_alpha_high2_q <= '0;
      part_beta_low2_q <= '0;
      part_beta_high2_q <= '0;
    end else begin
      valid2_q <= valid1_q;
      if (valid1_q) begin
        part_alpha_low2_q <= PART_W'(sum_alpha1_q * THIRD_LOW);
        part_alpha_high2_q <= PART_W'(sum_alpha1_q * THIRD_HIGH);
        part_beta_low2_q <= PART_W'(sum_beta1_q * INV_SQRT3_LOW);
        part_beta_high2_q <= PART_W'(sum_beta1_q * INV_SQRT3_HIGH);
      end
    end
  end

  // rounded currents
  logic valid3_q;
  current_t current_alpha3_q;
  current_t current_beta3_q;
  // the low half is rounded away
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PRODUCT_W-1:0] round_alpha;
  logic signed [PRODUCT_W-1:0] round_beta;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic signed [PRODUCT_W-1:0] ROUND_HALF = 1 <<< (ROUND_SHIFT - 1);

  assign round_alpha = PRODUCT_W'(part_alpha_low2_q) + (PRODUCT_W'(part_alpha_high2_q) <<< SPLIT) +
      ROUND_HALF;
  assign round_beta = PRODUCT_W'(part_beta_low2_q) + (PRODUCT_W'(part_beta_high2_q) <<< SPLIT) +
      ROUND_HALF;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
      current_alpha3_q <= '0;
      current_beta3_q <= '0;
    end else begin
      valid3_q <= valid2_q;
      if (valid2_q) begin
        current_alpha3_q <= round_alpha[PRODUCT_W-1:ROUND_SHIFT];
        current_beta3_q  <= round_beta[PRODUCT_W-1:ROUND_SHIFT];
      end
    end
  end

  // errors against the reference of this cycle
  logic   valid4_q;
  logic   counted4_q;
  error_t error_alpha4_q;
  error_t error_beta4_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
      counted4_q <= 1'b0;
      error_alpha4_q <= '0;
      error_beta4_q <= '0;
    end else begin
      valid4_q   <= valid3_q;
      counted4_q <= valid3_q && armed_q;
      if (valid3_q) begin
        error_alpha4_q <= ERROR_W'(ref_alpha_q) - ERROR_W'(current_alpha3_q);
        error_beta4_q  <= ERROR_W'(ref_beta_q) - ERROR_W'(current_beta3_q);
      end
    end
  end

  // three-level comparators and selection
  sid_hyst_level_e level_alpha_q;
  sid_hyst_level_e level_beta_q;
  logic select_q;
  logic candidate_q;
  logic fresh_q;
  sid_hyst_level_e level_alpha_d;
  sid_hyst_level_e level_beta_d;
  logic select_d;
  logic write_candidate;

  function automatic sid_hyst_level_e compare_level(
      input error_t error, input logic [BAND_W-1:0] band, input sid_hyst_level_e previous);
    error_t band_wide;
    band_wide = ERROR_W'(band);
    if (error > band_wide) begin
      return LEVEL_POS;
    end else if (error < -band_wide) begin
      return LEVEL_NEG;
    end else if (previous == LEVEL_POS && error > ERROR_ZERO) begin
      return LEVEL_POS;
    end else if (previous == LEVEL_NEG && error < ERROR_ZERO) begin
      return LEVEL_NEG;
    end
    return LEVEL_ZERO;
  endfunction

  assign level_alpha_d = compare_level(error_alpha4_q, limited ? '0 : band_alpha, level_alpha_q);
  assign level_beta_d = compare_level(error_beta4_q, limited ? '0 : band_beta, level_beta_q);
  assign select_d = error_alpha4_q != ERROR_ZERO && error_beta4_q != ERROR_ZERO &&
      error_alpha4_q[ERROR_W-1] == error_beta4_q[ERROR_W-1];
  assign write_candidate = counted4_q && armed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      level_alpha_q <= LEVEL_ZERO;
      level_beta_q <= LEVEL_ZERO;
      select_q <= 1'b0;
      candidate_q <= 1'b0;
      fresh_q <= 1'b0;
    end else if (disarm) begin
      level_alpha_q <= LEVEL_ZERO;
      level_beta_q <= LEVEL_ZERO;
      select_q <= 1'b0;
      candidate_q <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= write_candidate;
      if (write_candidate) begin
        level_alpha_q <= level_alpha_d;
        level_beta_q <= level_beta_d;
        select_q <= select_d;
        candidate_q <= 1'b1;
      end
    end
  end

  // switching state under dwell and rate limits
  logic [NUM_LEGS-1:0] state;
  logic [7:0] tokens;
  logic [15:0] changes;
  logic [15:0] held;

  sid_hyst_limit u_limit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .armed_i(armed_q),
      .disarm_i(disarm),
      .candidate_i(candidate_q),
      .fresh_i(fresh_q),
      .limited_i(limited),
      .sample_event_i(events.sample_event[AXIS]),
      .level_alpha_i(level_alpha_q),
      .level_beta_i(level_beta_q),
      .select_i(select_q),
      .dwell_i(dwell),
      .rate_period_i(rate_period),
      .burst_i(burst),
      .state_o(state),
      .tokens_o(tokens),
      .changes_o(changes),
      .held_o(held)
  );

  // status
  current_t error_alpha_status_q;
  current_t error_beta_status_q;

  function automatic current_t saturate(input error_t value);
    if (value > STATUS_HIGH) begin
      return current_t'(STATUS_HIGH);
    end else if (value < STATUS_LOW) begin
      return current_t'(STATUS_LOW);
    end
    return current_t'(value);
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      error_alpha_status_q <= '0;
      error_beta_status_q  <= '0;
    end else if (valid4_q) begin
      error_alpha_status_q <= saturate(error_alpha4_q);
      error_beta_status_q  <= saturate(error_beta4_q);
    end
  end

  assign sw.valid[AXIS] = armed_q;
  assign sw.state[AXIS] = state;

  assign cfg.hyst_status[AXIS][0] = {
    8'd0,
    tokens,
    3'd0,
    select_q,
    level_beta_q,
    level_alpha_q,
    2'd0,
    candidate_q,
    limited,
    armed_q,
    state
  };
  assign cfg.hyst_status[AXIS][1] = {current_beta3_q, current_alpha3_q};
  assign cfg.hyst_status[AXIS][2] = WIDE_W'(ref_alpha_q);
  assign cfg.hyst_status[AXIS][3] = WIDE_W'(ref_beta_q);
  assign cfg.hyst_status[AXIS][4] = {error_beta_status_q, error_alpha_status_q};
  assign cfg.hyst_status[AXIS][5] = {held, changes};
  assign cfg.hyst_status[AXIS][6] = '0;
  assign cfg.hyst_status[AXIS][7] = '0;

endmodule
