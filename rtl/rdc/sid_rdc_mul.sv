module sid_rdc_mul (
    input logic clk_i,
    input logic rst_ni,
    input logic signed [31:0] a_i,
    input logic [15:0] b_i,
    output logic signed [47:0] product_o
);

  localparam int B_W = 16;
  localparam int PRODUCT_W = 48;

  typedef logic [PRODUCT_W-1:0] row_t;

  // One row per bit of b, each the sign-extended a or zero. Every sum below is taken modulo 2^48,
  // which holds the whole signed product, so the carries out of the top bit can be dropped.
  row_t a_wide;
  row_t row[B_W];

  assign a_wide = PRODUCT_W'(a_i);

  always_comb begin
    for (int j = 0; j < B_W; j++) begin
      row[j] = (a_wide & {PRODUCT_W{b_i[j]}}) << j;
    end
  end

  // carry-save tree, 16 rows to 2 in six levels of full adders
  function automatic row_t save_sum(input row_t x, input row_t y, input row_t z);
    return x ^ y ^ z;
  endfunction

  function automatic row_t save_carry(input row_t x, input row_t y, input row_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  row_t level1[11];
  row_t level2[ 8];
  row_t level3[ 6];
  row_t level4[ 4];
  row_t level5[ 3];
  row_t level6[ 2];

  always_comb begin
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

  row_t sum_q;
  row_t carry_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sum_q   <= '0;
      carry_q <= '0;
    end else begin
      sum_q   <= level6[0];
      carry_q <= level6[1];
    end
  end

  // final carry-propagate add
  row_t product;

  sid_prefix_adder #(
      .WIDTH(PRODUCT_W)
  ) u_adder (
      .a_i(sum_q),
      .b_i(carry_q),
      .carry_i(1'b0),
      .sum_o(product)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      product_o <= '0;
    end else begin
      product_o <= product;
    end
  end

endmodule
