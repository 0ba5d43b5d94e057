module sid_sdm_divider
  import sid_pkg::*;
  import sid_sdm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [DIV_W-1:0] div_i,
    output logic [DIV_W-1:0] div_o,
    output logic [DIV_W-1:0] div_next_o,
    output logic [DIV_W-1:0] count_o,
    output logic load_o,
    output logic tick_o,
    output logic high_o
);

  logic [DIV_W-1:0] div_next;
  logic [DIV_W-1:0] div_q;
  logic [DIV_W-1:0] count_q;
  logic [DIV_W-1:0] half;
  logic period_end;

  // clamped divider
  always_comb begin
    div_next = div_i;
    if (div_i < DIV_LOW) begin
      div_next = DIV_LOW;
    end else if (div_i > DIV_HIGH) begin
      div_next = DIV_HIGH;
    end
  end

  assign period_end = count_q == div_q - 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
      div_q   <= div_next;
    end else if (period_end) begin
      count_q <= '0;
      div_q   <= div_next;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  assign half = div_q >> 1;

  assign div_o = div_q;
  assign div_next_o = div_next;
  assign count_o = count_q;
  assign load_o = period_end;
  assign tick_o = count_q == '0;
  assign high_o = count_q < half;

endmodule
