module sid_hyst_checker
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic armed,
    input logic disarm,
    input sid_law_e law,
    input logic sample_event,
    input logic valid,
    input logic [NUM_LEGS-1:0] state,
    input logic [15:0] dwell,
    input logic [15:0] rate_period,
    input logic [7:0] burst,
    input logic [7:0] status_tokens,
    input logic status_limited,
    input sid_hyst_level_e level_alpha,
    input sid_hyst_level_e level_beta
);

  localparam logic [15:0] SINCE_MAX = '1;

  logic law_hyst;
  logic [7:0] capacity;

  assign law_hyst = law == LAW_HYST_VAR || law == LAW_HYST_LIM;
  assign capacity = (burst == '0) ? 8'd1 : burst;

  // previous cycle
  logic [NUM_LEGS-1:0] state_q;
  logic idle_q;
  logic [15:0] dwell_q;
  logic [15:0] rate_period_q;
  logic [7:0] capacity_q;
  logic changed;

  assign changed = armed && state != state_q;

  // form in use
  logic limited;
  logic limited_q;

  assign limited = law_hyst ? law == LAW_HYST_LIM : limited_q;

  // cycles since the previous change
  logic [15:0] since;
  logic [15:0] since_q;

  always_comb begin
    if (idle_q) begin
      since = SINCE_MAX;
    end else if (changed) begin
      since = 16'd1;
    end else if (since_q == SINCE_MAX) begin
      since = SINCE_MAX;
    end else begin
      since = since_q + 16'd1;
    end
  end

  // token bucket and refill counter
  logic [15:0] refill;
  logic [15:0] refill_q;
  logic added_q;
  logic [7:0] bucket;
  logic [7:0] bucket_q;
  logic [7:0] tokens;
  logic [8:0] bucket_sum;

  always_comb begin
    bucket_sum = {1'b0, bucket_q} + 9'(added_q) - 9'(changed && rate_period_q != '0);
    if (idle_q || rate_period_q == '0 || bucket_sum >= 9'(capacity_q)) begin
      bucket = capacity_q;
    end else begin
      bucket = bucket_sum[7:0];
    end
    if (idle_q || rate_period_q == '0 || added_q) begin
      refill = '0;
    end else begin
      refill = refill_q + 16'd1;
    end
  end

  assign tokens = (bucket > capacity) ? capacity : bucket;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= '0;
      idle_q <= 1'b1;
      dwell_q <= '0;
      rate_period_q <= '0;
      capacity_q <= 8'd1;
      limited_q <= 1'b0;
      since_q <= SINCE_MAX;
      refill_q <= '0;
      added_q <= 1'b0;
      bucket_q <= 8'd1;
    end else begin
      state_q <= state;
      idle_q <= !armed || disarm;
      dwell_q <= dwell;
      rate_period_q <= rate_period;
      capacity_q <= capacity;
      limited_q <= limited;
      since_q <= since;
      refill_q <= refill;
      added_q <= rate_period != '0 && {1'b0, refill} + 17'd1 >= {1'b0, rate_period};
      bucket_q <= tokens;
    end
  end

  a_valid_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid == armed);

  a_idle_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !armed |-> state == '0);

  a_dwell :
  assert property (@(posedge clk_i) disable iff (!rst_ni) changed |-> since_q >= dwell_q);

  a_limited_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (armed && !disarm && limited && !sample_event) |=> state == $past(
      state
  ));

  a_limited_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_limited == limited);

  a_token_needed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (armed && !disarm && rate_period != '0 && tokens == '0) |=> state == $past(
      state
  ));

  a_token_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_tokens <= capacity);

  a_token_bucket :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_tokens == ((armed && rate_period != '0) ? tokens : capacity));

  a_disarm_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disarm |=> !armed && state == '0);

  a_levels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      level_alpha != 2'b10 && level_beta != 2'b10);

endmodule
