module sid_rdc_engine
  import sid_pkg::*;
#(
    parameter int LAST_STEP = 30,
    localparam int STEP_W = $clog2(LAST_STEP + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // job from the service
    input logic job_busy_i,
    input logic [STEP_W-1:0] job_step_i,
    input logic [RDC_SRC_W-1:0] job_src_i,
    input logic [31:0] job_stamp_i,
    input logic job_positive_i,
    input logic [1:0] job_rail_i,
    input logic [31:0] time_i,

    // samples, words and per-source state
    input sid_sample_t data_sin_i[NUM_RES],
    input sid_sample_t data_cos_i[NUM_RES],
    input sid_sample_t obs_sin_i,
    input sid_sample_t obs_cos_i,
    input sid_word_t res_cfg_i[NUM_RES][RES_CFG_WORDS],
    input sid_word_t obs_cfg_i[NUM_OBS][RES_CFG_WORDS],
    input sid_angle_t theta_i[NUM_SRC],
    input sid_omega_t omega_i[NUM_SRC],
    input logic [31:0] last_stamp_i[NUM_SRC],
    input logic [NUM_SRC-1:0] stale_i,
    input logic [NUM_SRC-1:0] first_i,
    input logic [NUM_SRC-1:0] restart_i,
    input logic [NUM_RES-1:0] pair_open_i,
    input sid_sample_t pair_sin_i[NUM_RES],
    input sid_sample_t pair_cos_i[NUM_RES],

    // results, valid in the last step
    output sid_angle_t theta_o,
    output sid_omega_t omega_o,
    output sid_angle_t psi_o,
    output logic [SAMPLE_W-1:0] mag_o,
    output sid_wide_t error_o,
    output logic [RES_FAULT_W-1:0] fail_o,
    output logic track_over_o,
    output logic dc_check_o,
    output sid_word_t dc_o,
    output logic [RES_AGE_W-1:0] age_o,
    output sid_sample_t sin_o,
    output sid_sample_t cos_o
);

  localparam int DT_W = 24;
  localparam logic [RDC_SRC_W-1:0] LAST_SRC = RDC_SRC_W'(NUM_SRC - 1);
  localparam int SUM_W = SAMPLE_W + 1;
  localparam int DC_ST_W = 16;
  localparam int SPEED_CMP_W = OMEGA_W + 2;
  localparam logic signed [OMEGA_W:0] OMEGA_MAX = (1 <<< (OMEGA_W - 1)) - 1;
  localparam logic [STEP_W-1:0] STEP_SNAPSHOT = 0;
  localparam logic [STEP_W-1:0] STEP_LOAD = 1;
  localparam logic [STEP_W-1:0] STEP_DT = 2;
  localparam logic [STEP_W-1:0] STEP_MUL_DT_LOW = 3;
  localparam logic [STEP_W-1:0] STEP_MUL_DT_HIGH = 4;
  localparam logic [STEP_W-1:0] STEP_ADVANCE_LOW = 6;
  localparam logic [STEP_W-1:0] STEP_ADVANCE = 7;
  localparam logic [STEP_W-1:0] STEP_PREDICT = 8;
  localparam logic [STEP_W-1:0] STEP_ERROR = 22;
  localparam logic [STEP_W-1:0] STEP_MUL_KP = 23;
  localparam logic [STEP_W-1:0] STEP_MUL_KI = 24;
  localparam logic [STEP_W-1:0] STEP_MAGNITUDE = 25;
  localparam logic [STEP_W-1:0] STEP_SHIFT_KP = 26;
  localparam logic [STEP_W-1:0] STEP_SHIFT_KI = 27;
  localparam logic [STEP_W-1:0] STEP_SPEED_SUM = 28;
  localparam logic [STEP_W-1:0] STEP_SATURATE = 29;

  logic [STEP_W-1:0] step;

  assign step = job_busy_i ? job_step_i : '1;

  // snapshot of the source's sample, state and words; an observer entry has no peak pair, rail
  // or DC level
  logic job_obs;
  logic [RES_W-1:0] job_res;
  logic [AXIS_W-1:0] job_slot;
  sid_word_t job_cfg[RES_CFG_WORDS];

  assign job_obs  = job_src_i >= RDC_SRC_W'(NUM_RES);
  assign job_res  = job_src_i[RES_W-1:0];
  assign job_slot = AXIS_W'(job_src_i - RDC_SRC_W'(NUM_RES));

  always_comb begin
    for (int w = 0; w < RES_CFG_WORDS; w++) begin
      job_cfg[w] = job_obs ? obs_cfg_i[job_slot][w] : res_cfg_i[job_res][w];
    end
  end

  sid_sample_t sin_q;
  sid_sample_t cos_q;
  sid_angle_t theta_q;
  sid_omega_t omega_q;
  logic stale_q;
  logic first_q;
  logic pair_open_q;
  sid_sample_t pair_sin_q;
  sid_sample_t pair_cos_q;
  logic [20:0] kp_q;
  logic [20:0] ki_q;
  sid_word_t mag_word_q;
  sid_word_t dc_word_q;
  logic [15:0] error_limit_q;
  sid_word_t speed_max_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sin_q <= '0;
      cos_q <= '0;
      pair_open_q <= 1'b0;
      pair_sin_q <= '0;
      pair_cos_q <= '0;
      kp_q <= '0;
      ki_q <= '0;
      mag_word_q <= '0;
      dc_word_q <= '0;
      error_limit_q <= '0;
      speed_max_q <= '0;
    end else if (step == STEP_SNAPSHOT) begin
      sin_q <= job_obs ? obs_sin_i : data_sin_i[job_res];
      cos_q <= job_obs ? obs_cos_i : data_cos_i[job_res];
      pair_open_q <= !job_obs && pair_open_i[job_res];
      pair_sin_q <= pair_sin_i[job_res];
      pair_cos_q <= pair_cos_i[job_res];
      kp_q <= job_cfg[RES_CFG_KP][20:0];
      ki_q <= job_cfg[RES_CFG_KI][20:0];
      mag_word_q <= job_cfg[RES_CFG_MAG];
      dc_word_q <= job_obs ? '0 : job_cfg[RES_CFG_DC];
      error_limit_q <= job_cfg[RES_CFG_TRACK][15:0];
      speed_max_q <= job_cfg[RES_CFG_SPEED];
    end
  end

  // The tracking state is taken a cycle later than the sample. A job can start in the last cycle
  // of a job of the same observer slot, whose update reaches the slot only at the end of the step 0
  // cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      theta_q <= '0;
      omega_q <= '0;
      stale_q <= 1'b0;
      first_q <= 1'b0;
    end else if (step == STEP_LOAD) begin
      if (job_src_i <= LAST_SRC) begin
        theta_q <= theta_i[job_src_i];
        omega_q <= omega_i[job_src_i];
        stale_q <= stale_i[job_src_i];
        first_q <= first_i[job_src_i] || restart_i[job_src_i];
      end
    end else if (job_busy_i && ((job_src_i <= LAST_SRC) && restart_i[job_src_i])) begin
      // a channel fault during the job restarts the loop, so this update initializes it
      first_q <= 1'b1;
    end
  end

  // vectoring
  sid_angle_t psi;
  logic [SAMPLE_W+1:0] length;
  logic [15:0] inv_gain;

  sid_rdc_cordic u_cordic (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .load_i(step == STEP_LOAD),
      .sin_i(sin_q),
      .cos_i(cos_q),
      .negate_i(!job_positive_i),
      .psi_o(psi),
      .length_o(length),
      .inv_gain_o(inv_gain)
  );

  // multiplier, a product three cycles after its operands are chosen
  logic signed [31:0] mul_a;
  logic [15:0] mul_b;
  logic signed [31:0] mul_a_q;
  logic [15:0] mul_b_q;
  logic signed [47:0] product;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mul_a_q <= '0;
      mul_b_q <= '0;
    end else begin
      mul_a_q <= mul_a;
      mul_b_q <= mul_b;
    end
  end

  sid_rdc_mul u_mul (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(mul_a_q),
      .b_i(mul_b_q),
      .product_o(product)
  );

  logic [31:0] last_used_q;
  logic [31:0] dt_raw;
  logic [DT_W-1:0] dt_q;
  sid_wide_t error_q;

  always_comb begin
    mul_a = omega_q;
    mul_b = '0;
    unique case (step)
      STEP_MUL_DT_LOW: begin
        mul_b = dt_q[15:0];
      end
      STEP_MUL_DT_HIGH: begin
        mul_b = 16'(dt_q[DT_W-1:16]);
      end
      STEP_ERROR: begin
        mul_a = 32'(length);
        mul_b = inv_gain;
      end
      STEP_MUL_KP: begin
        mul_a = error_q;
        mul_b = kp_q[15:0];
      end
      STEP_MUL_KI: begin
        mul_a = error_q;
        mul_b = ki_q[15:0];
      end
      default: begin
      end
    endcase
  end

  assign dt_raw = job_stamp_i - last_used_q;

  // prediction
  logic [31:0] advance_low_q;
  logic [31:0] advance_q;
  sid_angle_t predict_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_used_q <= '0;
      dt_q <= '0;
      advance_low_q <= '0;
      advance_q <= '0;
      predict_q <= '0;
    end else begin
      // The source's last stamp is taken at the load and the difference formed a step later, so
      // the source select and the subtraction do not share a cycle.
      if (step == STEP_LOAD) begin
        last_used_q <= (job_src_i <= LAST_SRC) ? last_stamp_i[job_src_i] : last_used_q;
      end
      if (step == STEP_DT) begin
        dt_q <= (stale_q || (dt_raw[31:DT_W] != '0)) ? '1 : dt_raw[DT_W-1:0];
      end
      if (step == STEP_ADVANCE_LOW) begin
        advance_low_q <= product[39:8];
      end
      if (step == STEP_ADVANCE) begin
        advance_q <= advance_low_q + {product[23:0], 8'd0};
      end
      if (step == STEP_PREDICT) begin
        predict_q <= theta_q + advance_q;
      end
    end
  end

  // error and corrections
  logic [31:0] error_abs_q;
  logic track_over_q;
  logic [SAMPLE_W-1:0] mag_q;
  logic mag_low_q;
  logic mag_high_q;
  sid_wide_t kp_step_q;
  sid_wide_t ki_step_q;
  sid_angle_t theta_new_q;
  logic signed [OMEGA_W:0] omega_sum_q;
  sid_omega_t omega_new_q;
  logic [31:0] age_raw_q;
  logic [SAMPLE_W-9:0] mag_scaled;

  assign mag_scaled = mag_q[SAMPLE_W-1:8];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      error_q <= '0;
      error_abs_q <= '0;
      track_over_q <= 1'b0;
      mag_q <= '0;
      mag_low_q <= 1'b0;
      mag_high_q <= 1'b0;
      kp_step_q <= '0;
      ki_step_q <= '0;
      theta_new_q <= '0;
      omega_sum_q <= '0;
      omega_new_q <= '0;
      age_raw_q <= '0;
    end else begin
      if (step == STEP_ERROR) begin
        error_q <= first_q ? '0 : psi - predict_q;
      end
      if (step == STEP_MUL_KP) begin
        error_abs_q <= error_q[31] ? -error_q : error_q;
      end
      if (step == STEP_MUL_KI) begin
        track_over_q <= (error_limit_q != '0) && (error_abs_q >= {error_limit_q, 16'd0});
      end
      if (step == STEP_MAGNITUDE) begin
        mag_q <= product[SAMPLE_W+15:16];
      end
      if (step == STEP_SHIFT_KP) begin
        kp_step_q <= $signed(product[47:16]) >>> kp_q[20:16];
        mag_low_q <= {1'b0, mag_scaled} < {2'b00, mag_word_q[15:0]};
        mag_high_q <= (mag_word_q[31:16] != '0) && ({1'b0, mag_scaled} > {2'b00, mag_word_q[31:16]});
      end
      if (step == STEP_SHIFT_KI) begin
        ki_step_q   <= $signed(product[47:16]) >>> ki_q[20:16];
        theta_new_q <= predict_q + kp_step_q;
      end
      if (step == STEP_SPEED_SUM) begin
        omega_sum_q <= (OMEGA_W + 1)'(omega_q) + (OMEGA_W + 1)'(ki_step_q);
      end
      if (step == STEP_SATURATE) begin
        if (omega_sum_q > OMEGA_MAX) begin
          omega_new_q <= OMEGA_W'(OMEGA_MAX);
        end else if (omega_sum_q < -OMEGA_MAX) begin
          omega_new_q <= OMEGA_W'(-OMEGA_MAX);
        end else begin
          omega_new_q <= omega_sum_q[OMEGA_W-1:0];
        end
        age_raw_q <= time_i - job_stamp_i;
      end
    end
  end

  // demodulated DC level of a negative peak against the positive peak before it
  logic signed [SAMPLE_W-1:0] dc_sin_q;
  logic signed [SAMPLE_W-1:0] dc_cos_q;
  logic signed [SUM_W-1:0] dc_limit_q;
  logic signed [SPEED_CMP_W-1:0] speed_min_q;
  logic dc_fail_q;
  sid_word_t dc_q;

  function automatic logic [DC_ST_W-1:0] dc_status(input logic signed [SAMPLE_W-9:0] scaled);
    if (scaled > $signed({2'b00, {(DC_ST_W - 1) {1'b1}}})) begin
      return {1'b0, {(DC_ST_W - 1) {1'b1}}};
    end else if (scaled < $signed({2'b11, {(DC_ST_W - 1) {1'b0}}})) begin
      return {1'b1, {(DC_ST_W - 1) {1'b0}}};
    end
    return scaled[DC_ST_W-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dc_sin_q <= '0;
      dc_cos_q <= '0;
      dc_limit_q <= '0;
      speed_min_q <= '0;
      dc_fail_q <= 1'b0;
      dc_q <= '0;
    end else begin
      if (step == STEP_LOAD) begin
        dc_sin_q <= SAMPLE_W'((SUM_W'(pair_sin_q) + SUM_W'(sin_q)) >>> 1);
        dc_cos_q <= SAMPLE_W'((SUM_W'(pair_cos_q) + SUM_W'(cos_q)) >>> 1);
        dc_limit_q <= {2'b00, dc_word_q[15:0], 8'd0};
        speed_min_q <= -$signed({2'b00, speed_max_q});
      end
      if (step == STEP_DT) begin
        dc_fail_q <= (dc_word_q[15:0] != '0) &&
            ((SUM_W'(dc_sin_q) > dc_limit_q) || (SUM_W'(dc_sin_q) < -dc_limit_q) ||
             (SUM_W'(dc_cos_q) > dc_limit_q) || (SUM_W'(dc_cos_q) < -dc_limit_q));
        dc_q <= {dc_status(dc_cos_q[SAMPLE_W-1:8]), dc_status(dc_sin_q[SAMPLE_W-1:8])};
      end
    end
  end

  // results
  logic signed [SPEED_CMP_W-1:0] omega_wide;
  logic signed [SPEED_CMP_W-1:0] speed_max_wide;
  logic dc_check;

  assign omega_wide = SPEED_CMP_W'(omega_o);
  assign speed_max_wide = {2'b00, speed_max_q};
  assign dc_check = !job_positive_i && pair_open_q;

  assign theta_o = first_q ? psi : theta_new_q;
  assign omega_o = first_q ? '0 : omega_new_q;
  assign psi_o = psi;
  assign mag_o = mag_q;
  assign error_o = first_q ? '0 : error_q;
  assign track_over_o = track_over_q && !first_q;
  assign dc_check_o = dc_check;
  assign dc_o = dc_q;
  assign age_o = (age_raw_q >= (1 << RES_AGE_W) - 2) ? '1 : RES_AGE_W'(age_raw_q + 2);
  assign sin_o = sin_q;
  assign cos_o = cos_q;

  always_comb begin
    fail_o = '0;
    fail_o[RES_FAULT_MAG_LOW] = mag_low_q;
    fail_o[RES_FAULT_MAG_HIGH] = mag_high_q;
    fail_o[RES_FAULT_RAIL] = dc_word_q[RES_DC_RAIL_CHECK] && (job_rail_i != '0);
    fail_o[RES_FAULT_DC] = dc_check && dc_fail_q;
    fail_o[RES_FAULT_SPEED] = (speed_max_q != '0) &&
        ((omega_wide > speed_max_wide) || (omega_wide < speed_min_q));
  end

endmodule
