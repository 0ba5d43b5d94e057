module sid_foc_top
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,

    // host
    input logic [PADDR_W-1:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,

    // sigma-delta modulators
    output logic [NUM_CH-1:0] sd_clk_o,
    input logic [NUM_AXES-1:0] sd_clk_ret_i,
    input logic [NUM_CH-1:0] sd_data_i,

    // position sensors
    input logic [NUM_AXES-1:0] enc_a_i,
    input logic [NUM_AXES-1:0] enc_b_i,
    input logic [NUM_AXES-1:0] enc_z_i,
    input logic [3*NUM_AXES-1:0] hall_i,

    // gate drivers
    input logic [NUM_LEGS*NUM_AXES-1:0] drv_fault_ni,
    output logic [NUM_GATES-1:0] gate_o,

    output logic [NUM_IRQ-1:0] irq_o
);

  // units are added here as they land

endmodule
