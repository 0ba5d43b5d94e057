module sid_cordic_checker
  import sid_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_cordic,
    input logic cordic_busy,
    input logic req_valid,
    input logic req_ready,
    input logic [AXIS_W-1:0] req_axis,
    input sid_pair_e req_pair,
    input logic [EVENT_TAG_W-1:0] req_tag,
    input logic res_valid,
    input logic [AXIS_W-1:0] res_axis,
    input sid_pair_e res_pair,
    input logic [EVENT_TAG_W-1:0] res_tag,
    input logic [$clog2(DEPTH):0] count,
    input logic pop,
    input logic core_busy,
    input logic last_step,
    input logic corr_valid
);

  typedef struct packed {
    logic [AXIS_W-1:0] axis;
    sid_pair_e pair;
    logic [EVENT_TAG_W-1:0] event_tag;
  } tag_t;

  // queue bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= ($clog2(
      DEPTH
  ) + 1)'(unsigned'(DEPTH)))
  else $error("queue holds more than %0d requests", DEPTH);

  assert property (@(posedge clk_i) disable iff (!rst_ni) (count == ($clog2(
      DEPTH
  ) + 1)'(unsigned'(DEPTH))) |-> !req_ready)
  else $error("request accepted into a full queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_ready |-> en_cordic)
  else $error("request accepted with the clock enable low");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop |-> (count != '0) || (req_valid && req_ready))
  else $error("pop from an empty queue without a request");

  // the correction pipeline is free when the core hands over
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_step |-> !corr_valid || !$past(
      corr_valid, 10
  ))
  else $error("core result while the correction is busy");

  // busy covers every request until its result has left
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count != '0) || core_busy || corr_valid || res_valid |-> cordic_busy)
  else $error("busy low with work in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid |=> !res_valid || $past(
      corr_valid
  ))
  else $error("result held for two cycles");

  // nothing lost, and a result within the first-result latency of the previous one
  localparam int FIRST_RESULT = 23;
  localparam int FLIGHT_W = $clog2(DEPTH) + 2;
  localparam int GAP_W = 6;

  logic [FLIGHT_W-1:0] in_flight;
  logic [GAP_W-1:0] gap;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_flight <= '0;
      gap <= '0;
    end else begin
      in_flight <= in_flight + FLIGHT_W'(req_valid && req_ready) - FLIGHT_W'(res_valid);
      if (res_valid || (in_flight == '0)) begin
        gap <= '0;
      end else if (gap != '1) begin
        gap <= gap + 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_flight == FLIGHT_W'(count) + FLIGHT_W'(core_busy) + FLIGHT_W'(corr_valid) +
      FLIGHT_W'(res_valid))
  else $error("request lost in the CORDIC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) gap < GAP_W'(FIRST_RESULT))
  else $error("no result for %0d cycles with requests in flight", FIRST_RESULT);

  // results in arrival order
  tag_t order_q[$];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      order_q.delete();
    end else begin
      if (req_valid && req_ready) begin
        order_q.push_back('{axis: req_axis, pair: req_pair, event_tag: req_tag});
      end
      if (res_valid) begin
        if (order_q.size() == 0) begin
          $error("result without a request");
        end else begin
          tag_t expected;
          expected = order_q.pop_front();
          assert (expected.axis == res_axis && expected.pair == res_pair &&
                  expected.event_tag == res_tag)
          else $error("result out of arrival order or with another tag");
        end
      end
    end
  end

endmodule
