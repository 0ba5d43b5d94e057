module sid_sched_obs
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sample_event_i,
    input logic [PERIOD_W-1:0] event_delay_i,
    input logic sample_valid_i,
    input sid_period_t ontime_i[NUM_LEGS],
    input logic missed_i,
    input logic sensorless_i,
    input logic slot_async_i,
    input logic issue_i,
    input logic issue_restart_i,
    output logic [OBS_AGE_W-1:0] age_o,
    output sid_period_t ontime_o[NUM_LEGS],
    output logic observe_o,
    output logic reseed_o
);

  localparam logic [OBS_AGE_W-1:0] AGE_MAX = '1;

  function automatic logic [OBS_AGE_W-1:0] saturating_inc(input logic [OBS_AGE_W-1:0] value);
    return (value == AGE_MAX) ? value : value + 1'b1;
  endfunction

  // age of the window centre of the latest sample event, and of the samples taken since
  logic [OBS_AGE_W-1:0] centre_age_q;
  logic [OBS_AGE_W-1:0] sample_age_q;
  logic [  OBS_AGE_W:0] centre_start;

  assign centre_start = {1'b0, event_delay_i} + 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      centre_age_q <= AGE_MAX;
      sample_age_q <= AGE_MAX;
    end else begin
      if (sample_event_i) begin
        centre_age_q <= centre_start[OBS_AGE_W] ? AGE_MAX : centre_start[OBS_AGE_W-1:0];
      end else begin
        centre_age_q <= saturating_inc(centre_age_q);
      end

      // a valid in the cycle of a sample event still belongs to the event before
      if (sample_valid_i) begin
        sample_age_q <= saturating_inc(centre_age_q);
      end else begin
        sample_age_q <= saturating_inc(sample_age_q);
      end
    end
  end

  // a job picked now issues in the next cycle
  assign age_o = saturating_inc(sample_age_q);

  // on-times taken with the samples
  sid_period_t ontime_q[NUM_LEGS];

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      ontime_q <= ontime_i;
    end
  end

  assign ontime_o = ontime_q;

  // a skipped or refilled event since the last control job
  logic reseed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reseed_q <= 1'b0;
    end else if (issue_i) begin
      reseed_q <= 1'b0;
    end else if (missed_i) begin
      reseed_q <= 1'b1;
    end
  end

  // fresh and lost samples since the last observing job
  logic fresh_q;
  logic lost_q;
  logic issue_observe;

  assign observe_o = sensorless_i && fresh_q;
  assign issue_observe = issue_i && observe_o;

  // A restart job that finds no fresh samples runs without the observer, so its restart never
  // reaches the observer states. The next observing job re-seeds instead, because the states it
  // finds are older than the outage.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
      lost_q  <= 1'b0;
    end else begin
      if (sample_valid_i) begin
        fresh_q <= 1'b1;
      end else if (issue_observe) begin
        fresh_q <= 1'b0;
      end

      if (issue_observe) begin
        lost_q <= 1'b0;
      end else if ((sample_valid_i && fresh_q) ||
                   (issue_i && issue_restart_i && sensorless_i)) begin
        lost_q <= 1'b1;
      end
    end
  end

  // the loss re-seeds only a slot that took the latest samples at its trigger
  assign reseed_o = reseed_q || (observe_o && slot_async_i && lost_q);

endmodule
