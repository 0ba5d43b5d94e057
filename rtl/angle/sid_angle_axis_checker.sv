module sid_angle_axis_checker #(
    parameter int CPR_W   = 24,
    parameter int EXTRA_W = 40
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready,
    input logic [CPR_W-1:0] cpr,
    input logic [CPR_W-1:0] position,
    input logic [EXTRA_W-1:0] remaining,
    input logic [EXTRA_W-1:0] one_count,
    input logic count_up,
    input logic count_down,
    input logic illegal,
    input logic speed_grant,
    input logic speed_inflight,
    input logic speed_done,
    input logic einc_grant,
    input logic einc_pending
);

  // position within 0 .. cpr - 1
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready && (cpr != '0) |-> position < cpr)
  else $error("position %0d outside 0 .. %0d", position, cpr - 1'b1);

  // extrapolation never beyond one count
  assert property (@(posedge clk_i) disable iff (!rst_ni) remaining <= one_count)
  else $error("extrapolation beyond one count");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({count_up, count_down, illegal}))
  else $error("decoder took two steps at once");

  // one division in flight per axis
  assert property (@(posedge clk_i) disable iff (!rst_ni) speed_grant |-> !speed_inflight || speed_done)
  else $error("second speed division granted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) einc_grant |-> einc_pending)
  else $error("increment granted without a request");

endmodule
