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

  localparam int SPLIT = OPERAND_W / 2;
  localparam int PARTIAL_W = OPERAND_W + SPLIT + 1;

  logic signed [PARTIAL_W-1:0] partial_low;
  logic signed [PARTIAL_W-1:0] partial_high;
  logic signed [PARTIAL_W-1:0] partial_low_q;
  logic signed [PARTIAL_W-1:0] partial_high_q;

  // stage 1, partial products of the low and high halves of b
  assign partial_low  = a_i * $signed({1'b0, b_i[SPLIT-1:0]});
  assign partial_high = a_i * $signed(b_i[OPERAND_W-1:SPLIT]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      partial_low_q  <= '0;
      partial_high_q <= '0;
    end else begin
      partial_low_q  <= partial_low;
      partial_high_q <= partial_high;
    end
  end

  // stage 2, final add
  assign product_o = (PRODUCT_W'(partial_high_q) <<< SPLIT) + PRODUCT_W'(partial_low_q);

endmodule
