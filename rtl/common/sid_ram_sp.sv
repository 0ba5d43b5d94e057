module sid_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 128
) (
    input logic clk_i,
    input logic ce_i,
    input logic we_i,
    input logic [$clog2(DEPTH)-1:0] addr_i,
    input logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int BITS = DEPTH * WIDTH;
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_WIDTH = 32;
  localparam int FLOP_MAX_BITS = 4096;

  if (BITS > FLOP_MAX_BITS) begin : g_macro
    if (DEPTH == MACRO_DEPTH && WIDTH % MACRO_WIDTH == 0) begin : g_256x32
      // one 256x32 macro per 32-bit slice, all on one address
      for (genvar slice = 0; slice < WIDTH / MACRO_WIDTH; slice++) begin : g_slice
        fakeram7_256x32 u_ram (
            .clk(clk_i),
            .ce_in(ce_i),
            .we_in(we_i),
            .addr_in(addr_i),
            .wd_in(wdata_i[MACRO_WIDTH*slice+:MACRO_WIDTH]),
            .rd_out(rdata_o[MACRO_WIDTH*slice+:MACRO_WIDTH])
        );
      end
    end else begin : g_unsupported
      $error("sid_ram_sp: no macro for this size");
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    // read data holds until the next read, as the macro does
    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

endmodule
