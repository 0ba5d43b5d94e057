module sid_pwm_ref
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input sid_law_e law_i,
    input sid_q15_t v_alpha_i,
    input sid_q15_t v_beta_i,
    input sid_period_t period_i,
    input logic [NUM_LEGS-1:0] current_pos_i,
    input logic [NUM_LEGS-1:0] current_neg_i,
    input logic [DEAD_W-1:0] dead_high_i,
    input logic [DEAD_W-1:0] dead_low_i,
    input logic [15:0] min_pulse_i,
    input logic [7:0] amount_i,
    input logic running_i,
    input logic [DEAD_W-1:0] dead_high_loaded_i,
    input logic [DEAD_W-1:0] dead_low_loaded_i,
    input logic [15:0] min_pulse_loaded_i,
    input logic changeover_i,
    input logic stop_i,
    output sid_period_t compare_o[NUM_LEGS],
    output sid_period_t period_o,
    output logic hyst_o,
    output logic resume_o,
    output logic [DEAD_W-1:0] dead_high_o,
    output logic [DEAD_W-1:0] dead_low_o,
    output logic [15:0] min_pulse_o,
    output logic ready_toggle_o
);

  localparam int FRAC = 17;
  localparam int VOLT_W = 21;
  localparam int DUTY_W = FRAC + 1;
  localparam int PRODUCT_W = DUTY_W + PERIOD_W;
  localparam int NIBBLE_W = 4;
  localparam int PARTS = PERIOD_W / NIBBLE_W;
  localparam int PART_W = DUTY_W + NIBBLE_W;
  localparam int SUM_W = PRODUCT_W + 2;
  localparam int CLARKE_W = Q15_W + OPERAND_W;
  localparam int LIMIT_W = PERIOD_W + 4;

  // sqrt(3)/2 with 17 fraction bits
  localparam logic signed [OPERAND_W-1:0] SQRT3_HALF = 18'sd113512;
  localparam logic signed [VOLT_W-1:0] ONE = VOLT_W'(1) <<< FRAC;

  typedef logic signed [VOLT_W-1:0] volt_t;
  typedef logic [DUTY_W-1:0] duty_t;
  typedef logic signed [LIMIT_W-1:0] limit_t;

  // settings that travel with a reference
  typedef struct packed {
    logic [DEAD_W-1:0] dead_high;
    logic [DEAD_W-1:0] dead_low;
    logic [15:0] min_pulse;
    logic [7:0] amount;
  } setting_t;

  // the settings the compares in use were computed for
  typedef struct packed {
    logic [DEAD_W-1:0] dead_high;
    logic [DEAD_W-1:0] dead_low;
    logic [15:0] min_pulse;
  } loaded_t;

  typedef struct packed {
    limit_t high;
    limit_t low;
  } limits_t;

  // A pulse that spans a take is formed by a turn-on of the old compare and a turn-off of the new
  // one. Its old half holds at least (DT_old + MIN_old) / 2, so the new half is sized for the new
  // minimum against the old dead time as well as for the new settings alone.
  function automatic limit_t pulse_limit(
      input logic [DEAD_W-1:0] dead, input logic [15:0] min_pulse,
      input logic [DEAD_W-1:0] dead_old, input logic [15:0] min_old);
    limit_t plain;
    limit_t across;
    plain  = LIMIT_W'(dead) + LIMIT_W'(min_pulse);
    across = LIMIT_W'(dead_old) + (LIMIT_W'(min_pulse) <<< 1) - LIMIT_W'(min_old);
    return (across > plain) ? across : plain;
  endfunction

  // input capture and beta product
  logic valid1_q;
  logic signed [CLARKE_W-1:0] beta_product_q;
  sid_q15_t alpha1_q;
  sid_period_t period1_q;
  logic hyst1_q;
  logic resume1_q;
  logic compare_seen_q;
  logic hyst_law;

  assign hyst_law = (law_i == LAW_HYST_VAR) || (law_i == LAW_HYST_LIM);

  // a hysteresis reference written after one of a compare law in a changeover ends it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      compare_seen_q <= 1'b0;
    end else begin
      compare_seen_q <= changeover_i && !stop_i && (compare_seen_q || (valid_i && !hyst_law));
    end
  end
  setting_t setting1_q;
  loaded_t loaded1_q;
  logic [NUM_LEGS-1:0] pos1_q;
  logic [NUM_LEGS-1:0] neg1_q;

  // The power manager gives the axis clock one edge with the stop cause present before it stops
  // the clock, so a result in flight dies there rather than loading after the clock returns.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      beta_product_q <= v_beta_i * SQRT3_HALF;
      alpha1_q <= v_alpha_i;
      period1_q <= period_i;
      hyst1_q <= hyst_law;
      resume1_q <= hyst_law && compare_seen_q;
      setting1_q <= '{dead_high_i, dead_low_i, min_pulse_i, amount_i};
      if (running_i) begin
        loaded1_q <= '{dead_high_loaded_i, dead_low_loaded_i, min_pulse_loaded_i};
      end else begin
        loaded1_q <= '{dead_high_i, dead_low_i, min_pulse_i};
      end
      pos1_q <= current_pos_i;
      neg1_q <= current_neg_i;
    end
  end

  // inverse clarke
  logic valid2_q;
  volt_t phase2_q[NUM_LEGS];
  sid_period_t period2_q;
  logic hyst2_q;
  logic resume2_q;
  setting_t setting2_q;
  limits_t limits2_q;
  logic [NUM_LEGS-1:0] pos2_q;
  logic [NUM_LEGS-1:0] neg2_q;
  volt_t beta_scaled;
  volt_t alpha_scaled;

  assign beta_scaled  = volt_t'((beta_product_q + CLARKE_W'(1 <<< 14)) >>> 15);
  assign alpha_scaled = volt_t'(alpha1_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      phase2_q[0] <= alpha_scaled <<< 2;
      phase2_q[1] <= beta_scaled - (alpha_scaled <<< 1);
      phase2_q[2] <= -beta_scaled - (alpha_scaled <<< 1);
      period2_q <= period1_q;
      hyst2_q <= hyst1_q;
      resume2_q <= resume1_q;
      setting2_q <= setting1_q;
      limits2_q.high <= pulse_limit(
          setting1_q.dead_high, setting1_q.min_pulse, loaded1_q.dead_high, loaded1_q.min_pulse
      );
      limits2_q.low <= pulse_limit(
          setting1_q.dead_low, setting1_q.min_pulse, loaded1_q.dead_low, loaded1_q.min_pulse
      );
      pos2_q <= pos1_q;
      neg2_q <= neg1_q;
    end
  end

  // extremes for zero-sequence injection
  logic valid3_q;
  volt_t phase3_q[NUM_LEGS];
  volt_t high3_q;
  volt_t low3_q;
  sid_period_t period3_q;
  logic hyst3_q;
  logic resume3_q;
  setting_t setting3_q;
  limits_t limits3_q;
  logic [NUM_LEGS-1:0] pos3_q;
  logic [NUM_LEGS-1:0] neg3_q;
  volt_t high01;
  volt_t low01;

  assign high01 = (phase2_q[0] > phase2_q[1]) ? phase2_q[0] : phase2_q[1];
  assign low01  = (phase2_q[0] < phase2_q[1]) ? phase2_q[0] : phase2_q[1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      phase3_q <= phase2_q;
      high3_q <= (high01 > phase2_q[2]) ? high01 : phase2_q[2];
      low3_q <= (low01 < phase2_q[2]) ? low01 : phase2_q[2];
      period3_q <= period2_q;
      hyst3_q <= hyst2_q;
      resume3_q <= resume2_q;
      setting3_q <= setting2_q;
      limits3_q <= limits2_q;
      pos3_q <= pos2_q;
      neg3_q <= neg2_q;
    end
  end

  // duty per phase
  duty_t duty4_q[NUM_LEGS];
  sid_period_t period4_q;
  logic hyst4_q;
  logic resume4_q;
  setting_t setting4_q;
  limits_t limits4_q;
  logic [NUM_LEGS-1:0] pos4_q;
  logic [NUM_LEGS-1:0] neg4_q;
  duty_t duty[NUM_LEGS];

  always_comb begin
    for (int k = 0; k < NUM_LEGS; k++) begin
      logic signed [VOLT_W+2:0] sum;
      sum = ((VOLT_W + 3)'(phase3_q[k]) <<< 1) + (VOLT_W + 3)'(ONE) - (VOLT_W + 3)'(high3_q) -
          (VOLT_W + 3)'(low3_q);
      sum = sum >>> 1;
      if (sum < 0) begin
        duty[k] = '0;
      end else if (sum > (VOLT_W + 3)'(ONE)) begin
        duty[k] = duty_t'(ONE);
      end else begin
        duty[k] = duty_t'(sum);
      end
    end
  end

  // scaling lane, one phase per cycle
  logic lane_busy_q;
  logic [1:0] lane_phase_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i) begin
      lane_busy_q  <= 1'b0;
      lane_phase_q <= '0;
    end else if (valid3_q) begin
      lane_busy_q  <= 1'b1;
      lane_phase_q <= '0;
    end else if (lane_busy_q) begin
      lane_phase_q <= lane_phase_q + 2'd1;
      lane_busy_q  <= lane_phase_q != 2'd2;
    end
  end

  // the lane reads slot 0 and the slots shift, so no index selects the multiplier operand
  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      duty4_q <= duty;
      period4_q <= period3_q;
      hyst4_q <= hyst3_q;
      resume4_q <= resume3_q;
      setting4_q <= setting3_q;
      limits4_q <= limits3_q;
      pos4_q <= pos3_q;
      neg4_q <= neg3_q;
    end else if (lane_busy_q) begin
      duty4_q[0] <= duty4_q[1];
      duty4_q[1] <= duty4_q[2];
      pos4_q <= pos4_q >> 1;
      neg4_q <= neg4_q >> 1;
    end
  end

  // partial products over the four nibbles of the period; two bytes had left the multiplier too deep
  // for the clock in some synthesis runs
  logic valid5_q;
  logic [1:0] phase5_q;
  logic [PART_W-1:0] part5_q[PARTS];
  sid_period_t period5_q;
  logic hyst5_q;
  logic resume5_q;
  setting_t setting5_q;
  limits_t limits5_q;
  logic [1:0] sign5_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i) begin
      valid5_q <= 1'b0;
    end else begin
      valid5_q <= lane_busy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_busy_q) begin
      for (int part = 0; part < PARTS; part++) begin
        part5_q[part] <= duty4_q[0] * period4_q[NIBBLE_W*part+:NIBBLE_W];
      end
      phase5_q <= lane_phase_q;
      period5_q <= period4_q;
      hyst5_q <= hyst4_q;
      resume5_q <= resume4_q;
      setting5_q <= setting4_q;
      limits5_q <= limits4_q;
      sign5_q <= {neg4_q[0] && !pos4_q[0], pos4_q[0]};
    end
  end

  // product
  logic valid6_q;
  logic [1:0] phase6_q;
  logic [PRODUCT_W-1:0] product6_q;
  sid_period_t period6_q;
  logic hyst6_q;
  logic resume6_q;
  setting_t setting6_q;
  limits_t limits6_q;
  logic [1:0] sign6_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i) begin
      valid6_q <= 1'b0;
    end else begin
      valid6_q <= valid5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid5_q) begin
      product6_q <= PRODUCT_W'(part5_q[0]) + (PRODUCT_W'(part5_q[1]) << NIBBLE_W)
          + (PRODUCT_W'(part5_q[2]) << (2 * NIBBLE_W)) + (PRODUCT_W'(part5_q[3]) << (3 * NIBBLE_W));
      phase6_q <= phase5_q;
      period6_q <= period5_q;
      hyst6_q <= hyst5_q;
      resume6_q <= resume5_q;
      setting6_q <= setting5_q;
      limits6_q <= limits5_q;
      sign6_q <= sign5_q;
    end
  end

  // rounding and dead-time compensation
  logic valid7_q;
  logic [1:0] phase7_q;
  sid_period_t compare7_q;
  sid_period_t period7_q;
  logic hyst7_q;
  logic resume7_q;
  loaded_t setting7_q;
  limits_t limits7_q;
  sid_period_t compensated;

  always_comb begin
    logic signed [SUM_W-1:0] sum;
    logic signed [SUM_W-1:0] offset;
    offset = SUM_W'(1 <<< (FRAC - 1));
    if (sign6_q[0]) begin
      offset = offset + (SUM_W'(setting6_q.amount) <<< FRAC);
    end else if (sign6_q[1]) begin
      offset = offset - (SUM_W'(setting6_q.amount) <<< FRAC);
    end
    sum = SUM_W'(product6_q) + offset;
    sum = sum >>> FRAC;
    if (sum < 0) begin
      compensated = '0;
    end else if (sum > SUM_W'(period6_q)) begin
      compensated = period6_q;
    end else begin
      compensated = sid_period_t'(sum);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i) begin
      valid7_q <= 1'b0;
    end else begin
      valid7_q <= valid6_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid6_q) begin
      compare7_q <= compensated;
      phase7_q <= phase6_q;
      period7_q <= period6_q;
      hyst7_q <= hyst6_q;
      resume7_q <= resume6_q;
      setting7_q <= '{setting6_q.dead_high, setting6_q.dead_low, setting6_q.min_pulse};
      limits7_q <= limits6_q;
    end
  end

  // minimum pulse at the gate, dead time included
  sid_period_t suppressed;
  limit_t high_width;
  limit_t low_width;

  assign high_width = LIMIT_W'({compare7_q, 1'b0});
  assign low_width  = LIMIT_W'({period7_q - compare7_q, 1'b0});

  always_comb begin
    suppressed = compare7_q;
    if (compare7_q != '0 && high_width < limits7_q.high) begin
      suppressed = '0;
    end else if (compare7_q < period7_q && low_width < limits7_q.low) begin
      suppressed = period7_q;
    end
  end

  // shadow
  sid_period_t result_q[NUM_LEGS-1];
  sid_period_t shadow_q[NUM_LEGS];
  sid_period_t shadow_period_q;
  logic shadow_hyst_q;
  logic shadow_resume_q;
  loaded_t shadow_setting_q;
  logic ready_toggle_q;

  always_ff @(posedge clk_i) begin
    if (valid7_q && phase7_q != 2'd2) begin
      result_q[phase7_q[0]] <= suppressed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < NUM_LEGS; k++) begin
        shadow_q[k] <= '0;
      end
      shadow_period_q <= '0;
      shadow_hyst_q <= 1'b0;
      shadow_resume_q <= 1'b0;
      shadow_setting_q <= '0;
      ready_toggle_q <= 1'b0;
    end else begin
      if (valid7_q && phase7_q == 2'd2 && !stop_i) begin
        ready_toggle_q <= !ready_toggle_q;
        shadow_q[0] <= result_q[0];
        shadow_q[1] <= result_q[1];
        shadow_q[2] <= suppressed;
        shadow_period_q <= period7_q;
        shadow_hyst_q <= hyst7_q;
        shadow_resume_q <= resume7_q;
        shadow_setting_q <= setting7_q;
      end
    end
  end

  assign compare_o = shadow_q;
  assign period_o = shadow_period_q;
  assign hyst_o = shadow_hyst_q;
  assign resume_o = shadow_resume_q;
  assign dead_high_o = shadow_setting_q.dead_high;
  assign dead_low_o = shadow_setting_q.dead_low;
  assign min_pulse_o = shadow_setting_q.min_pulse;
  assign ready_toggle_o = ready_toggle_q;

endmodule
