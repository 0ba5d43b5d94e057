module sid_angle_resolver_checker
  import sid_pkg::*;
#(
    parameter int POLE_W = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_AXES-1:0] source,
    input logic [NUM_AXES-1:0] observe,
    input logic [RES_W-1:0] select[NUM_AXES],
    input logic [NUM_RES-1:0] on,
    input logic [POLE_W-1:0] pole_pairs[NUM_AXES],
    input sid_angle_t offset_step[NUM_AXES],
    input logic [NUM_RES-1:0] angle_valid,
    input logic [NUM_AXES-1:0] clear,
    input logic write,
    input logic [AXIS_W-1:0] write_axis,
    input sid_angle_t theta[NUM_AXES],
    input sid_omega_t omega[NUM_AXES],
    input logic [NUM_AXES-1:0] valid
);

  localparam sid_omega_t OMEGA_LOW = sid_omega_t'({1'b1, {(OMEGA_W - 1) {1'b0}}});

  logic [NUM_AXES-1:0] resolver_ready;
  logic [NUM_AXES-1:0] steady;
  sid_angle_t theta_before[NUM_AXES];
  sid_angle_t step[NUM_AXES];
  sid_angle_t whole[NUM_AXES];

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      resolver_ready[n] = on[select[n]] && angle_valid[select[n]] && (pole_pairs[n] != '0);
      steady[n] = !clear[n] && !(write && (write_axis == AXIS_W'(unsigned'(n))));
      step[n] = theta[n] - theta_before[n];
      whole[n] = sid_angle_t'(omega[n] >>> 8);
    end
  end

  // history for the properties; $past of an unpacked array element does not build in Verilator
  logic [1:0] reset_history;
  logic [NUM_AXES-1:0] source_before;
  logic [NUM_AXES-1:0] observe_before;
  logic [NUM_AXES-1:0] ready_before;
  logic [NUM_AXES-1:0] steady_before;
  logic [NUM_AXES-1:0] offset_kept;

  always_ff @(posedge clk_i) begin
    reset_history  <= {reset_history[0], rst_ni};
    theta_before   <= theta;
    source_before  <= source;
    observe_before <= observe;
    ready_before   <= resolver_ready;
    steady_before  <= steady;
    for (int n = 0; n < NUM_AXES; n++) begin
      offset_kept[n] <= (offset_step[n] == '0);
    end
  end

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis
    // encoder and hall axes always have an angle
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        reset_history[0] && !source_before[n] |-> valid[n])
    else $error("axis %0d: encoder axis without a valid angle", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid[n] && source_before[n] |-> ready_before[n])
    else $error("axis %0d: angle valid without a valid resolver and pole pairs", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni) omega[n] != OMEGA_LOW)
    else $error("axis %0d: speed outside the symmetric range", n);

    // between updates the angle of a resolver or observer slot advances by the speed in every cycle
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (reset_history == '1) && (source_before[n] || observe_before[n]) && steady_before[n] &&
        offset_kept[n]
        |-> (step[n] == whole[n]) || (step[n] == whole[n] + 1'b1))
    else $error("axis %0d: resolver angle did not advance by its speed", n);
  end

endmodule
