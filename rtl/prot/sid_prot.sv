module sid_prot
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_LEGS*NUM_AXES-1:0] drv_fault_ni,
    output logic [NUM_GATES-1:0] gate_o,
    sid_cfg_if.prot cfg,
    sid_comp_if.prot comp,
    sid_fault_if.prot fault,
    sid_gate_if.prot gate,
    sid_trip_if.prot trip,
    sid_pm_if.unit pm
);

  localparam int COUNT_W = 16;
  localparam logic [NUM_CAUSES-1:0] RESET_CAUSES = NUM_CAUSES'(1) << CAUSE_RESET;
  localparam logic [NUM_CAUSES-1:0] CAUSE_MASK = ~RESET_CAUSES;
  localparam logic [DEAD_W-1:0] DEAD_MAX = '1;

  typedef logic [NUM_CAUSES-1:0] cause_t;

  // driver faults
  logic [NUM_LEGS*NUM_AXES-1:0] drv_fault_n;

  sid_sync #(
      .WIDTH(NUM_LEGS * NUM_AXES),
      .RESET_VALUE('1)
  ) u_drv_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(drv_fault_ni),
      .q_o(drv_fault_n)
  );

  // live conditions and latches
  cause_t [NUM_AXES-1:0] live;
  cause_t [NUM_AXES-1:0] enable;
  cause_t [NUM_AXES-1:0] scope;
  cause_t latched_q[NUM_AXES];
  logic [NUM_LEGS-1:0] both[NUM_AXES];
  logic [NUM_AXES-1:0] conflict;
  logic [NUM_AXES-1:0] scope_trip;
  logic [NUM_AXES-1:0] tripped;
  logic [NUM_AXES-1:0] tripped_q;
  logic [NUM_AXES-1:0] override;
  logic [NUM_AXES-1:0] override_q;
  logic [NUM_AXES-1:0] disabled;
  sid_safe_e safe_q[NUM_AXES];
  logic [NUM_AXES-1:0] safe_short;
  sid_safe_e safe[NUM_AXES];
  logic [NUM_AXES-1:0][NUM_LEGS-1:0][DEAD_W-1:0] dead_high;
  logic [NUM_AXES-1:0][NUM_LEGS-1:0][DEAD_W-1:0] dead_low;

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_cause
    for (genvar k = 0; k < NUM_LEGS; k++) begin : g_leg
      assign both[n][k] = gate.request[n][2*k] && gate.request[n][2*k+1];
      assign dead_high[n][k] = gate.dead_high[n][k];
      assign dead_low[n][k] = gate.dead_low[n][k];
    end

    assign conflict[n] = |both[n];

    always_comb begin
      live[n] = '0;
      live[n][CAUSE_CMP_HIGH0+:CH_PER_AXIS] = comp.over_high[n];
      live[n][CAUSE_CMP_LOW0+:CH_PER_AXIS] = comp.under_low[n];
      live[n][CAUSE_DRV_FAULT0+:NUM_LEGS] = ~drv_fault_n[NUM_LEGS*n+:NUM_LEGS];
      live[n][CAUSE_ENCODER] = fault.encoder[n];
      live[n][CAUSE_STUCK] = fault.stuck[n];
      live[n][CAUSE_CLK_MISSING] = fault.clk_missing[n];
      live[n][CAUSE_LOCK] = fault.lock_fault[n];
      live[n][CAUSE_OVERRUN] = fault.overrun[n];
      live[n][CAUSE_MISSED] = fault.missed[n];
      live[n][CAUSE_GATE_CONFLICT] = conflict[n];
    end

    assign enable[n] = cfg.cfg[n][CFG_PROT_FIRST][NUM_CAUSES-1:0] & CAUSE_MASK;
    assign scope[n] = cfg.cfg[n][CFG_PROT_FIRST+1][NUM_CAUSES-1:0] & CAUSE_MASK;
    assign scope_trip[n] = |(latched_q[n] & scope[n]);

    // re-arm clears only causes whose condition has gone
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        latched_q[n] <= RESET_CAUSES;
      end else if (cfg.rearm[n]) begin
        latched_q[n] <= (latched_q[n] & live[n]) | (live[n] & enable[n]);
      end else begin
        latched_q[n] <= latched_q[n] | (live[n] & enable[n]);
      end
    end
  end

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_trip
    assign tripped[n] = (|latched_q[n]) || (|scope_trip);
    assign disabled[n] = !cfg.axis_enable[n] || pm.parked;
    assign override[n] = tripped[n] || disabled[n];
    assign safe[n] = tripped_q[n] ? safe_q[n] : cfg.safe_state[n];
    assign safe_short[n] = safe[n] == SAFE_LOW_SHORT;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tripped_q  <= '0;
      override_q <= '0;
      for (int n = 0; n < NUM_AXES; n++) begin
        safe_q[n] <= SAFE_ALL_OFF;
      end
    end else begin
      tripped_q  <= tripped;
      override_q <= override;
      for (int n = 0; n < NUM_AXES; n++) begin
        safe_q[n] <= safe[n];
      end
    end
  end

  // gate stage with dead-time guard
  logic [NUM_GATES-1:0] target;
  logic [NUM_GATES-1:0] gate_d;
  logic [NUM_GATES-1:0] gate_q;
  logic [DEAD_W-1:0] off_count_q[NUM_GATES];

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis
    for (genvar k = 0; k < NUM_LEGS; k++) begin : g_leg
      localparam int HIGH = GATES_PER_AXIS * n + 2 * k;
      localparam int LOW = HIGH + 1;

      always_comb begin
        if (tripped[n]) begin
          target[HIGH] = 1'b0;
          target[LOW]  = safe_short[n];
        end else if (disabled[n] || both[n][k]) begin
          target[HIGH] = 1'b0;
          target[LOW]  = 1'b0;
        end else begin
          target[HIGH] = gate.request[n][2*k];
          target[LOW]  = gate.request[n][2*k+1];
        end
      end

      assign gate_d[HIGH] = target[HIGH] && (gate_q[HIGH] || off_count_q[LOW] >= dead_high[n][k]);
      assign gate_d[LOW]  = target[LOW] && (gate_q[LOW] || off_count_q[HIGH] >= dead_low[n][k]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gate_q <= '0;
      for (int g = 0; g < NUM_GATES; g++) begin
        off_count_q[g] <= '0;
      end
    end else begin
      gate_q <= gate_d;
      for (int g = 0; g < NUM_GATES; g++) begin
        if (gate_d[g]) begin
          off_count_q[g] <= '0;
        end else if (off_count_q[g] != DEAD_MAX) begin
          off_count_q[g] <= off_count_q[g] + DEAD_W'(1);
        end
      end
    end
  end

  assign gate_o = gate_q;

  // trip counts
  logic [COUNT_W-1:0] trips_q[NUM_AXES];
  logic [NUM_AXES-1:0] trip_start;

  assign trip_start = tripped & ~tripped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        trips_q[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (trip_start[n]) begin
          trips_q[n] <= trips_q[n] + COUNT_W'(1);
        end
      end
    end
  end

  // outputs
  assign trip.tripped  = tripped;
  assign trip.override = override;
  assign trip.released = override_q & ~override;
  assign cfg.evt_trip  = trip_start;

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_status
    assign cfg.prot_status[n][0] = 32'(latched_q[n]);
    assign cfg.prot_status[n][1] = 32'(live[n]);
    assign cfg.prot_status[n][2] = {
      24'd0, scope_trip, 1'b0, safe_short[n], override[n], tripped[n]
    };
    assign cfg.prot_status[n][3] = 32'(gate_q[GATES_PER_AXIS*n+:GATES_PER_AXIS]);
    assign cfg.prot_status[n][4] = 32'(trips_q[n]);
    assign cfg.prot_status[n][5] = '0;
    assign cfg.prot_status[n][6] = '0;
    assign cfg.prot_status[n][7] = '0;
  end

endmodule
