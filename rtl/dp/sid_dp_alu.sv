module sid_dp_alu
  import sid_pkg::*;
  import sid_dp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input sid_dp_mant_t a_high_i,
    input sid_dp_mant_t a_low_i,
    input sid_dp_mant_t b_i,
    input logic signed [SHIFT_W:0] shift_i,
    input sid_dp_sum_t addend_i,
    input sid_wide_t d_i,
    input logic neg_p_i,
    input sid_dp_limit_e limit_i,
    input sid_dp_src_t dst_i,
    input sid_dp_flag_e flag_i,
    input logic valid_i,
    output sid_wide_t sum_o,
    output logic overflow_o,
    output logic limited_o,
    output sid_wide_t d_o,
    output sid_dp_src_t dst_o,
    output sid_dp_flag_e flag_o,
    output logic valid_o
);

  // multiply stages
  sid_dp_product_t product_high;
  sid_dp_product_t product_low;

  sid_dp_sum_t margin;

  sid_dp_place_t m1_place_high_q;
  sid_dp_place_t m1_place_low_q;
  sid_dp_sum_t m1_addend_q;
  sid_dp_sum_t m1_margin_q;
  sid_wide_t m1_d_q;
  logic m1_neg_p_q;
  sid_dp_limit_e m1_limit_q;
  sid_dp_src_t m1_dst_q;
  sid_dp_flag_e m1_flag_q;
  logic m1_valid_q;

  sid_dp_product_t m2_high_q;
  sid_dp_product_t m2_low_q;
  sid_dp_place_t m2_place_high_q;
  sid_dp_place_t m2_place_low_q;
  sid_dp_sum_t m2_addend_q;
  sid_dp_sum_t m2_margin_q;
  sid_wide_t m2_d_q;
  logic m2_neg_p_q;
  sid_dp_limit_e m2_limit_q;
  sid_dp_src_t m2_dst_q;
  sid_dp_flag_e m2_flag_q;
  logic m2_valid_q;

  // shift stage with the lower bits of the sums
  sid_dp_window_t placed_high;
  sid_dp_window_t placed_low;
  sid_dp_window_t term_high;
  sid_dp_window_t term_low;
  sid_dp_upper_t upper_high;
  sid_dp_upper_t upper_low;
  sid_dp_upper_t upper_addend;
  sid_dp_upper_t upper_margin;
  logic [UPPER_W-2:0] sum_majority;
  logic [UPPER_W-2:0] difference_majority;
  logic [SPLIT_W+1:0] sum_low;
  // the guard bits of the difference decide no comparison
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SPLIT_W+1:0] difference_low;
  /* verilator lint_on UNUSEDSIGNAL */

  sid_dp_upper_t ad_sum_bits_q;
  logic [UPPER_W-1:1] ad_sum_carries_q;
  sid_dp_upper_t ad_difference_bits_q;
  logic [UPPER_W-1:1] ad_difference_carries_q;
  logic [SPLIT_W-1:0] ad_sum_q;
  logic [1:0] ad_sum_carry_q;
  logic [1:0] ad_difference_carry_q;
  logic [SPLIT_W-1:GUARD_W] ad_difference_q;
  sid_wide_t ad_d_q;
  sid_dp_limit_e ad_limit_q;
  sid_dp_src_t ad_dst_q;
  sid_dp_flag_e ad_flag_q;
  logic ad_valid_q;

  // limit stage
  sid_dp_upper_t sum_high;
  sid_dp_upper_t difference_high;
  sid_dp_sum_t sum;
  logic below;
  logic above;
  logic signed [WINDOW_W-1:0] rounded;
  logic [WINDOW_W-WIDE_W:0] rounded_top;

  // multipliers, the high and low parts of a against b
  sid_dp_mul u_mul_high (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(a_high_i),
      .b_i(b_i),
      .product_o(product_high)
  );

  sid_dp_mul u_mul_low (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(a_low_i),
      .b_i(b_i),
      .product_o(product_low)
  );

  // addend less the limit
  sid_dp_adder #(
      .WIDTH(SUM_W)
  ) u_margin (
      .a_i(addend_i),
      .b_i(~(SUM_W'(d_i) <<< GUARD_W)),
      .carry_i(1'b1),
      .sum_o(margin)
  );

  // placements decoded, and the addend less the limit for a comparison on a sum of its own
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      m1_place_high_q <= '0;
      m1_place_low_q <= '0;
      m1_addend_q <= '0;
      m1_margin_q <= '0;
      m1_d_q <= '0;
      m1_neg_p_q <= 1'b0;
      m1_limit_q <= LIMIT_NONE;
      m1_dst_q <= SRC_ZERO;
      m1_flag_q <= FLAG_NONE;
      m1_valid_q <= 1'b0;
    end else begin
      m1_place_high_q <= place_control(shift_i + (SHIFT_W + 1)'(LOW_W + GUARD_W));
      m1_place_low_q <= place_control(shift_i + (SHIFT_W + 1)'(GUARD_W));
      m1_addend_q <= addend_i;
      m1_margin_q <= margin;
      m1_d_q <= d_i;
      m1_neg_p_q <= neg_p_i;
      m1_limit_q <= limit_i;
      m1_dst_q <= dst_i;
      m1_flag_q <= flag_i;
      m1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      m2_high_q <= '0;
      m2_low_q <= '0;
      m2_place_high_q <= '0;
      m2_place_low_q <= '0;
      m2_addend_q <= '0;
      m2_margin_q <= '0;
      m2_d_q <= '0;
      m2_neg_p_q <= 1'b0;
      m2_limit_q <= LIMIT_NONE;
      m2_dst_q <= SRC_ZERO;
      m2_flag_q <= FLAG_NONE;
      m2_valid_q <= 1'b0;
    end else begin
      m2_high_q <= product_high;
      m2_low_q <= product_low;
      m2_place_high_q <= m1_place_high_q;
      m2_place_low_q <= m1_place_low_q;
      m2_addend_q <= m1_addend_q;
      m2_margin_q <= m1_margin_q;
      m2_d_q <= m1_d_q;
      m2_neg_p_q <= m1_neg_p_q;
      m2_limit_q <= m1_limit_q;
      m2_dst_q <= m1_dst_q;
      m2_flag_q <= m1_flag_q;
      m2_valid_q <= m1_valid_q;
    end
  end

  // exponent shifter, both products into the adder window, a negated product inverted
  assign placed_high = place(m2_high_q, m2_place_high_q);
  assign placed_low = place(m2_low_q, m2_place_low_q);
  assign term_high = m2_neg_p_q ? ~placed_high : placed_high;
  assign term_low = m2_neg_p_q ? ~placed_low : placed_low;

  // lower bits of the sum and of the limit difference added, upper bits only compressed
  assign sum_low = (SPLIT_W + 2)'(term_high[SPLIT_W-1:0]) + (SPLIT_W + 2)'(term_low[SPLIT_W-1:0]) +
      (SPLIT_W + 2)'(m2_addend_q[SPLIT_W-1:0]);
  assign difference_low = (SPLIT_W + 2)'(term_high[SPLIT_W-1:0]) +
      (SPLIT_W + 2)'(term_low[SPLIT_W-1:0]) + (SPLIT_W + 2)'(m2_margin_q[SPLIT_W-1:0]);

  assign upper_high = UPPER_W'(term_high >>> SPLIT_W);
  assign upper_low = UPPER_W'(term_low >>> SPLIT_W);
  assign upper_addend = UPPER_W'(m2_addend_q >>> SPLIT_W);
  assign upper_margin = UPPER_W'(m2_margin_q >>> SPLIT_W);
  assign sum_majority = (UPPER_W - 1)'((upper_high & upper_low) | (upper_high & upper_addend) |
                                       (upper_low & upper_addend));
  assign difference_majority = (UPPER_W - 1)'((upper_high & upper_low) |
                                              (upper_high & upper_margin) |
                                              (upper_low & upper_margin));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ad_sum_bits_q <= '0;
      ad_sum_carries_q <= '0;
      ad_difference_bits_q <= '0;
      ad_difference_carries_q <= '0;
      ad_sum_q <= '0;
      ad_sum_carry_q <= '0;
      ad_difference_carry_q <= '0;
      ad_difference_q <= '0;
      ad_d_q <= '0;
      ad_limit_q <= LIMIT_NONE;
      ad_dst_q <= SRC_ZERO;
      ad_flag_q <= FLAG_NONE;
      ad_valid_q <= 1'b0;
    end else begin
      ad_sum_bits_q <= upper_high ^ upper_low ^ upper_addend;
      ad_sum_carries_q <= sum_majority;
      ad_difference_bits_q <= upper_high ^ upper_low ^ upper_margin;
      ad_difference_carries_q <= difference_majority;
      ad_sum_q <= sum_low[SPLIT_W-1:0];
      ad_sum_carry_q <= sum_low[SPLIT_W+1:SPLIT_W];
      ad_difference_carry_q <= difference_low[SPLIT_W+1:SPLIT_W];
      ad_difference_q <= difference_low[SPLIT_W-1:GUARD_W];
      ad_d_q <= m2_d_q;
      ad_limit_q <= m2_limit_q;
      ad_dst_q <= m2_dst_q;
      ad_flag_q <= m2_flag_q;
      ad_valid_q <= m2_valid_q;
    end
  end

  // upper adders, the carry of the lower bits (at most two) entering as bit 0 of the shifted
  // carries and as carry in
  sid_dp_adder #(
      .WIDTH(UPPER_W)
  ) u_sum_high (
      .a_i(ad_sum_bits_q),
      .b_i({ad_sum_carries_q, |ad_sum_carry_q}),
      .carry_i(ad_sum_carry_q[1]),
      .sum_o(sum_high)
  );

  sid_dp_adder #(
      .WIDTH(UPPER_W)
  ) u_difference_high (
      .a_i(ad_difference_bits_q),
      .b_i({ad_difference_carries_q, |ad_difference_carry_q}),
      .carry_i(ad_difference_carry_q[1]),
      .sum_o(difference_high)
  );

  // guard bits dropped, saturation and the limit decided here and selected at the write
  always_comb begin
    sum = {sum_high, ad_sum_q};
    below = difference_high[UPPER_W-1];
    above = !difference_high[UPPER_W-1] && (difference_high != '0 || ad_difference_q != '0);
    rounded = WINDOW_W'(sum >>> GUARD_W);
    rounded_top = rounded[WINDOW_W-1:WIDE_W-1];
    overflow_o = rounded_top != '0 && rounded_top != '1;
    limited_o = (ad_limit_q == LIMIT_MAX && below) || (ad_limit_q == LIMIT_MIN && above);
    sum_o = {rounded[WINDOW_W-1], rounded[WIDE_W-2:0]};
  end

  assign d_o     = ad_d_q;
  assign dst_o   = ad_dst_q;
  assign flag_o  = ad_flag_q;
  assign valid_o = ad_valid_q;

endmodule
