module sid_sdm_cic
  import sid_sdm_pkg::*;
#(
    parameter int WIDTH = 25,
    parameter bit RAIL  = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // stage strobes from the decimation control
    input logic clear_i,
    input logic integrate_i,
    input logic stage2_i,
    input logic stage3_i,
    input logic comb1_i,
    input logic comb2_i,
    input logic comb3_i,
    input logic write_i,

    input logic [ORDER_W-1:0] order_i,
    input logic bit_i,
    input logic [WIDTH-1:0] half_i,
    // only a filter with the rail flag reads its full scale
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [WIDTH-1:0] full_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [WIDTH-1:0] value_o,
    output logic [WIDTH-1:0] value_next_o,
    output logic rail_o
);

  logic [WIDTH-1:0] integ1_q;
  logic [WIDTH-1:0] integ2_q;
  logic [WIDTH-1:0] integ3_q;
  logic [WIDTH-1:0] tap;
  logic [WIDTH-1:0] delay1_q;
  logic [WIDTH-1:0] delay2_q;
  logic [WIDTH-1:0] delay3_q;
  logic [WIDTH-1:0] offset_q;
  logic [WIDTH-1:0] comb1_q;
  logic [WIDTH-1:0] comb2_q;
  logic [WIDTH-1:0] value_next;
  logic [WIDTH-1:0] value_q;

  // integrator tap by order
  always_comb begin
    case (order_i)
      ORDER_ONE: tap = integ1_q;
      ORDER_TWO: tap = integ2_q;
      default:   tap = integ3_q;
    endcase
  end

  // the last comb stage and the offset share one subtraction
  assign value_next = comb2_q - offset_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      integ1_q <= '0;
      integ2_q <= '0;
      integ3_q <= '0;
      delay1_q <= '0;
      delay2_q <= '0;
      delay3_q <= '0;
      comb1_q  <= '0;
      comb2_q  <= '0;
    end else begin
      // integrators, one per cycle
      if (integrate_i) begin
        integ1_q <= integ1_q + WIDTH'(bit_i);
      end
      if (stage2_i) begin
        integ2_q <= integ2_q + integ1_q;
      end
      if (stage3_i) begin
        integ3_q <= integ3_q + integ2_q;
      end

      // combs, one per cycle
      if (comb1_i) begin
        comb1_q  <= tap - delay1_q;
        delay1_q <= tap;
      end
      if (comb2_i) begin
        if (order_i == ORDER_ONE) begin
          comb2_q <= comb1_q;
        end else begin
          comb2_q  <= comb1_q - delay2_q;
          delay2_q <= comb1_q;
        end
      end
      if (comb3_i && order_i != ORDER_ONE && order_i != ORDER_TWO) begin
        delay3_q <= comb2_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      offset_q <= '0;
      value_q  <= '0;
    end else begin
      offset_q <= delay3_q + half_i;
      if (clear_i) begin
        value_q <= '0;
      end else if (write_i) begin
        value_q <= value_next;
      end
    end
  end

  // raw output at 0 or full scale, both found by equality with the last comb register
  if (RAIL) begin : g_rail
    logic [WIDTH-1:0] top_q;
    logic rail_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        top_q  <= '0;
        rail_q <= 1'b0;
      end else begin
        top_q <= delay3_q + full_i;
        if (clear_i) begin
          rail_q <= 1'b0;
        end else if (write_i) begin
          rail_q <= comb2_q == delay3_q || comb2_q == top_q;
        end
      end
    end

    assign rail_o = rail_q;
  end else begin : g_no_rail
    assign rail_o = 1'b0;
  end

  assign value_o = value_q;
  assign value_next_o = value_next;

endmodule
