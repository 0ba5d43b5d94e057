module sid_host_checker
  import sid_pkg::*;
(
    input logic clk_i,
    input logic presetn_i,
    input logic take,
    input sid_word_t ax_ctrl[NUM_AXES],
    input sid_word_t ax_sl_cfg[NUM_AXES][SL_CFG_WORDS],
    input logic commit_write,
    input logic set_ok,
    input logic set_in_range,
    input logic [RES_PERIOD_W-1:0] period,
    input sid_word_t set_shadow[NUM_RES],
    input logic [DIV_W-1:0] sdm_div,
    input logic [DIV_W+1:0] div_times3
);

  logic [NUM_AXES-1:0] lends;
  logic [NUM_AXES-1:0] enabled_lenders;
  logic [NUM_AXES-1:0] bad_source;
  logic [NUM_AXES-1:0] shared_resolver;
  logic three_lenders;
  logic marks_fit;
  logic [NUM_AXES-1:0] enabled;
  logic [NUM_AXES-1:0] sensorless;
  logic [NUM_AXES-1:0] sensorless_conflict;
  logic [NUM_AXES-1:0] speeds_crossed;
  logic [NUM_AXES-1:0] sensorless_q;
  logic [NUM_AXES-1:0] enabled_q;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      logic [AXIS_W-1:0] lender;
      lender = ax_ctrl[n][AX_CTRL_LENDER_LSB+:AXIS_W];
      lends[n] = ax_ctrl[n][AX_CTRL_LEND];
      enabled_lenders[n] = lends[n] && ax_ctrl[n][AX_CTRL_ENABLE];
      bad_source[n] = ax_ctrl[n][AX_CTRL_RES_SOURCE]
                   && (lender == AXIS_W'(n) || !ax_ctrl[lender][AX_CTRL_LEND]);
      shared_resolver[n] = 1'b0;
      for (int m = n + 1; m < NUM_AXES; m++) begin
        shared_resolver[n] |= ax_ctrl[n][AX_CTRL_RES_SOURCE] && ax_ctrl[m][AX_CTRL_RES_SOURCE]
            && ax_ctrl[n][AX_CTRL_PAIR+:1] == ax_ctrl[m][AX_CTRL_PAIR+:1]
            && ax_ctrl[n][AX_CTRL_LENDER_LSB+:AXIS_W] == ax_ctrl[m][AX_CTRL_LENDER_LSB+:AXIS_W];
      end
    end
    marks_fit = 1'b1;
    for (int r = 0; r < NUM_RES; r++) begin
      marks_fit &= 32'(div_times3) * 32'(set_shadow[r][OSR_W-1:0]) <= 32'(period);
    end
    for (int n = 0; n < NUM_AXES; n++) begin
      logic [31:0] handover;
      handover = ax_sl_cfg[n][SL_CFG_HANDOVER];
      enabled[n] = ax_ctrl[n][AX_CTRL_ENABLE];
      sensorless[n] = ax_ctrl[n][AX_CTRL_SENSORLESS];
      sensorless_conflict[n] = sensorless[n] && (ax_ctrl[n][AX_CTRL_RES_SOURCE]
          || ax_ctrl[n][AX_CTRL_LEND]);
      speeds_crossed[n] = handover != 0 && ax_sl_cfg[n][SL_CFG_LOW] >= handover;
    end
    three_lenders = 1'b0;
    for (int n = 0; n < NUM_AXES; n++) begin
      three_lenders |= lends == (~(NUM_AXES'(1) << n)) || lends == '1;
    end
  end

  // lending rules hold on the registers
  assert property (@(posedge clk_i) disable iff (!presetn_i) enabled_lenders == '0)
  else $error("a lending axis is enabled");

  assert property (@(posedge clk_i) disable iff (!presetn_i) !three_lenders)
  else $error("more than two axes lend");

  assert property (@(posedge clk_i) disable iff (!presetn_i) bad_source == '0)
  else $error("an axis takes its angle from a resolver that does not exist");

  assert property (@(posedge clk_i) disable iff (!presetn_i) shared_resolver == '0)
  else $error("two axes take their angle from one resolver");

  // sensorless rules hold on the registers
  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      sensorless_q <= '0;
      enabled_q <= '0;
    end else begin
      sensorless_q <= sensorless;
      enabled_q <= enabled;
    end
  end

  assert property (@(posedge clk_i) disable iff (!presetn_i)
      ((sensorless ^ sensorless_q) & enabled_q) == '0)
  else $error("SENSORLESS changed while the axis was enabled");

  assert property (@(posedge clk_i) disable iff (!presetn_i) sensorless_conflict == '0)
  else $error("a sensorless axis lends or takes a resolver");

  assert property (@(posedge clk_i) disable iff (!presetn_i) speeds_crossed == '0)
  else $error("a nonzero SL_HANDOVER is not above SL_LOW");

  // the copy of 3 x DIV follows SDM_DIV, clamped to 16..40
  assert property (@(posedge clk_i) disable iff (!presetn_i) 32'(div_times3) == 3 * (
      sdm_div < DIV_MIN ? DIV_MIN : sdm_div > DIV_MAX ? DIV_MAX : 32'(sdm_div)))
  else $error("3 x DIV differs from SDM_DIV");

  // the registered range check is current whenever a commit is decided
  assert property (@(posedge clk_i) disable iff (!presetn_i) take && commit_write |->
      set_ok == set_in_range)
  else $error("commit decided on a stale range check");

  // the carry-save product agrees with a plain multiply
  assert property (@(posedge clk_i) disable iff (!presetn_i) set_in_range |-> marks_fit)
  else $error("shadow set taken as in range with 3 x OSR x DIV above the period");

  assert property (@(posedge clk_i) disable iff (!presetn_i) take |=> !take)
  else $error("transfers taken in consecutive cycles");

endmodule
