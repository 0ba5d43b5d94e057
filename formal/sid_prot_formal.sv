module sid_prot_formal
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_LEGS*NUM_AXES-1:0] drv_fault_ni,
    input logic [NUM_AXES-1:0] axis_enable,
    input sid_safe_e safe_state[NUM_AXES],
    input logic [NUM_AXES-1:0] rearm,
    input sid_word_t prot_enable[NUM_AXES],
    input sid_word_t prot_scope[NUM_AXES],
    input logic [DEAD_W-1:0] dead_high[NUM_AXES][NUM_LEGS],
    input logic [DEAD_W-1:0] dead_low[NUM_AXES][NUM_LEGS],
    input logic [CH_PER_AXIS-1:0] over_high[NUM_AXES],
    input logic [CH_PER_AXIS-1:0] under_low[NUM_AXES],
    input logic [NUM_AXES-1:0] stuck,
    input logic [NUM_AXES-1:0] clk_missing,
    input logic [NUM_AXES-1:0] lock_fault,
    input logic [NUM_AXES-1:0] encoder,
    input logic [NUM_AXES-1:0] overrun,
    input logic [NUM_AXES-1:0] missed,
    input logic [GATES_PER_AXIS-1:0] request[NUM_AXES],
    input logic parked
);

  localparam logic [GATES_PER_AXIS-1:0] HIGH_SIDES = 6'b010101;
  localparam int COMPARATOR_CAUSES = 2 * CH_PER_AXIS;

  // unit under proof
  sid_cfg_if cfg ();
  sid_comp_if comp ();
  sid_fault_if faults ();
  sid_gate_if gate ();
  sid_trip_if trip ();
  sid_pm_if pm ();
  logic [NUM_GATES-1:0] gate_o;

  always_comb begin
    cfg.axis_enable = axis_enable;
    cfg.rearm = rearm;
    for (int n = 0; n < NUM_AXES; n++) begin
      cfg.safe_state[n] = safe_state[n];
      cfg.cfg[n] = '0;
      cfg.cfg[n][CFG_PROT_FIRST] = prot_enable[n];
      cfg.cfg[n][CFG_PROT_FIRST+1] = prot_scope[n];
      comp.over_high[n] = over_high[n];
      comp.under_low[n] = under_low[n];
      gate.request[n] = request[n];
      gate.dead_high[n] = dead_high[n];
      gate.dead_low[n] = dead_low[n];
    end
    faults.stuck = stuck;
    faults.clk_missing = clk_missing;
    faults.lock_fault = lock_fault;
    faults.encoder = encoder;
    faults.overrun = overrun;
    faults.missed = missed;
    pm.parked = parked;
  end

  sid_prot u_prot (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .drv_fault_ni(drv_fault_ni),
      .gate_o(gate_o),
      .cfg(cfg),
      .comp(comp),
      .fault(faults),
      .gate(gate),
      .trip(trip),
      .pm(pm)
  );

  // reset in the first cycle, free afterwards
  logic initialized = 1'b0;
  logic rst_q;

  always_ff @(posedge clk_i) begin
    initialized <= 1'b1;
    rst_q <= rst_ni;
  end

  always_comb begin
    if (!initialized) begin
      assume (!rst_ni);
    end
  end

  logic checking;
  assign checking = initialized && rst_ni && rst_q;

  // dead times of the previous cycle
  logic [NUM_AXES-1:0][NUM_LEGS-1:0][DEAD_W-1:0] dead_high_q;
  logic [NUM_AXES-1:0][NUM_LEGS-1:0][DEAD_W-1:0] dead_low_q;

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      for (int k = 0; k < NUM_LEGS; k++) begin
        dead_high_q[n][k] <= dead_high[n][k];
        dead_low_q[n][k]  <= dead_low[n][k];
      end
    end
  end

  // consecutive cycles each gate has been off at gate_o, saturating
  logic [NUM_GATES-1:0][DEAD_W-1:0] off_run_q;
  logic [NUM_GATES-1:0] gate_q;

  always_ff @(posedge clk_i) begin
    gate_q <= gate_o;
    for (int g = 0; g < NUM_GATES; g++) begin
      if (!rst_ni || gate_o[g]) begin
        off_run_q[g] <= '0;
      end else if (off_run_q[g] != '1) begin
        off_run_q[g] <= off_run_q[g] + 1'b1;
      end
    end
  end

  // comparator trip conditions, two cycles of history
  logic [COMPARATOR_CAUSES-1:0] comparator_flags;
  logic [NUM_AXES-1:0] comparator_trip;
  logic [NUM_AXES-1:0] comparator_trip_q;
  logic [NUM_AXES-1:0] comparator_trip_q2;
  logic [NUM_AXES-1:0] tripped_q;
  logic [NUM_AXES-1:0] all_off_q;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      comparator_flags   = {under_low[n], over_high[n]};
      comparator_trip[n] = |(comparator_flags & prot_enable[n][COMPARATOR_CAUSES-1:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    comparator_trip_q <= rst_ni ? comparator_trip : '0;
    comparator_trip_q2 <= rst_ni ? comparator_trip_q : '0;
    tripped_q <= trip.tripped;
    all_off_q <= trip.tripped & ~u_prot.safe_short;
  end

  // The guard never counts more off cycles than gate_o shows. With the latch check below this
  // makes the proof inductive for every dead time.
  logic [NUM_GATES-1:0][DEAD_W-1:0] off_seen;
  logic [NUM_GATES-1:0][DEAD_W-1:0] guard_count;

  always_comb begin
    for (int g = 0; g < NUM_GATES; g++) begin
      guard_count[g] = u_prot.off_count_q[g];
      if (gate_o[g]) begin
        off_seen[g] = '0;
      end else if (off_run_q[g] == '1) begin
        off_seen[g] = '1;
      end else begin
        off_seen[g] = off_run_q[g] + 1'b1;
      end
    end
  end

  for (genvar g = 0; g < NUM_GATES; g++) begin : g_guard
    assert property (@(posedge clk_i) !checking || (guard_count[g] <= off_seen[g]));
    assert property (@(posedge clk_i) !checking || (u_prot.gate_q[g] == gate_o[g]));
  end

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis
    localparam int BASE = GATES_PER_AXIS * n;

    // trip bound from the comparator flag, and while tripped
    assert property (@(posedge clk_i) !checking || !comparator_trip_q[n] || trip.tripped[n]);
    assert property (@(posedge clk_i)
        !checking || !comparator_trip_q2[n] || ((gate_o[BASE+:GATES_PER_AXIS] & HIGH_SIDES) == '0));
    assert property (@(posedge clk_i)
        !checking || !tripped_q[n] || ((gate_o[BASE+:GATES_PER_AXIS] & HIGH_SIDES) == '0));
    assert property (@(posedge clk_i)
        !checking || !all_off_q[n] || (gate_o[BASE+:GATES_PER_AXIS] == '0));

    for (genvar k = 0; k < NUM_LEGS; k++) begin : g_leg
      localparam int HIGH = BASE + 2 * k;
      localparam int LOW = HIGH + 1;

      // never both gates of a leg
      assert property (@(posedge clk_i) !checking || !(gate_o[HIGH] && gate_o[LOW]));

      // every off-to-on edge after the other gate's dead time
      assert property (@(posedge clk_i)
          !checking || !(gate_o[HIGH] && !gate_q[HIGH]) || (off_run_q[LOW] >= dead_high_q[n][k]));
      assert property (@(posedge clk_i)
          !checking || !(gate_o[LOW] && !gate_q[LOW]) || (off_run_q[HIGH] >= dead_low_q[n][k]));
    end
  end

endmodule
