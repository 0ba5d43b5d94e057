module sid_angle_checker
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid,
    input logic req_wake,
    input logic req_ready,
    input logic [AXIS_W-1:0] req_axis,
    input sid_pair_e req_pair,
    input logic [EVENT_TAG_W-1:0] req_tag,
    input sid_angle_t req_angle,
    input logic div_start,
    input logic div_busy,
    input logic div_done,
    input logic [NUM_AXES-1:0] sample_event,
    input logic [NUM_AXES-1:0] job_event,
    input logic [NUM_AXES-1:0] encoder_fault,
    input logic busy,
    input logic parked
);

  // request handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid && !req_ready |=> req_valid)
  else $error("request withdrawn before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid && !req_ready |=> $stable(
      req_axis
  ) && $stable(
      req_pair
  ) && $stable(
      req_tag
  ) && $stable(
      req_angle
  ))
  else $error("request changed before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_valid))
  else $error("request valid unknown");

  assert property (@(posedge clk_i) $past(!rst_ni) && rst_ni |-> !req_valid)
  else $error("request in the first cycle after reset");

  // cordic work and park
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid || req_wake |-> busy)
  else $error("request or wake without busy");

  // parked since a cycle with busy low
  logic parked_idle_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      parked_idle_q <= 1'b0;
    end else begin
      parked_idle_q <= parked && (parked_idle_q || !busy);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) parked && parked_idle_q |->
      !req_valid && !req_wake && !busy)
  else $error("cordic work started in park");

  // an event in the first cycle of park
  cover_prk_entry_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      parked && !$past(parked) && ((sample_event | job_event) != '0));

  // one division at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start |-> !div_busy)
  else $error("divider started while busy");

  // The antecedent takes the sampled reset, because disable iff reads the reset after the edge, and a
  // reset released on the clock edge would otherwise check the start of the last reset cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && div_start |=> div_busy)
  else $error("divider did not start");

  assert property (@(posedge clk_i) disable iff (!rst_ni) div_done |-> !div_busy)
  else $error("divider done while busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      sample_event
  ) && !$isunknown(
      job_event
  ) |-> !$isunknown(
      encoder_fault
  ))
  else $error("encoder fault unknown");

endmodule
