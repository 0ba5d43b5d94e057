module sid_cover_system
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,

    // pins
    input logic psel_i,
    input logic [NUM_GATES-1:0] gate_i,
    input logic [NUM_LEGS*NUM_AXES-1:0] drv_fault_ni,

    // host registers and unit status as the units see them
    input logic [NUM_AXES-1:0] axis_enable_i,
    input sid_safe_e safe_state_i[NUM_AXES],
    input logic [NUM_AXES-1:0] rearm_i,
    input sid_cfg_words_t cfg_i[NUM_AXES],
    input sid_prm_words_t prm_i[NUM_AXES],
    input logic [NUM_AXES-1:0] coef_valid_i,
    input sid_word_t prot_status_i[NUM_AXES][ST_PROT_WORDS],
    input sid_word_t sched_status_i[NUM_AXES][ST_SCHED_WORDS],
    input sid_word_t hyst_status_i[NUM_AXES][ST_HYST_WORDS],
    input sid_word_t pwm_status_i[NUM_AXES][ST_PWM_WORDS],
    input logic cap_trigger_sw_i,
    input sid_word_t cap_status_i,

    // protection, scheduler and modulator
    input logic [NUM_AXES-1:0] tripped_i,
    input logic [NUM_AXES-1:0] missed_i,
    input logic [CH_PER_AXIS-1:0] over_high_i[NUM_AXES],
    input logic [CH_PER_AXIS-1:0] under_low_i[NUM_AXES],
    input logic [DEAD_W-1:0] dead_high_i[NUM_AXES][NUM_LEGS],
    input logic [DEAD_W-1:0] dead_low_i[NUM_AXES][NUM_LEGS],
    input logic job_issue_i,
    input sid_job_kind_e job_kind_i,
    input logic [AXIS_W-1:0] job_axis_i,
    input logic [NUM_AXES-1:0] job_event_i,
    input sid_time_t deadline_i[NUM_AXES],
    input logic [NUM_AXES-1:0] compares_ready_i,
    input logic [NUM_AXES-1:0] sw_valid_i,
    input logic [NUM_LEGS-1:0] sw_state_i[NUM_AXES],
    input logic [NUM_AXES-1:0] hyst_active_i,

    // power manager and capture buffer
    input logic parked_i,
    input logic cap_read_i,
    input logic cap_done_i,
    input logic cap_error_i
);

  localparam logic [GATES_PER_AXIS-1:0] HIGH_SIDES = 6'b010101;
  localparam logic [GATES_PER_AXIS-1:0] LOW_SIDES = 6'b101010;
  localparam int PROT_LATCHED = 0;
  localparam int PROT_LIVE = 1;
  localparam int SCHED_OVERRUN = 1;
  localparam int SCHED_STATE = 5;
  localparam int HYST_STATE = 0;
  localparam int HYST_COUNT = 5;
  localparam int PROT_ENABLE = CFG_PROT_FIRST;
  localparam int PROT_SCOPE = CFG_PROT_FIRST + 1;
  localparam int REARM_SETTLE = 3;
  localparam int PIN_TRIP_BOUND = 4;
  localparam int COUNT_W = 16;
  localparam int PWM_CARRIER = 0;
  localparam int PWM_RUNNING = 17;

  // level causes, which a re-arm clears only once their condition is gone
  localparam logic [NUM_CAUSES-1:0] LEVEL_CAUSES =
      NUM_CAUSES'((1 << CAUSE_OVERRUN) - 1) | NUM_CAUSES'(1 << CAUSE_GATE_CONFLICT);
  localparam logic [NUM_CAUSES-1:0] PHASE_HIGH = NUM_CAUSES'(7 << CAUSE_CMP_HIGH0);
  localparam logic [NUM_CAUSES-1:0] DC_HIGH = NUM_CAUSES'(1 << (CAUSE_CMP_HIGH0 + VDC_CH));
  localparam logic [NUM_CAUSES-1:0] PHASE_LOW = NUM_CAUSES'(7 << CAUSE_CMP_LOW0);
  localparam logic [NUM_CAUSES-1:0] DC_LOW = NUM_CAUSES'(1 << (CAUSE_CMP_LOW0 + VDC_CH));
  localparam logic [NUM_CAUSES-1:0] DRIVER = NUM_CAUSES'(7 << CAUSE_DRV_FAULT0);

  // hits by label, printed at the end for a simulator that keeps no cover data
  int unsigned hits[string];

  final begin
    foreach (hits[label]) $display("cover hit %s %0d", label, hits[label]);
  end

  function automatic logic [GATES_PER_AXIS-1:0] axis_gates(input logic [NUM_GATES-1:0] gates,
                                                          input int axis);
    return gates[GATES_PER_AXIS*axis+:GATES_PER_AXIS];
  endfunction

  // running flags of the modulators
  logic [NUM_AXES-1:0] running;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) running[n] = pwm_status_i[n][PWM_CARRIER][PWM_RUNNING];
  end

  // latched causes, newly latched in this cycle on any axis
  logic [NUM_CAUSES-1:0] latched[NUM_AXES];
  logic [NUM_CAUSES-1:0] latched_q[NUM_AXES];
  logic [NUM_CAUSES-1:0] latched_rise;
  logic [NUM_AXES-1:0] reset_latched;

  always_comb begin
    latched_rise = '0;
    for (int n = 0; n < NUM_AXES; n++) begin
      latched[n] = prot_status_i[n][PROT_LATCHED][NUM_CAUSES-1:0];
      latched_rise |= latched[n] & ~latched_q[n];
      reset_latched[n] = latched[n][CAUSE_RESET];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NUM_AXES; n++) latched_q[n] <= rst_ni ? latched[n] : '1;
  end

  cover_trp_phase_over :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (latched_rise & PHASE_HIGH) != '0) hits["cover_trp_phase_over"]++;

  cover_trp_phase_under :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (latched_rise & PHASE_LOW) != '0) hits["cover_trp_phase_under"]++;

  cover_trp_dc_over :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (latched_rise & DC_HIGH) != '0) hits["cover_trp_dc_over"]++;

  cover_trp_dc_under :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (latched_rise & DC_LOW) != '0) hits["cover_trp_dc_under"]++;

  cover_trp_driver :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (latched_rise & DRIVER) != '0) hits["cover_trp_driver"]++;

  cover_trp_encoder :
  cover property (@(posedge clk_i) disable iff (!rst_ni) latched_rise[CAUSE_ENCODER]) hits["cover_trp_encoder"]++;

  cover_trp_stuck :
  cover property (@(posedge clk_i) disable iff (!rst_ni) latched_rise[CAUSE_STUCK]) hits["cover_trp_stuck"]++;

  cover_trp_clock_missing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) latched_rise[CAUSE_CLK_MISSING]) hits["cover_trp_clock_missing"]++;

  cover_trp_lock :
  cover property (@(posedge clk_i) disable iff (!rst_ni) latched_rise[CAUSE_LOCK]) hits["cover_trp_lock"]++;

  cover_trp_overrun :
  cover property (@(posedge clk_i) disable iff (!rst_ni) latched_rise[CAUSE_OVERRUN]) hits["cover_trp_overrun"]++;

  cover_trp_missed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) latched_rise[CAUSE_MISSED]) hits["cover_trp_missed"]++;

  // the reset cause is latched on every axis as the core reset ends
  cover_trp_reset :
  cover property (@(posedge clk_i) !rst_ni ##1 rst_ni ##1 rst_ni ##1 (rst_ni && &reset_latched)) hits["cover_trp_reset"]++;

  // an axis tripped with no cause of its own, by a scope-all cause of another axis
  logic [NUM_AXES-1:0] scope_trip;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      scope_trip[n] = 1'b0;
      for (int m = 0; m < NUM_AXES; m++) begin
        if (m != n && (latched[m] & cfg_i[m][PROT_SCOPE][NUM_CAUSES-1:0]
                       & ~NUM_CAUSES'(1 << CAUSE_RESET)) != '0) begin
          scope_trip[n] = tripped_i[n] && latched[n] == '0;
        end
      end
    end
  end

  cover_trp_scope_all :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (scope_trip != '0) [* 3]) hits["cover_trp_scope_all"]++;

  // re-arm: the causes that were latched with their condition present or gone, checked a
  // few cycles later because the status words may lag the pulse
  logic [NUM_CAUSES-1:0] rearm_present[NUM_AXES];
  logic [NUM_CAUSES-1:0] rearm_gone[NUM_AXES];
  logic [2:0] rearm_wait[NUM_AXES];
  logic [NUM_AXES-1:0] rearm_kept;
  logic [NUM_AXES-1:0] rearm_cleared;

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      if (!rst_ni) begin
        rearm_present[n] <= '0;
        rearm_gone[n] <= '0;
        rearm_wait[n] <= '0;
        rearm_kept[n] <= 1'b0;
        rearm_cleared[n] <= 1'b0;
      end else begin
        rearm_kept[n] <= 1'b0;
        rearm_cleared[n] <= 1'b0;
        if (rearm_i[n]) begin
          rearm_present[n] <= latched[n] & prot_status_i[n][PROT_LIVE][NUM_CAUSES-1:0]
              & LEVEL_CAUSES;
          rearm_gone[n] <= latched[n] & ~prot_status_i[n][PROT_LIVE][NUM_CAUSES-1:0]
              & LEVEL_CAUSES;
          rearm_wait[n] <= 3'(REARM_SETTLE);
        end else if (rearm_wait[n] == 3'd1) begin
          rearm_kept[n] <= (rearm_present[n] & latched[n]) != '0;
          rearm_cleared[n] <= rearm_gone[n] != '0 && (rearm_gone[n] & latched[n]) == '0;
          rearm_wait[n] <= '0;
        end else if (rearm_wait[n] != '0) begin
          rearm_wait[n] <= rearm_wait[n] - 1'b1;
        end
      end
    end
  end

  cover_trp_rearm_present :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rearm_kept != '0) hits["cover_trp_rearm_present"]++;

  cover_trp_rearm_gone :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rearm_cleared != '0) hits["cover_trp_rearm_gone"]++;

  // safe states entered from switching gates
  logic [NUM_AXES-1:0] tripped_q;
  logic [NUM_AXES-1:0] short_watch;
  logic [NUM_AXES-1:0] trip_start;

  assign trip_start = tripped_i & ~tripped_q;

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      if (!rst_ni) begin
        tripped_q[n] <= 1'b1;
        short_watch[n] <= 1'b0;
      end else begin
        tripped_q[n] <= tripped_i[n];
        if (!tripped_i[n]) begin
          short_watch[n] <= 1'b0;
        end else if (trip_start[n]) begin
          short_watch[n] <= safe_state_i[n] == SAFE_LOW_SHORT && running[n]
              && axis_gates(gate_i, n) != '0;
        end
      end
    end
  end

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis
    logic [GATES_PER_AXIS-1:0] gates;
    logic high_on;
    logic comparator_trip;
    assign gates = axis_gates(gate_i, n);
    assign high_on = (gates & HIGH_SIDES) != '0;
    assign comparator_trip = ({under_low_i[n], over_high_i[n]}
                              & cfg_i[n][PROT_ENABLE][2*CH_PER_AXIS-1:0]) != '0;

    cover_trp_safe_all_off :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        trip_start[n] && running[n] && gates != '0 && safe_state_i[n] == SAFE_ALL_OFF
        ##2 tripped_i[n] && gates == '0) hits["cover_trp_safe_all_off"]++;

    cover_trp_safe_low_short :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        short_watch[n] && tripped_i[n] && gates == LOW_SIDES) hits["cover_trp_safe_low_short"]++;

    // a comparator flag while a high side is on: the high sides are off two cycles later
    cover_inv_trip_compare :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        comparator_trip && !tripped_i[n] && !hyst_active_i[n] ##1 high_on ##1 !high_on) hits["cover_inv_trip_compare"]++;

    cover_inv_trip_hysteresis :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        comparator_trip && !tripped_i[n] && hyst_active_i[n] ##1 high_on ##1 !high_on) hits["cover_inv_trip_hysteresis"]++;

    // a driver fault pin while a high side is on, gates off within the bound plus the
    // synchronizer
    logic pin_fault;
    logic pin_fault_q;
    logic [3:0] pin_wait;
    logic pin_safe;
    assign pin_fault = ((~drv_fault_ni[NUM_LEGS*n+:NUM_LEGS])
                        & cfg_i[n][PROT_ENABLE][CAUSE_DRV_FAULT0+:NUM_LEGS]) != '0;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        pin_fault_q <= 1'b1;
        pin_wait <= '0;
        pin_safe <= 1'b0;
      end else begin
        pin_fault_q <= pin_fault;
        pin_safe <= 1'b0;
        if (pin_fault && !pin_fault_q && !tripped_i[n] && high_on) begin
          pin_wait <= 4'd1;
        end else if (pin_wait != '0) begin
          if (!high_on) begin
            pin_safe <= (pin_wait <= 4'(PIN_TRIP_BOUND));
            pin_wait <= '0;
          end else if (pin_wait != '1) begin
            pin_wait <= pin_wait + 1'b1;
          end
        end
      end
    end

    cover_inv_trip_pin :
    cover property (@(posedge clk_i) disable iff (!rst_ni) pin_safe) hits["cover_inv_trip_pin"]++;

    // dead time exactly met at an off-to-on edge of either side
    for (genvar k = 0; k < NUM_LEGS; k++) begin : g_leg
      localparam int HIGH = GATES_PER_AXIS * n + 2 * k;
      localparam int LOW = HIGH + 1;
      logic [DEAD_W:0] off_high;
      logic [DEAD_W:0] off_low;
      logic [DEAD_W-1:0] dead_high_q;
      logic [DEAD_W-1:0] dead_low_q;
      logic gate_high_q;
      logic gate_low_q;

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          off_high <= '0;
          off_low <= '0;
          dead_high_q <= '0;
          dead_low_q <= '0;
          gate_high_q <= 1'b0;
          gate_low_q <= 1'b0;
        end else begin
          off_high <= gate_i[HIGH] ? '0 : off_high + (off_high != '1);
          off_low <= gate_i[LOW] ? '0 : off_low + (off_low != '1);
          dead_high_q <= dead_high_i[n][k];
          dead_low_q <= dead_low_i[n][k];
          gate_high_q <= gate_i[HIGH];
          gate_low_q <= gate_i[LOW];
        end
      end

      cover_inv_dead_exact_high :
      cover property (@(posedge clk_i) disable iff (!rst_ni)
          gate_i[HIGH] && !gate_high_q && dead_high_q != '0
          && off_low == {1'b0, dead_high_q}) hits["cover_inv_dead_exact_high"]++;

      cover_inv_dead_exact_low :
      cover property (@(posedge clk_i) disable iff (!rst_ni)
          gate_i[LOW] && !gate_low_q && dead_low_q != '0
          && off_high == {1'b0, dead_low_q}) hits["cover_inv_dead_exact_low"]++;
    end

    // hysteresis: a decision held back by the dwell or by the rate limit, told apart by
    // the time since the last change and the tokens left
    logic [COUNT_W-1:0] held;
    logic [COUNT_W-1:0] held_q;
    logic [COUNT_W-1:0] since_change;
    logic [NUM_LEGS-1:0] state_q;
    logic [7:0] tokens;
    logic [7:0] tokens_q;
    logic held_step;
    logic limited;
    logic [COUNT_W-1:0] dwell;
    logic [COUNT_W-1:0] rate_period;
    assign held = hyst_status_i[n][HYST_COUNT][31:16];
    assign tokens = hyst_status_i[n][HYST_STATE][23:16];
    assign limited = hyst_status_i[n][HYST_STATE][4];
    assign dwell = prm_i[n][PRM_HYST_DWELL][15:0];
    assign rate_period = prm_i[n][PRM_HYST_RATE][15:0];
    assign held_step = held != held_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        held_q <= '0;
        since_change <= '1;
        state_q <= '0;
        tokens_q <= '0;
      end else begin
        held_q <= held;
        state_q <= sw_state_i[n];
        tokens_q <= tokens;
        if (!sw_valid_i[n]) since_change <= '1;
        else if (sw_state_i[n] != state_q) since_change <= '0;
        else if (since_change != '1) since_change <= since_change + 1'b1;
      end
    end

    // the status may show the hold a cycle or two after the decision, so the dwell test
    // errs towards a hold by the rate limit and the rate test asks for a margin
    logic dwell_hold;
    logic rate_hold;
    assign dwell_hold = held_step && sw_valid_i[n] && since_change < dwell;
    assign rate_hold = held_step && sw_valid_i[n] && rate_period != '0
        && (tokens == '0 || tokens_q == '0) && {1'b0, since_change} >= {1'b0, dwell} + 17'd2;

    cover_hys_var_dwell_hold :
    cover property (@(posedge clk_i) disable iff (!rst_ni) dwell_hold && !limited) hits["cover_hys_var_dwell_hold"]++;

    cover_hys_var_rate_hold :
    cover property (@(posedge clk_i) disable iff (!rst_ni) rate_hold && !limited) hits["cover_hys_var_rate_hold"]++;

    cover_hys_lim_dwell_hold :
    cover property (@(posedge clk_i) disable iff (!rst_ni) dwell_hold && limited) hits["cover_hys_lim_dwell_hold"]++;

    cover_hys_lim_rate_hold :
    cover property (@(posedge clk_i) disable iff (!rst_ni) rate_hold && limited) hits["cover_hys_lim_rate_hold"]++;

    // scheduler overruns by refill and late, from the saturating status counters
    logic [15:0] refills;
    logic [15:0] refills_q;
    logic [15:0] lates;
    logic [15:0] lates_q;
    assign refills = sched_status_i[n][SCHED_OVERRUN][15:0];
    assign lates = sched_status_i[n][SCHED_OVERRUN][31:16];

    always_ff @(posedge clk_i) begin
      refills_q <= rst_ni ? refills : '0;
      lates_q <= rst_ni ? lates : '0;
    end

    cover_sch_overrun_refill :
    cover property (@(posedge clk_i) disable iff (!rst_ni) refills > refills_q) hits["cover_sch_overrun_refill"]++;

    cover_sch_overrun_late :
    cover property (@(posedge clk_i) disable iff (!rst_ni) lates > lates_q) hits["cover_sch_overrun_late"]++;

    cover_sch_missed :
    cover property (@(posedge clk_i) disable iff (!rst_ni) missed_i[n]) hits["cover_sch_missed"]++;
  end

  // two or more slots complete (triggered, samples and both pairs) on axes with valid
  // coefficients in one cycle
  logic [2:0] complete_count;

  always_comb begin
    complete_count = '0;
    for (int n = 0; n < NUM_AXES; n++) begin
      if (sched_status_i[n][SCHED_STATE][3:0] == 4'hf && coef_valid_i[n] && axis_enable_i[n]) begin
        complete_count += 3'd1;
      end
    end
  end

  cover_sch_ready_multiple :
  cover property (@(posedge clk_i) disable iff (!rst_ni) complete_count >= 3'd2) hits["cover_sch_ready_multiple"]++;

  // a preparation chunk issued between two control jobs
  sid_job_kind_e kind_last;
  sid_job_kind_e kind_before;
  logic [1:0] issues_seen;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      kind_last <= JOB_CONTROL;
      kind_before <= JOB_CONTROL;
      issues_seen <= '0;
    end else if (job_issue_i) begin
      kind_last <= job_kind_i;
      kind_before <= kind_last;
      if (issues_seen != 2'd2) issues_seen <= issues_seen + 1'b1;
    end
  end

  cover_sch_prepare_between :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      job_issue_i && job_kind_i == JOB_CONTROL && issues_seen == 2'd2
      && kind_last == JOB_PREPARE && kind_before == JOB_CONTROL) hits["cover_sch_prepare_between"]++;

  // a control job written before its deadline after waiting behind two other axes' jobs
  logic [31:0] now;
  logic [31:0] due[NUM_AXES];
  logic [NUM_AXES-1:0] following;
  logic [1:0] ahead[NUM_AXES];
  logic [NUM_AXES-1:0] met_contended;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now <= '0;
      following <= '0;
      met_contended <= '0;
      for (int n = 0; n < NUM_AXES; n++) begin
        due[n] <= '0;
        ahead[n] <= '0;
      end
    end else begin
      now <= now + 1'b1;
      met_contended <= '0;
      for (int n = 0; n < NUM_AXES; n++) begin
        if (job_event_i[n]) begin
          due[n] <= now + 32'(deadline_i[n]);
          following[n] <= axis_enable_i[n];
          ahead[n] <= '0;
        end else if (compares_ready_i[n] && following[n]) begin
          met_contended[n] <= now < due[n] && ahead[n] >= 2'd2;
          following[n] <= 1'b0;
        end else if (job_issue_i && job_kind_i == JOB_CONTROL && job_axis_i != AXIS_W'(n)
                     && following[n] && ahead[n] != '1) begin
          ahead[n] <= ahead[n] + 1'b1;
        end
      end
    end
  end

  cover_inv_job_contended :
  cover property (@(posedge clk_i) disable iff (!rst_ni) met_contended != '0) hits["cover_inv_job_contended"]++;

  // capture buffer
  sid_cap_state_e cap_state;
  logic cap_wrapped;
  logic cap_fault;
  assign cap_state = sid_cap_state_e'(cap_status_i[1:0]);
  assign cap_wrapped = cap_status_i[CAP_ST_WRAPPED];
  assign cap_fault = cap_status_i[CAP_ST_FAULT];

  cover_cap_trigger_software :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cap_trigger_sw_i && cap_state == CAP_RUN ##2 (cap_state == CAP_POST
                                                   || cap_state == CAP_FROZEN)) hits["cover_cap_trigger_software"]++;

  cover_cap_trigger_fault :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !cap_fault ##1 cap_fault) hits["cover_cap_trigger_fault"]++;

  cover_cap_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !cap_wrapped ##1 cap_wrapped) hits["cover_cap_wrap"]++;

  cover_cap_post_reached :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cap_state == CAP_POST ##1 cap_state == CAP_FROZEN) hits["cover_cap_post_reached"]++;

  cover_cap_read_behind_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cap_read_i ##1 !cap_done_i ##1 !cap_done_i ##1 (cap_done_i && !cap_error_i)) hits["cover_cap_read_behind_write"]++;

  logic read_parked;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) read_parked <= 1'b0;
    else if (cap_read_i) read_parked <= parked_i;
    else if (cap_done_i) read_parked <= 1'b0;
  end

  cover_cap_read_parked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_parked && cap_done_i && cap_error_i) hits["cover_cap_read_parked"]++;

  // park entry with gates switching, and exit until the gates run again
  logic exit_watch;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      exit_watch <= 1'b0;
    end else if (parked_i) begin
      exit_watch <= axis_enable_i != '0;
    end else if (running != '0) begin
      exit_watch <= 1'b0;
    end
  end

  logic [NUM_AXES-1:0] running_q;

  always_ff @(posedge clk_i) begin
    running_q <= rst_ni ? running : '0;
  end

  cover_prk_entry_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      !parked_i && running != '0 ##1 parked_i) hits["cover_prk_entry_traffic"]++;

  cover_prk_exit_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      exit_watch && !parked_i && (running & ~running_q) != '0) hits["cover_prk_exit_traffic"]++;

  // each reset alone while gates switch, and an APB access in the first cycle after it
  cover_rst_core_traffic :
  cover property (@(posedge clk_i)
      rst_ni && presetn_i && running != '0 ##1 !rst_ni && presetn_i) hits["cover_rst_core_traffic"]++;

  cover_rst_host_traffic :
  cover property (@(posedge clk_i)
      rst_ni && presetn_i && running != '0 ##1 rst_ni && !presetn_i) hits["cover_rst_host_traffic"]++;

  cover_rst_core_first_access :
  cover property (@(posedge clk_i) !rst_ni && presetn_i ##1 rst_ni && presetn_i && psel_i) hits["cover_rst_core_first_access"]++;

  cover_rst_host_first_access :
  cover property (@(posedge clk_i) rst_ni && !presetn_i ##1 rst_ni && presetn_i && psel_i) hits["cover_rst_host_first_access"]++;

endmodule
