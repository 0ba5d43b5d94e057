module sid_pwm_obs
  import sid_pkg::*;
#(
    parameter int SLOTS = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_LEGS-1:0] state_i,
    input logic point_i,
    input logic store_i,
    input logic [$clog2(SLOTS)-1:0] store_slot_i,
    input logic fire_i,
    input logic fire_from_slot_i,
    input logic [$clog2(SLOTS)-1:0] fire_slot_i,
    input logic sample_event_i,
    input logic stop_i,
    output sid_period_t ontime_o[NUM_LEGS]
);

  localparam sid_period_t ONTIME_MAX = '1;

  sid_period_t count_q[NUM_LEGS];
  sid_period_t closed[NUM_LEGS];
  sid_period_t slot_q[SLOTS][NUM_LEGS];
  sid_period_t pending_q[NUM_LEGS];
  sid_period_t ontime_q[NUM_LEGS];

  // counts including this cycle, which close the interval in the cycle before its carrier point
  always_comb begin
    for (int k = 0; k < NUM_LEGS; k++) begin
      closed[k] = (state_i[k] && count_q[k] != ONTIME_MAX) ? count_q[k] + sid_period_t'(1) :
          count_q[k];
    end
  end

  // counts from before a stop of the axis clock are dropped
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i) begin
      for (int k = 0; k < NUM_LEGS; k++) begin
        count_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NUM_LEGS; k++) begin
        count_q[k] <= point_i ? '0 : closed[k];
      end
    end
  end

  // The counts of a carrier point wait in the delay slot of its event, so they reach the event
  // however many intervals the delay spans. An event without a delay takes them directly.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i) begin
      for (int i = 0; i < SLOTS; i++) begin
        for (int k = 0; k < NUM_LEGS; k++) begin
          slot_q[i][k] <= '0;
        end
      end
      for (int k = 0; k < NUM_LEGS; k++) begin
        pending_q[k] <= '0;
      end
    end else begin
      if (store_i) begin
        slot_q[store_slot_i] <= closed;
      end
      if (fire_i) begin
        pending_q <= fire_from_slot_i ? slot_q[fire_slot_i] : closed;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < NUM_LEGS; k++) begin
        ontime_q[k] <= '0;
      end
    end else if (sample_event_i) begin
      ontime_q <= pending_q;
    end
  end

  assign ontime_o = ontime_q;

endmodule
