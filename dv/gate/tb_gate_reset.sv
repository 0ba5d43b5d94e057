module tb_gate_reset #(
    parameter int RESET_EDGES = 1
);
  timeunit 1ns; timeprecision 1ps;
  import sid_pkg::*;

  localparam real CLOCK_PERIOD_NS = 2.5;
  localparam int WATCH_CYCLES = 1000;

  // Every register is reset at the first clock edge of a reset, because both resets are
  // synchronous and every clock gate is enabled while a reset is asserted, so each output
  // must be known from that edge on.
  localparam int KNOWN_LIMIT = 1;

  logic clk = 1'b0;
  logic rst_n = RESET_EDGES == 0;
  logic presetn = RESET_EDGES == 0;

  always #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [NUM_CH-1:0] sd_clk;
  logic [NUM_GATES-1:0] gate;
  logic [NUM_IRQ-1:0] irq;
  logic res_exc;
  logic res_exc_en;

  // bus idle, modulators and encoders quiet, no driver fault
  sid_foc_top u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .presetn_i(presetn),
      .paddr_i('0),
      .psel_i(1'b0),
      .penable_i(1'b0),
      .pwrite_i(1'b0),
      .pwdata_i('0),
      .pstrb_i('0),
      .pprot_i('0),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .sd_clk_o(sd_clk),
      .sd_clk_ret_i('0),
      .sd_data_i('0),
      .enc_a_i('0),
      .enc_b_i('0),
      .enc_z_i('0),
      .hall_i('0),
      .drv_fault_ni('1),
      .gate_o(gate),
      .irq_o(irq),
      .res_exc_o(res_exc),
      .res_exc_en_o(res_exc_en)
  );

  localparam int OUTPUTS = 7;
  string names[OUTPUTS] = '{
      "gate_o", "sd_clk_o", "pready_o", "pslverr_o", "irq_o", "res_exc_o", "res_exc_en_o"
  };

  // edges from the first reset edge after which each output was last unknown
  int known_from[OUTPUTS];
  int edges = 0;
  int failures = 0;

  function automatic bit output_unknown(input int index);
    case (index)
      0: return $isunknown(gate);
      1: return $isunknown(sd_clk);
      2: return $isunknown(pready);
      3: return $isunknown(pslverr);
      4: return $isunknown(irq);
      5: return $isunknown(res_exc);
      default: return $isunknown(res_exc_en);
    endcase
  endfunction

  initial begin
    // the registers start unknown, so the outputs are unknown before the first edge
    #(CLOCK_PERIOD_NS / 4.0);
    for (int i = 0; i < OUTPUTS; i++) begin
      known_from[i] = output_unknown(i) ? 1 : 0;
      $display("%s before the first edge: %s", names[i], known_from[i] ? "unknown" : "known");
    end

    // outputs are sampled half a cycle after each edge
    repeat (RESET_EDGES + WATCH_CYCLES) begin
      @(posedge clk);
      edges++;
      if (edges == RESET_EDGES) begin
        rst_n   <= 1'b1;
        presetn <= 1'b1;
      end
      @(negedge clk);
      for (int i = 0; i < OUTPUTS; i++) begin
        if (output_unknown(i)) known_from[i] = edges + 1;
      end
    end

    for (int i = 0; i < OUTPUTS; i++) begin
      if (known_from[i] > KNOWN_LIMIT) begin
        failures++;
        $display("ERROR %s known only from edge %0d of the reset on (limit %0d)", names[i],
                 known_from[i], KNOWN_LIMIT);
      end else begin
        $display("%s known from edge %0d of the reset on (limit %0d), through %0d cycles after it",
                 names[i], known_from[i], KNOWN_LIMIT, WATCH_CYCLES);
      end
    end
    if (failures == 0) $display("TEST PASSED reset_from_x");
    else $error("TEST FAILED reset_from_x: %0d outputs late", failures);
    $finish;
  end

endmodule
