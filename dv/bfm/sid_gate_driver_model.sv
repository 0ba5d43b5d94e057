module sid_gate_driver_model #(
    parameter int NUM_AXES = 4,
    parameter int NUM_LEGS = NUM_AXES * 3
) (
    input logic clk_i,
    input logic [2*NUM_LEGS-1:0] gate_i,
    output logic [NUM_LEGS-1:0] drv_fault_no
);
  timeunit 1ns; timeprecision 1ps;


  // dead times in clk_i cycles per axis, as programmed in the design
  int dead_high[NUM_AXES];
  int dead_low[NUM_AXES];
  bit check_enable = 1'b1;
  bit verbose = 1'b1;

  // findings
  int shoot_through[NUM_AXES];
  int dead_violation[NUM_AXES];
  int edges[2*NUM_LEGS];
  int on_cycles[2*NUM_LEGS];
  int min_on[2*NUM_LEGS];
  int min_off[2*NUM_LEGS];
  longint cycle;

  logic [NUM_LEGS-1:0] fault_level;
  logic [2*NUM_LEGS-1:0] gate_q;
  longint rise_at[2*NUM_LEGS];
  longint fall_at[2*NUM_LEGS];
  bit ever_on[2*NUM_LEGS];

  initial begin
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      dead_high[axis] = 0;
      dead_low[axis]  = 0;
    end
    fault_level = '0;
    gate_q = '0;
    cycle = 0;
    clear();
  end

  assign drv_fault_no = ~fault_level;

  function automatic void clear();
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      shoot_through[axis]  = 0;
      dead_violation[axis] = 0;
    end
    for (int gate = 0; gate < 2 * NUM_LEGS; gate++) begin
      edges[gate] = 0;
      on_cycles[gate] = 0;
      min_on[gate] = 32'h7fff_ffff;
      min_off[gate] = 32'h7fff_ffff;
      rise_at[gate] = -1;
      fall_at[gate] = -1;
      ever_on[gate] = 1'b0;
    end
  endfunction

  // duty statistics only; the shortest pulses are kept
  function automatic void clear_counts();
    for (int gate = 0; gate < 2 * NUM_LEGS; gate++) begin
      edges[gate] = 0;
      on_cycles[gate] = 0;
    end
  endfunction

  always @(posedge clk_i) begin
    logic [2*NUM_LEGS-1:0] now;
    now = gate_i;
    cycle++;
    for (int leg = 0; leg < NUM_LEGS; leg++) begin
      int axis;
      int high;
      int low;
      axis = leg / 3;
      high = 2 * leg;
      low  = 2 * leg + 1;

      // both switches of a leg on
      if (check_enable && now[high] === 1'b1 && now[low] === 1'b1) begin
        shoot_through[axis]++;
        if (verbose) $error("gate driver: shoot-through on axis %0d leg %0d", axis, leg % 3);
      end

      // off-to-on gap against the dead time of that edge
      if (check_enable && now[high] === 1'b1 && gate_q[high] !== 1'b1 && ever_on[low]
          && cycle - fall_at[low] < longint'(dead_high[axis])) begin
        dead_violation[axis]++;
        if (verbose) begin
          $error("gate driver: axis %0d leg %0d high-side gap %0d < dead time %0d", axis, leg % 3,
                 cycle - fall_at[low], dead_high[axis]);
        end
      end
      if (check_enable && now[low] === 1'b1 && gate_q[low] !== 1'b1 && ever_on[high]
          && cycle - fall_at[high] < longint'(dead_low[axis])) begin
        dead_violation[axis]++;
        if (verbose) begin
          $error("gate driver: axis %0d leg %0d low-side gap %0d < dead time %0d", axis, leg % 3,
                 cycle - fall_at[high], dead_low[axis]);
        end
      end
    end

    // edges and pulse widths
    for (int gate = 0; gate < 2 * NUM_LEGS; gate++) begin
      if (now[gate] === 1'b1) begin
        on_cycles[gate]++;
      end
      if (now[gate] === 1'b1 && gate_q[gate] !== 1'b1) begin
        edges[gate]++;
        if (fall_at[gate] >= 0 && cycle - fall_at[gate] < longint'(min_off[gate])) begin
          min_off[gate] = int'(cycle - fall_at[gate]);
        end
        rise_at[gate] = cycle;
        ever_on[gate] = 1'b1;
      end
      if (now[gate] !== 1'b1 && gate_q[gate] === 1'b1) begin
        edges[gate]++;
        if (rise_at[gate] >= 0 && cycle - rise_at[gate] < longint'(min_on[gate])) begin
          min_on[gate] = int'(cycle - rise_at[gate]);
        end
        fall_at[gate] = cycle;
      end
    end
    gate_q = now;
  end

  // driver fault pin of one leg (axis * 3 + leg), active while level is high
  task automatic set_fault(input int leg, input logic level);
    fault_level[leg] = level;
  endtask

  task automatic pulse_fault(input int leg, input int cycles);
    fault_level[leg] = 1'b1;
    repeat (cycles) @(posedge clk_i);
    fault_level[leg] = 1'b0;
  endtask

  function automatic int violations(input int axis);
    return shoot_through[axis] + dead_violation[axis];
  endfunction

endmodule
