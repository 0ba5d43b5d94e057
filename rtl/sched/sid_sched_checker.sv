module sid_sched_checker
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_issue,
    input sid_job_kind_e job_kind,
    input logic job_init,
    input logic job_hold,
    input logic job_busy,
    input logic en_dp,
    input logic park_stop,
    input logic parked,
    input logic [NUM_AXES-1:0] job_event,
    input logic [NUM_AXES-1:0] axis_enable,
    input logic [NUM_AXES-1:0] issue_control,
    input logic [NUM_AXES-1:0] skip,
    input logic [NUM_AXES-1:0] refill,
    input logic [NUM_AXES-1:0] apply
);

  // accepted triggers not yet issued, skipped or replaced
  logic [NUM_AXES-1:0] trigger;
  logic [NUM_AXES-1:0] outstanding;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      trigger[n] = job_event[n] && axis_enable[n] && !parked;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding <= '0;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (!axis_enable[n] || parked) begin
          outstanding[n] <= 1'b0;
        end else if (trigger[n]) begin
          outstanding[n] <= 1'b1;
        end else if (issue_control[n] || skip[n]) begin
          outstanding[n] <= 1'b0;
        end
      end
    end
  end

  // issue handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_issue |-> $past(
      en_dp && !job_busy && !park_stop
  ))
  else $error("job issued while the datapath was busy, gated or stopped");

  assert property (@(posedge clk_i) disable iff (!rst_ni) job_issue |=> !job_issue)
  else $error("jobs issued in consecutive cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni) job_issue |-> !$isunknown(job_kind))
  else $error("job kind unknown at issue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_issue && (job_kind == JOB_CONTROL) && job_hold |-> !job_init)
  else $error("job with hold carries init");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (|apply) |=> !job_issue ##1 !job_issue)
  else $error("job issued within two cycles of apply");

  // exactly once per trigger
  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_control[n] |-> outstanding[n])
    else $error("axis %0d issued without an outstanding trigger", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni) skip[n] |-> outstanding[n])
    else $error("axis %0d skipped without an outstanding trigger", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue_control[n] && skip[n]))
    else $error("axis %0d issued and skipped at once", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        trigger[n] && outstanding[n] && !issue_control[n] && !skip[n] |-> refill[n])
    else $error("axis %0d trigger replaced an outstanding one without an overrun", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        refill[n] |-> trigger[n] && outstanding[n])
    else $error("axis %0d overrun without a replaced trigger", n);
  end

endmodule
