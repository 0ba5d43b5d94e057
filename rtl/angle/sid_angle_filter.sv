module sid_angle_filter #(
    parameter int WIDTH = 1,
    parameter int LENGTH_W = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic load_i,
    input logic [LENGTH_W-1:0] length_i,
    input logic [WIDTH-1:0] level_i,
    output logic [WIDTH-1:0] level_o
);

  logic [WIDTH-1:0] level_q;
  logic [LENGTH_W-1:0] count_q[WIDTH];

  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        level_q[bit_index] <= 1'b0;
        count_q[bit_index] <= '0;
      end else if (load_i || (level_i[bit_index] == level_q[bit_index])) begin
        level_q[bit_index] <= level_i[bit_index];
        count_q[bit_index] <= '0;
      end else if (count_q[bit_index] >= length_i) begin
        level_q[bit_index] <= level_i[bit_index];
        count_q[bit_index] <= '0;
      end else begin
        count_q[bit_index] <= count_q[bit_index] + 1'b1;
      end
    end
  end

  assign level_o = level_q;

endmodule
