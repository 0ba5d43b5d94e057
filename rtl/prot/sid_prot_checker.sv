module sid_prot_checker
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_GATES-1:0] gate_o,
    input logic [NUM_AXES-1:0] tripped,
    input logic [NUM_AXES-1:0] safe_short,
    input logic [NUM_AXES-1:0][NUM_CAUSES-1:0] live,
    input logic [NUM_AXES-1:0][NUM_CAUSES-1:0] enable,
    input logic [NUM_AXES-1:0][NUM_LEGS-1:0][DEAD_W-1:0] dead_high,
    input logic [NUM_AXES-1:0][NUM_LEGS-1:0][DEAD_W-1:0] dead_low,
    input logic [DEAD_W-1:0] guard_count[NUM_GATES]
);

  localparam logic [GATES_PER_AXIS-1:0] HIGH_SIDES = 6'b010101;
  localparam int COMPARATOR_CAUSES = 2 * CH_PER_AXIS;
  localparam int TRIP_CYCLES = 2;

  // own off counters, and the dead times of the previous cycle
  logic [NUM_GATES-1:0][DEAD_W:0] off_count;
  logic [NUM_GATES-1:0][DEAD_W+1:0] run_off;
  logic [NUM_GATES-1:0][DEAD_W+1:0] run_off_q;
  logic [NUM_AXES-1:0][NUM_LEGS-1:0][DEAD_W-1:0] dead_high_q;
  logic [NUM_AXES-1:0][NUM_LEGS-1:0][DEAD_W-1:0] dead_low_q;

  always_comb begin
    for (int g = 0; g < NUM_GATES; g++) begin
      run_off[g] = gate_o[g] ? '0 : {1'b0, off_count[g]} + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      off_count <= '0;
      run_off_q <= '0;
      dead_high_q <= '0;
      dead_low_q <= '0;
    end else begin
      for (int g = 0; g < NUM_GATES; g++) begin
        if (gate_o[g]) begin
          off_count[g] <= '0;
        end else if (off_count[g] != '1) begin
          off_count[g] <= off_count[g] + 1'b1;
        end
      end
      run_off_q   <= run_off;
      dead_high_q <= dead_high;
      dead_low_q  <= dead_low;
    end
  end

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis
    logic comparator_trip;
    assign comparator_trip = |(live[n][COMPARATOR_CAUSES-1:0] & enable[n][COMPARATOR_CAUSES-1:0]);

    for (genvar k = 0; k < NUM_LEGS; k++) begin : g_leg
      localparam int HIGH = GATES_PER_AXIS * n + 2 * k;
      localparam int LOW = HIGH + 1;

      a_guard_high :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          {2'b0, guard_count[HIGH]} <= run_off[HIGH]);

      a_guard_low :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          {2'b0, guard_count[LOW]} <= run_off[LOW]);

      a_exclusive :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(gate_o[HIGH] && gate_o[LOW]));

      a_gap_high :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !gate_o[HIGH] |=> (!gate_o[HIGH] || run_off_q[LOW] >= {2'b0, dead_high_q[n][k]}));

      a_gap_low :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !gate_o[LOW] |=> (!gate_o[LOW] || run_off_q[HIGH] >= {2'b0, dead_low_q[n][k]}));
    end

    a_trip_high_off :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tripped[n] |=> (gate_o[GATES_PER_AXIS*n+:GATES_PER_AXIS] & HIGH_SIDES) == '0);

    a_trip_all_off :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (tripped[n] && !safe_short[n]) |=> gate_o[GATES_PER_AXIS*n+:GATES_PER_AXIS] == '0);

    logic comparator_trip_q;

    always_ff @(posedge clk_i) begin
      comparator_trip_q <= rst_ni && comparator_trip;
    end

    a_comparator_latch :
    assert property (@(posedge clk_i) disable iff (!rst_ni) comparator_trip_q |-> tripped[n]);

    a_comparator_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        comparator_trip |-> ##TRIP_CYCLES
        (gate_o[GATES_PER_AXIS*n+:GATES_PER_AXIS] & HIGH_SIDES) == '0);
  end

endmodule
