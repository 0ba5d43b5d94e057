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

  logic signed [PARTIAL_W-1:0] partial  [PARTS];
  logic signed [PARTIAL_W-1:0] partial_q[PARTS];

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

  // stage 2, final add
  always_comb begin
    product_o = '0;
    for (int k = 0; k < PARTS; k++) begin
      product_o = product_o + (PRODUCT_W'(partial_q[k]) <<< (k * PART_W));
    end
  end

endmodule
