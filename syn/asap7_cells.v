// port declarations of the library cells that the wrappers instantiate in synthesis
module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);
endmodule

module fakeram7_256x32 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [7:0]  addr_in,
    input  [31:0] wd_in,
    output [31:0] rd_out
);
endmodule
