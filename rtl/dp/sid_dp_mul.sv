module sid_dp_mul
  import sid_pkg::*;
  import sid_dp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input sid_dp_mant_t a_i,
    input sid_dp_mant_t b_i,
    output sid_dp_product_t product_o
);

  localparam int PARTS = 6;
  localparam int PART_W = OPERAND_W / PARTS;
  localparam int PARTIAL_W = OPERAND_W + PART_W + 1;

  logic signed [PARTIAL_W-1:0] partial[PARTS];
  logic signed [PARTIAL_W-1:0] partial_q[PARTS];
  logic [PRODUCT_W-1:0] term[PARTS];
  logic [PRODUCT_W-1:0] first_sum[2];
  logic [PRODUCT_W-1:0] first_carry[2];
  logic [PRODUCT_W-1:0] second_sum;
  logic [PRODUCT_W-1:0] second_carry;
  logic [PRODUCT_W-1:0] last_sum;
  logic [PRODUCT_W-1:0] last_carry;

  function automatic logic [PRODUCT_W-1:0] majority(
      input logic [PRODUCT_W-1:0] x, input logic [PRODUCT_W-1:0] y, input logic [PRODUCT_W-1:0] z);
    return (x & y) | (x & z) | (y & z);
  endfunction

  // stage 1, partial products of the parts of b, the top part signed
  always_comb begin
    for (int k = 0; k < PARTS - 1; k++) begin
      partial[k] = a_i * $signed({1'b0, b_i[k*PART_W+:PART_W]});
    end
    partial[PARTS-1] = a_i * $signed(b_i[OPERAND_W-1-:PART_W]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < PARTS; k++) begin
        partial_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < PARTS; k++) begin
        partial_q[k] <= partial[k];
      end
    end
  end

  // stage 2, carry-save reduction of the six shifted parts to two, then one prefix add
  always_comb begin
    for (int k = 0; k < PARTS; k++) begin
      term[k] = PRODUCT_W'(partial_q[k]) <<< (k * PART_W);
    end
    first_sum[0] = term[0] ^ term[1] ^ term[2];
    first_carry[0] = majority(term[0], term[1], term[2]) << 1;
    first_sum[1] = term[3] ^ term[4] ^ term[5];
    first_carry[1] = majority(term[3], term[4], term[5]) << 1;
    second_sum = first_sum[0] ^ first_carry[0] ^ first_sum[1];
    second_carry = majority(first_sum[0], first_carry[0], first_sum[1]) << 1;
    last_sum = second_sum ^ second_carry ^ first_carry[1];
    last_carry = majority(second_sum, second_carry, first_carry[1]) << 1;
  end

  sid_dp_adder #(
      .WIDTH(PRODUCT_W)
  ) u_final (
      .a_i(last_sum),
      .b_i(last_carry),
      .carry_i(1'b0),
      .sum_o(product_o)
  );

endmodule
