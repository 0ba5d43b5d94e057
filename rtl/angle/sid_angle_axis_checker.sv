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
    input logic illegal_check,
    input logic illegal_flag,
    input logic restart,
    input logic index_edge,
    input logic index_seen,
    input logic check_pass,
    input logic check_fail,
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

  // index check three cycles after its index
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_pass || check_fail |-> $past(
      index_edge, 3
  ))
  else $error("check result without an index three cycles before");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      index_edge && index_seen, 3
  ) && !$past(
      restart, 2
  ) && !$past(
      restart
  ) |-> check_pass || check_fail)
  else $error("index without a check result three cycles later");

  // illegal flag kept until a check that covers it
  assert property (@(posedge clk_i) disable iff (!rst_ni) illegal && illegal_check |=> illegal_flag)
  else $error("illegal transition not flagged");

  assert property (@(posedge clk_i) disable iff (!rst_ni) illegal_flag && illegal_check &&
                   !check_pass |=> illegal_flag)
  else $error("illegal flag cleared without a passing check");

  assert property (@(posedge clk_i) disable iff (!rst_ni) illegal_flag && illegal_check &&
                   check_pass && ($past(
      illegal
  ) || $past(
      illegal, 2
  ) || illegal) |=> illegal_flag)
  else $error("passing check cleared an illegal transition after its index");

  cover_ang_illegal_after_index :
  cover property (@(posedge clk_i) disable iff (!rst_ni) illegal_check && check_pass && ($past(
      illegal
  ) || $past(
      illegal, 2
  ) || illegal));

  // one division in flight per axis
  assert property (@(posedge clk_i) disable iff (!rst_ni) speed_grant |-> !speed_inflight || speed_done)
  else $error("second speed division granted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) einc_grant |-> einc_pending)
  else $error("increment granted without a request");

endmodule
