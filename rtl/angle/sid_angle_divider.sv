module sid_angle_divider #(
    parameter int DIVISOR_W = 24,
    parameter int QUOTIENT_W = 56,
    parameter int STEPS_W = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [DIVISOR_W-1:0] remainder_i,
    input logic [QUOTIENT_W-1:0] dividend_i,
    input logic [DIVISOR_W-1:0] divisor_i,
    input logic [STEPS_W-1:0] steps_i,
    output logic busy_o,
    output logic done_o,
    output logic overflow_o,
    output logic [QUOTIENT_W-1:0] quotient_o
);

  logic busy_q;
  logic done_q;
  logic first_q;
  logic overflow_q;
  logic [STEPS_W-1:0] steps_left_q;
  logic [DIVISOR_W-1:0] remainder_q;
  logic [DIVISOR_W-1:0] divisor_q;
  logic [QUOTIENT_W-1:0] dividend_q;
  logic [QUOTIENT_W-1:0] quotient_q;

  logic [DIVISOR_W:0] shifted;
  logic [DIVISOR_W:0] trial;
  logic fits;

  // remainder stays below the divisor, so the shifted value fits one more bit
  assign shifted = {remainder_q, dividend_q[QUOTIENT_W-1]};
  assign trial = shifted - {1'b0, divisor_q};
  assign fits = !trial[DIVISOR_W];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      first_q <= 1'b0;
      overflow_q <= 1'b0;
      steps_left_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i && !busy_q) begin
        busy_q <= 1'b1;
        first_q <= 1'b1;
        steps_left_q <= steps_i;
      end else if (busy_q) begin
        first_q <= 1'b0;
        if (first_q) begin
          overflow_q <= (remainder_q >= divisor_q);
        end
        steps_left_q <= steps_left_q - 1'b1;
        if (steps_left_q == STEPS_W'(1'b1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && !busy_q) begin
      remainder_q <= remainder_i;
      dividend_q  <= dividend_i;
      divisor_q   <= divisor_i;
      quotient_q  <= '0;
    end else if (busy_q) begin
      remainder_q <= fits ? trial[DIVISOR_W-1:0] : shifted[DIVISOR_W-1:0];
      dividend_q  <= dividend_q << 1;
      quotient_q  <= {quotient_q[QUOTIENT_W-2:0], fits};
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign overflow_o = overflow_q;
  assign quotient_o = quotient_q;

endmodule
