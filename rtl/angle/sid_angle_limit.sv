module sid_angle_limit #(
    parameter int WIDTH = 34
) (
    input  logic [WIDTH-1:0] speed_i,
    input  logic [WIDTH-1:0] limit_i,
    output logic             at_least_o
);

  // |speed| >= limit when speed - limit >= 0 or speed + limit - 1 < 0; the inputs are extended so
  // that neither sum overflows
  logic [WIDTH-1:0] minus;
  logic [WIDTH-1:0] plus;

  sid_prefix_adder #(
      .WIDTH(WIDTH)
  ) u_minus (
      .a_i(speed_i),
      .b_i(~limit_i),
      .carry_i(1'b1),
      .sum_o(minus)
  );

  // speed + limit + all ones in one carry-save level
  sid_prefix_adder #(
      .WIDTH(WIDTH)
  ) u_plus (
      .a_i(~(speed_i ^ limit_i)),
      .b_i((speed_i | limit_i) << 1),
      .carry_i(1'b0),
      .sum_o(plus)
  );

  assign at_least_o = !minus[WIDTH-1] || plus[WIDTH-1];

endmodule
