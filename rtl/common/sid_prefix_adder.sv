module sid_prefix_adder #(
    parameter int WIDTH = 32
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o
);

  // Parallel-prefix carries (Kogge-Stone). Synthesis builds a written + as a ripple of full adders,
  // which is too slow for the wide adds of the angle, speed and resolver paths.
  logic [WIDTH-1:0] propagate;
  logic [WIDTH-1:0] group_generate;
  logic [WIDTH-1:0] group_propagate;

  always_comb begin
    propagate = a_i ^ b_i;
    group_generate = a_i & b_i;
    group_generate[0] = group_generate[0] | (propagate[0] & carry_i);
    group_propagate = propagate;
    for (int span = 1; span < WIDTH; span = 2 * span) begin
      for (int bit_index = WIDTH - 1; bit_index >= span; bit_index--) begin
        group_generate[bit_index] = group_generate[bit_index] |
            (group_propagate[bit_index] & group_generate[bit_index-span]);
        group_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
      end
    end
  end

  assign sum_o = propagate ^ {group_generate[WIDTH-2:0], carry_i};

endmodule
