module sid_loop_monitor
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_AXES-1:0] sample_valid_i,
    input logic [NUM_AXES-1:0] compares_ready_i,
    input logic [NUM_AXES-1:0] vref_valid_i,
    input logic job_issue_i,
    input sid_job_kind_e job_kind_i,
    input logic [AXIS_W-1:0] job_axis_i,
    input sid_law_e job_law_i,
    input logic job_hold_i,
    input logic en_dp_i,
    input logic [PADDR_W-1:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i
);
  timeunit 1ns; timeprecision 1ps;

  // every input is sampled on the falling edge, half a cycle away from the edges
  // at which both the design and the testbench drive, so a sample shows the value
  // that the cycle ending at the next rising edge holds.

  longint cycle;

  // latency from sample.valid to the write point, per axis, as the design defines it: the
  // compares, or the voltage reference after a control job of a hysteresis law
  bit hysteresis[NUM_AXES];
  bit measuring[NUM_AXES];
  longint valid_at[NUM_AXES];
  longint ready_at[NUM_AXES];
  int last[NUM_AXES];
  int previous_last[NUM_AXES];
  int largest[NUM_AXES];
  int previous_largest[NUM_AXES];

  // figures of the open window
  bit window_open;
  longint window_start;
  longint window_end;
  int window_max[NUM_AXES];
  longint window_sum[NUM_AXES];
  int window_jobs[NUM_AXES];
  int window_valids[NUM_AXES];
  int window_unanswered[NUM_AXES];
  int window_over[NUM_AXES];
  int latency_limit;

  // datapath clock enable, counted like the power manager's counters
  longint en_dp_count;
  longint total_count;
  longint window_en_dp;
  longint window_total;
  int en_dp_run;
  int window_longest_run;

  // values seen in the setup cycle of the last read of each register
  int read_last[NUM_AXES];
  int read_previous_last[NUM_AXES];
  int read_largest[NUM_AXES];
  int read_previous_largest[NUM_AXES];
  bit read_ready_near[NUM_AXES];
  bit read_latency_seen[NUM_AXES];
  longint read_en_dp;
  longint read_total;
  bit read_en_dp_seen;
  bit read_total_seen;

  initial begin
    cycle = 0;
    latency_limit = 0;
    window_open = 1'b0;
    window_start = 0;
    window_end = 0;
    clear_state();
    clear_window();
  end

  function automatic void clear_state();
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      hysteresis[axis] = 1'b0;
      measuring[axis] = 1'b0;
      valid_at[axis] = 0;
      ready_at[axis] = -100;
      last[axis] = 0;
      previous_last[axis] = 0;
      largest[axis] = 0;
      previous_largest[axis] = 0;
      read_latency_seen[axis] = 1'b0;
    end
    en_dp_count = 0;
    total_count = 0;
    en_dp_run = 0;
    read_en_dp_seen = 1'b0;
    read_total_seen = 1'b0;
  endfunction

  function automatic void clear_window();
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      window_max[axis] = 0;
      window_sum[axis] = 0;
      window_jobs[axis] = 0;
      window_valids[axis] = 0;
      window_unanswered[axis] = 0;
      window_over[axis] = 0;
    end
    window_en_dp = 0;
    window_total = 0;
    window_longest_run = 0;
  endfunction

  // a window counts jobs whose sample valid falls inside it
  function automatic void open_window(input int limit);
    clear_window();
    latency_limit = limit;
    window_open = 1'b1;
    window_start = cycle;
  endfunction

  // jobs whose valid came before the close are still counted when their compares come
  function automatic void close_window();
    window_open = 1'b0;
    window_end  = cycle;
  endfunction

  function automatic bit in_window(input longint at);
    return at >= window_start && (window_open || at < window_end);
  endfunction

  function automatic real window_duty();
    if (window_total == 0) return 0.0;
    return 100.0 * real'(window_en_dp) / real'(window_total);
  endfunction

  function automatic real window_mean(input int axis);
    if (window_jobs[axis] == 0) return 0.0;
    return real'(window_sum[axis]) / real'(window_jobs[axis]);
  endfunction

  function automatic logic [PADDR_W-1:0] latency_addr(input int axis);
    return AXIS_BASE + PADDR_W'(axis * AXIS_STRIDE) + PADDR_W'(AX_STATUS_BASE)
        + PADDR_W'(4 * (ST_SCHED_FIRST + 3));
  endfunction

  always @(negedge clk_i) begin
    cycle++;

    // register reads: the design answers with the value of the setup cycle
    if (psel_i && !penable_i && !pwrite_i) begin
      for (int axis = 0; axis < NUM_AXES; axis++) begin
        if (paddr_i == latency_addr(axis)) begin
          read_last[axis] = last[axis];
          read_previous_last[axis] = previous_last[axis];
          read_largest[axis] = largest[axis];
          read_previous_largest[axis] = previous_largest[axis];
          read_ready_near[axis] = cycle - ready_at[axis] <= 2;
          read_latency_seen[axis] = 1'b1;
        end
      end
      if (paddr_i == REG_PM_COUNT_BASE + PADDR_W'(4 * PM_COUNT_DP)) begin
        read_en_dp = en_dp_count;
        read_en_dp_seen = 1'b1;
      end
      if (paddr_i == REG_PM_COUNT_BASE + PADDR_W'(4 * PM_COUNT_TOTAL)) begin
        read_total = total_count;
        read_total_seen = 1'b1;
      end
    end

    if (rst_ni !== 1'b1) begin
      clear_state();
    end else begin
      // enable counts
      total_count++;
      if (en_dp_i === 1'b1) begin
        en_dp_count++;
        en_dp_run++;
      end else begin
        en_dp_run = 0;
      end
      if (window_open) begin
        window_total++;
        if (en_dp_i === 1'b1) window_en_dp++;
        if (en_dp_run > window_longest_run) window_longest_run = en_dp_run;
      end

      // a write closes the open measurement first, then a valid opens the next
      for (int axis = 0; axis < NUM_AXES; axis++) begin
        if ((hysteresis[axis] ? vref_valid_i[axis] : compares_ready_i[axis]) === 1'b1) begin
          ready_at[axis] = cycle;
          if (measuring[axis]) begin
            int latency;
            latency = int'(cycle - valid_at[axis]);
            previous_last[axis] = last[axis];
            previous_largest[axis] = largest[axis];
            last[axis] = latency > 16'hffff ? 16'hffff : latency;
            if (last[axis] > largest[axis]) largest[axis] = last[axis];
            measuring[axis] = 1'b0;
            if (in_window(valid_at[axis])) begin
              window_jobs[axis]++;
              window_sum[axis] += latency;
              if (latency > window_max[axis]) window_max[axis] = latency;
              if (latency_limit > 0 && latency > latency_limit) window_over[axis]++;
            end
          end
        end
        if (job_issue_i === 1'b1 && job_kind_i == JOB_CONTROL && int'(job_axis_i) == axis
            && job_hold_i === 1'b0) begin
          hysteresis[axis] = job_law_i inside {LAW_HYST_VAR, LAW_HYST_LIM};
        end
        if (sample_valid_i[axis] === 1'b1) begin
          if (measuring[axis] && in_window(valid_at[axis])) begin
            window_unanswered[axis]++;
          end
          measuring[axis] = 1'b1;
          valid_at[axis]  = cycle;
          if (window_open) window_valids[axis]++;
        end
      end
    end
  end

endmodule
