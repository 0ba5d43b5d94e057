module sid_rdc_cordic
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic load_i,
    input sid_sample_t sin_i,
    input sid_sample_t cos_i,
    input logic negate_i,
    output sid_angle_t psi_o,
    output logic [SAMPLE_W+1:0] length_o,
    output logic [15:0] inv_gain_o
);

  localparam int ITERATIONS = 20;
  localparam int INDEX_W = 5;
  localparam int FRAC_W = 12;
  localparam int INT_W = SAMPLE_W + 2;
  localparam int XY_W = INT_W + FRAC_W;
  localparam sid_angle_t QUARTER = 32'h4000_0000;
  localparam sid_angle_t THREE_QUARTERS = 32'hC000_0000;

  typedef logic signed [XY_W-1:0] xy_t;

  // signs of S and C after the peak sign
  logic sin_positive;
  logic cos_positive;
  logic sin_negative;
  logic cos_negative;
  logic s_negative;
  logic c_negative;

  assign sin_negative = sin_i[SAMPLE_W-1];
  assign cos_negative = cos_i[SAMPLE_W-1];
  assign sin_positive = !sin_negative && (sin_i != '0);
  assign cos_positive = !cos_negative && (cos_i != '0);
  assign s_negative   = negate_i ? sin_positive : sin_negative;
  assign c_negative   = negate_i ? cos_positive : cos_negative;

  // quarter turn so that x starts non-negative
  logic x_from_sin;
  logic x_negate;
  logic y_negate;
  sid_angle_t z_start;

  always_comb begin
    if (!c_negative) begin
      x_from_sin = 1'b0;
      x_negate = negate_i;
      y_negate = negate_i;
      z_start = '0;
    end else if (!s_negative) begin
      x_from_sin = 1'b1;
      x_negate = negate_i;
      y_negate = !negate_i;
      z_start = QUARTER;
    end else begin
      x_from_sin = 1'b1;
      x_negate = !negate_i;
      y_negate = negate_i;
      z_start = THREE_QUARTERS;
    end
  end

  xy_t sin_wide;
  xy_t cos_wide;
  xy_t x_source;
  xy_t y_source;

  assign sin_wide = {{(INT_W - SAMPLE_W) {sin_i[SAMPLE_W-1]}}, sin_i, {FRAC_W{1'b0}}};
  assign cos_wide = {{(INT_W - SAMPLE_W) {cos_i[SAMPLE_W-1]}}, cos_i, {FRAC_W{1'b0}}};
  assign x_source = x_from_sin ? sin_wide : cos_wide;
  assign y_source = x_from_sin ? cos_wide : sin_wide;

  xy_t x_load;
  xy_t y_load;

  assign x_load = x_negate ? -x_source : x_source;
  assign y_load = y_negate ? -y_source : y_source;

  // iterations
  xy_t x_q;
  xy_t y_q;
  sid_angle_t z_q;
  logic [INDEX_W-1:0] index_q;
  logic running_q;

  // The step reads x and y already shifted by the index, from registers that take the new sums
  // shifted by the next index. The shift then follows the adders with its selects settled, instead of
  // putting their buffer trees of some eighty loads in front of the adders.
  xy_t x_shifted_q;
  xy_t y_shifted_q;

  // selects of the next shift: index mod 4 and 4 floor(index / 4), each a one-hot ring
  localparam int FINE_N = 4;
  localparam int COARSE_N = (ITERATIONS + FINE_N - 1) / FINE_N;
  localparam logic [FINE_N-1:0] FINE_FIRST = FINE_N'(2);
  localparam logic [COARSE_N-1:0] COARSE_FIRST = COARSE_N'(1);

  logic [  FINE_N-1:0] fine_q;
  logic [COARSE_N-1:0] coarse_q;

  // arithmetic shift right, the bits above the top taking the sign
  function automatic xy_t shift_right(input xy_t value, input logic [FINE_N-1:0] fine,
                                      input logic [COARSE_N-1:0] coarse);
    xy_t fine_shifted;
    xy_t coarse_shifted;
    int  source;
    for (int b = 0; b < XY_W; b++) begin
      fine_shifted[b] = 1'b0;
      for (int k = 0; k < FINE_N; k++) begin
        source = b + k;
        if (source > XY_W - 1) source = XY_W - 1;
        fine_shifted[b] = fine_shifted[b] | (value[source] & fine[k]);
      end
    end
    for (int b = 0; b < XY_W; b++) begin
      coarse_shifted[b] = 1'b0;
      for (int k = 0; k < COARSE_N; k++) begin
        source = b + FINE_N * k;
        if (source > XY_W - 1) source = XY_W - 1;
        coarse_shifted[b] = coarse_shifted[b] | (fine_shifted[source] & coarse[k]);
      end
    end
    return coarse_shifted;
  endfunction

  // The direction is the sign of y, taken from the y sum of the cycle before and held in one copy
  // per adder, because the sign bit itself would drive a hundred loads after the y carry chain.
  logic x_down_q;
  logic y_down_q;
  logic z_down_q;
  xy_t  x_next;
  xy_t  y_next;

  sid_prefix_adder #(
      .WIDTH(XY_W)
  ) u_x_adder (
      .a_i(x_q),
      .b_i(x_down_q ? y_shifted_q : ~y_shifted_q),
      .carry_i(!x_down_q),
      .sum_o(x_next)
  );

  sid_prefix_adder #(
      .WIDTH(XY_W)
  ) u_y_adder (
      .a_i(y_q),
      .b_i(y_down_q ? ~x_shifted_q : x_shifted_q),
      .carry_i(y_down_q),
      .sum_o(y_next)
  );

  // arctangent of the next step, one cycle ahead of its use
  logic [INDEX_W-1:0] angle_index;
  sid_angle_t angle_next;
  sid_angle_t angle_q;
  sid_angle_t z_next;

  assign angle_index = load_i ? '0 : index_q + 1'b1;

  sid_rdc_atan u_atan (
      .index_i(angle_index),
      .angle_o(angle_next),
      .inv_gain_o(inv_gain_o)
  );

  sid_prefix_adder #(
      .WIDTH(32)
  ) u_z_adder (
      .a_i(z_q),
      .b_i(z_down_q ? angle_q : ~angle_q),
      .carry_i(!z_down_q),
      .sum_o(z_next)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      x_q <= '0;
      y_q <= '0;
      z_q <= '0;
      x_shifted_q <= '0;
      y_shifted_q <= '0;
      index_q <= '0;
      fine_q <= '0;
      coarse_q <= '0;
      x_down_q <= 1'b0;
      y_down_q <= 1'b0;
      z_down_q <= 1'b0;
      angle_q <= '0;
      running_q <= 1'b0;
    end else if (load_i) begin
      x_q <= x_load;
      y_q <= y_load;
      z_q <= z_start;
      x_shifted_q <= x_load;
      y_shifted_q <= y_load;
      index_q <= '0;
      fine_q <= FINE_FIRST;
      coarse_q <= COARSE_FIRST;
      x_down_q <= !y_load[XY_W-1];
      y_down_q <= !y_load[XY_W-1];
      z_down_q <= !y_load[XY_W-1];
      angle_q <= angle_next;
      running_q <= 1'b1;
    end else if (running_q) begin
      x_q <= x_next;
      y_q <= y_next;
      z_q <= z_next;
      x_shifted_q <= shift_right(x_next, fine_q, coarse_q);
      y_shifted_q <= shift_right(y_next, fine_q, coarse_q);
      if (index_q == INDEX_W'(ITERATIONS - 1)) begin
        running_q <= 1'b0;
      end
      index_q <= index_q + 1'b1;
      fine_q  <= {fine_q[FINE_N-2:0], fine_q[FINE_N-1]};
      if (fine_q[FINE_N-1]) begin
        coarse_q <= {coarse_q[COARSE_N-2:0], 1'b0};
      end
      x_down_q <= !y_next[XY_W-1];
      y_down_q <= !y_next[XY_W-1];
      z_down_q <= !y_next[XY_W-1];
      angle_q  <= angle_next;
    end
  end

  assign psi_o = z_q;
  assign length_o = x_q[XY_W-1:FRAC_W];

endmodule
