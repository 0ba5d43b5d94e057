module sid_hyst_checker
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic armed,
    input logic disarm,
    input logic limited,
    input logic sample_event,
    input logic valid,
    input logic [NUM_LEGS-1:0] state,
    input logic [15:0] dwell,
    input logic [15:0] rate_period,
    input logic [7:0] tokens,
    input logic [7:0] capacity,
    input sid_hyst_level_e level_alpha,
    input sid_hyst_level_e level_beta
);

  localparam logic [15:0] RUN_MAX = '1;

  // cycles the previous state was shown
  logic [NUM_LEGS-1:0] state_prev_q;
  logic [15:0] run_q;
  logic [15:0] dwell_prev_q;
  logic changed;

  assign changed = armed && state != state_prev_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_prev_q <= '0;
      run_q <= RUN_MAX;
      dwell_prev_q <= '0;
    end else begin
      state_prev_q <= state;
      dwell_prev_q <= dwell;
      if (!armed || disarm) begin
        run_q <= RUN_MAX;
      end else if (state != state_prev_q) begin
        run_q <= 16'd1;
      end else if (run_q != RUN_MAX) begin
        run_q <= run_q + 16'd1;
      end
    end
  end

  a_valid_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid == armed);

  a_idle_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !armed |-> state == '0);

  a_dwell :
  assert property (@(posedge clk_i) disable iff (!rst_ni) changed |-> run_q >= dwell_prev_q);

  a_limited_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (armed && !disarm && limited && !sample_event) |=> state == $past(
      state
  ));

  a_token_needed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (armed && !disarm && rate_period != '0 && tokens == '0) |=> state == $past(
      state
  ));

  a_token_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tokens <= capacity && capacity != '0);

  a_disarm_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disarm |=> !armed && state == '0);

  a_levels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      level_alpha != 2'b10 && level_beta != 2'b10);

endmodule
