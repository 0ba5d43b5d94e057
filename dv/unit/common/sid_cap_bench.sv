module sid_cap_bench
  import sid_pkg::*;
#(
    parameter string NAME = "tb_cap",
    parameter longint WATCHDOG_CYCLES = 1_000_000
) (
    output logic clk_o,
    output logic clk_cap_o,
    input  logic rst_ni,

    // stimulus, changed by the testbench just after a falling edge
    input logic arm_i,
    input logic fault_trigger_i,
    input logic [CAP_POST_W-1:0] post_i,
    input logic sw_trigger_i,
    input logic [NUM_AXES-1:0] select_i,
    input logic [NUM_AXES-1:0] tripped_i,
    input logic parked_i,
    input logic record_valid_i,
    input logic [CAP_RECORD_W-1:0] record_data_i,
    input logic read_i,
    input logic [CAP_SLOT_W-1:0] slot_i,
    input logic [CAP_WORD_W-1:0] word_i,

    sid_cfg_if cfg,
    sid_pm_if pm,
    sid_trip_if trip,
    sid_record_if rec,
    sid_cap_bus_if bus
);

  initial begin
    clk_o = 1'b0;
    forever #1 clk_o = ~clk_o;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk_o);
    $display("TEST FAILED %s (watchdog at cycle %0d)", NAME, WATCHDOG_CYCLES);
    $error("watchdog");
    $finish;
  end

  sid_cap u_dut (
      .clk_i(clk_o),
      .clk_cap_i(clk_cap_o),
      .rst_ni(rst_ni),
      .cfg(cfg),
      .pm(pm),
      .trip(trip),
      .rec(rec),
      .bus(bus)
  );

  // capture clock gate as the power manager drives it
  logic enable_q;

  always_ff @(posedge clk_o) begin
    if (!rst_ni) begin
      enable_q <= 1'b1;
    end else begin
      enable_q <= pm.cap_busy && !pm.parked;
    end
  end

  assign pm.en_cap = enable_q || !rst_ni;

  sid_clock_gate u_gate (
      .clk_i(clk_o),
      .en_i(pm.en_cap),
      .test_en_i(1'b0),
      .clk_o(clk_cap_o)
  );

  // The inputs reach the unit by continuous assignment, so a value set after a falling edge is
  // sampled at the next rising edge, with no race against a process that copies it there.
  sid_word_t control;

  always_comb begin
    control = '0;
    control[CAP_CTRL_ARM] = arm_i;
    control[CAP_CTRL_FAULT_TRIGGER] = fault_trigger_i;
    control[CAP_CTRL_POST_LSB+:CAP_POST_W] = post_i;
  end

  assign cfg.cap_ctrl = control;
  assign cfg.cap_trigger_sw = sw_trigger_i;
  assign cfg.capture_select = select_i;
  assign trip.tripped = tripped_i;
  assign trip.override = tripped_i;
  assign trip.released = '0;
  assign pm.parked = parked_i;
  assign rec.valid = record_valid_i;
  assign rec.data = record_data_i;
  assign bus.read = read_i;
  assign bus.slot = slot_i;
  assign bus.word = word_i;

endmodule
