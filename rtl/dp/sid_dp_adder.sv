module sid_dp_adder #(
    parameter int WIDTH = 32
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o
);

  // Written as Kogge-Stone prefix logic because synthesis builds a + as a ripple of full adders,
  // which leaves the wide adds of the datapath too little margin at the slow corner. Position k
  // of the spans holds the carry into bit k, so the carry in is the generate of position 0.
  logic [WIDTH-1:0] half_sum;
  logic [WIDTH-1:0] generate_span;
  logic [WIDTH-1:0] propagate_span;

  always_comb begin
    half_sum = a_i ^ b_i;
    generate_span = {a_i[WIDTH-2:0] & b_i[WIDTH-2:0], carry_i};
    propagate_span = {half_sum[WIDTH-2:0], 1'b0};
    for (int distance = 1; distance < WIDTH; distance = 2 * distance) begin
      for (int position = WIDTH - 1; position >= distance; position--) begin
        generate_span[position] = generate_span[position] |
            (propagate_span[position] & generate_span[position-distance]);
        propagate_span[position] = propagate_span[position] & propagate_span[position-distance];
      end
    end
  end

  assign sum_o = half_sum ^ generate_span;

endmodule
