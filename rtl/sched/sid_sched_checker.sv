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
    input logic [NUM_AXES-1:0] apply,
    input logic [NUM_AXES-1:0] commit_pending,
    input sid_time_t deadline[NUM_AXES],
    input logic [NUM_AXES-1:0] sample_valid,
    input logic [CH_PER_AXIS-1:0] settled[NUM_AXES],
    input logic [CH_PER_AXIS-1:0] sample_fault[NUM_AXES],
    input logic [CH_PER_AXIS-1:0] ch_enable[NUM_AXES],
    input logic [NUM_AXES-1:0][CH_PER_AXIS-1:0] ch_ignore,
    input logic [NUM_AXES-1:0] slot_trig,
    input logic [NUM_AXES-1:0] ready,
    input logic reserve_valid,
    input logic [AXIS_W-1:0] reserve_axis
);

  localparam int ABSOLUTE_W = 32;
  localparam int WAIT_W = 4;
  localparam int WAIT_BOUND = 2 * NUM_AXES - 1;

  // deadline a of axis i goes before deadline b of axis j
  function automatic logic goes_first(input logic [ABSOLUTE_W-1:0] a, input int i,
                                      input logic [ABSOLUTE_W-1:0] b, input int j);
    return (a < b) || ((a == b) && (i < j));
  endfunction

  // deadlines less than half the time range apart
  function automatic logic comparable(input logic [ABSOLUTE_W-1:0] a,
                                      input logic [ABSOLUTE_W-1:0] b);
    logic [ABSOLUTE_W-1:0] distance;
    distance = (a > b) ? a - b : b - a;
    return distance < ABSOLUTE_W'(1 << (TIME_W - 1));
  endfunction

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

  // sample check of the latest delivery
  logic [NUM_AXES-1:0] samples_bad;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      samples_bad <= '1;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (sample_valid[n]) begin
          samples_bad[n] <= |((~settled[n] | sample_fault[n]) & ch_enable[n] & ~ch_ignore[n]);
        end
      end
    end
  end

  // absolute deadlines, without wrap
  logic [ABSOLUTE_W-1:0] now;
  logic [NUM_AXES-1:0][ABSOLUTE_W-1:0] due;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
    for (int n = 0; n < NUM_AXES; n++) begin
      if (trigger[n]) begin
        due[n] <= now + ABSOLUTE_W'(deadline[n]);
      end
    end
  end

  // a ready slot that should have gone before the picked one
  logic [NUM_AXES-1:0][NUM_AXES-1:0] passed_over;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      for (int m = 0; m < NUM_AXES; m++) begin
        passed_over[n][m] = (m != n) && ready[m] && comparable(due[m], due[n]) &&
            goes_first(due[m], m, due[n], n);
      end
    end
  end

  // free cycles a ready slot has waited
  logic datapath_free;
  logic [NUM_AXES-1:0] overtaken;
  logic [NUM_AXES-1:0] restart;
  logic [NUM_AXES-1:0][WAIT_W-1:0] wait_count;
  logic apply_q;

  assign datapath_free = en_dp && !job_busy && !park_stop;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      overtaken[n] = 1'b0;
      for (int m = 0; m < NUM_AXES; m++) begin
        logic [ABSOLUTE_W-1:0] new_due;
        logic first;
        logic far;
        new_due = now + ABSOLUTE_W'(deadline[m]);
        first = goes_first(new_due, m, due[n], n);
        far = !comparable(new_due, due[n]);
        if ((m != n) && trigger[m] && (first || far)) begin
          overtaken[n] = 1'b1;
        end
        for (int j = 0; j < NUM_AXES; j++) begin
          if (ready[m] && ready[j] && !comparable(due[m], due[j])) begin
            overtaken[n] = 1'b1;
          end
        end
      end
      restart[n] = !ready[n] || issue_control[n] || overtaken[n] || (commit_pending != '0) ||
          (apply != '0) || apply_q;
    end
  end

  always_ff @(posedge clk_i) begin
    apply_q <= |apply;
    for (int n = 0; n < NUM_AXES; n++) begin
      if (!rst_ni || restart[n]) begin
        wait_count[n] <= '0;
      end else if (datapath_free && (wait_count[n] != '1)) begin
        wait_count[n] <= wait_count[n] + 1'b1;
      end
    end
  end

  // a pick in every cycle that allows one
  logic [NUM_AXES-1:0] candidate;
  logic pick_due;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      candidate[n] = ready[n] && (!reserve_valid || (reserve_axis == AXIS_W'(unsigned'(n))));
    end
    pick_due = en_dp && !job_busy && !park_stop && !job_issue && (apply == '0) && !apply_q &&
        (commit_pending == '0) && (candidate != '0);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_due |=> job_issue)
  else $error("no job picked in a cycle with a ready slot and a free datapath");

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

    assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding[n] == slot_trig[n])
    else $error("axis %0d slot state differs from its outstanding trigger", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_control[n] |-> !samples_bad[n])
    else $error("axis %0d issued with unsettled or faulted samples", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_control[n] && !reserve_valid |-> passed_over[n] == '0)
    else $error("axis %0d issued ahead of an earlier deadline", n);

    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_count[n] <= WAIT_W'(WAIT_BOUND))
    else $error("axis %0d ready slot waited more than %0d free cycles", n, WAIT_BOUND);
  end

endmodule
