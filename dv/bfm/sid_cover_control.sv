module sid_cover_control
  import sid_pkg::*;
#(
    parameter int STEP_JOBS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // job interface
    input logic job_issue_i,
    input sid_job_kind_e job_kind_i,
    input logic [AXIS_W-1:0] job_axis_i,
    input sid_law_e job_law_i,
    input logic job_done_i,

    // host registers as the units see them
    input sid_word_t ref_dq_i[NUM_AXES],
    input sid_prm_words_t prm_i[NUM_AXES],
    input sid_cfg_words_t cfg_i[NUM_AXES],
    input logic [NUM_AXES-1:0] commit_pending_i,
    input sid_angle_src_e angle_src_i[NUM_AXES],
    input logic [DIV_W-1:0] sdm_div_i,
    input logic [NUM_AXES-1:0] evt_index_i,
    input sid_word_t dp_status_i[NUM_AXES][ST_DP_WORDS],
    input sid_word_t enc_status_i[NUM_AXES][ST_ENC_WORDS],
    input sid_word_t pwm_status_i[NUM_AXES][ST_PWM_WORDS],

    // modulator, protection and power manager
    input logic [NUM_AXES-1:0] sample_event_i,
    input logic [NUM_AXES-1:0] job_event_i,
    input logic [GATES_PER_AXIS-1:0] request_i[NUM_AXES],
    input logic [DEAD_W-1:0] dead_high_i[NUM_AXES][NUM_LEGS],
    input logic [DEAD_W-1:0] dead_low_i[NUM_AXES][NUM_LEGS],
    input logic [NUM_AXES-1:0] tripped_i,
    input logic [NUM_AXES-1:0] override_i,
    input logic [NUM_AXES-1:0] hyst_active_i,
    input logic en_dp_i
);

  localparam int LAW_CLASS_PI = 0;
  localparam int LAW_CLASS_DEADBEAT = 1;
  localparam int LAW_CLASS_HYST = 2;
  localparam int RUN_W = 18;
  localparam int GAP_W = 8;
  localparam int PWM_CARRIER = 0;
  localparam int PWM_PERIOD = 1;
  localparam int PWM_COUNT = 4;
  localparam int PWM_RISING = 16;
  localparam int PWM_RUNNING = 17;
  localparam int TRANSFER_W = 16;

  function automatic int law_class(input sid_law_e law);
    case (law)
      LAW_PI: return LAW_CLASS_PI;
      LAW_DEADBEAT: return LAW_CLASS_DEADBEAT;
      default: return LAW_CLASS_HYST;
    endcase
  endfunction

  // law of the last control job and control jobs since the last reference change
  sid_law_e last_law[NUM_AXES];
  logic [NUM_AXES-1:0] law_seen;
  sid_word_t ref_q[NUM_AXES];
  int unsigned jobs_since_step[NUM_AXES];

  // job in the datapath, for the status words written at its done
  logic [AXIS_W-1:0] busy_axis;
  sid_job_kind_e busy_kind;
  logic status_due;
  logic [AXIS_W-1:0] status_axis;

  // register values of the previous cycle
  logic [OSR_W-1:0] osr_q[NUM_AXES];
  logic [PERIOD_W-1:0] period_q[NUM_AXES];
  logic [DIV_W-1:0] div_q;
  logic [NUM_AXES-1:0] tripped_q;

  // running flag and compare transfers of the modulator
  logic [TRANSFER_W-1:0] transfers_q[NUM_AXES];
  logic [NUM_AXES-1:0] running;
  logic [NUM_AXES-1:0] transfer;
  logic [NUM_AXES-1:0] zero_vertex;
  logic [NUM_AXES-1:0] period_vertex;

  always_comb begin
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      sid_word_t carrier;
      carrier = pwm_status_i[axis][PWM_CARRIER];
      running[axis] = carrier[PWM_RUNNING];
      transfer[axis] = pwm_status_i[axis][PWM_COUNT][TRANSFER_W-1:0] != transfers_q[axis];
      zero_vertex[axis] = carrier[PWM_RISING] && carrier[PERIOD_W-1:0] == '0;
      period_vertex[axis] = !carrier[PWM_RISING]
          && carrier[PERIOD_W-1:0] == pwm_status_i[axis][PWM_PERIOD][PERIOD_W-1:0];
    end
  end

  // encoder position and cycles since its last count
  logic [23:0] position_q[NUM_AXES];
  logic [GAP_W-1:0] count_gap[NUM_AXES];

  // cycles each leg has held one side on without a break
  logic [RUN_W-1:0] low_run[NUM_AXES][NUM_LEGS];
  logic [RUN_W-1:0] high_run[NUM_AXES][NUM_LEGS];

  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      ref_q[axis] <= ref_dq_i[axis];
      osr_q[axis] <= cfg_i[axis][CFG_SDM_FIRST][OSR_W-1:0];
      period_q[axis] <= prm_i[axis][PRM_PERIOD][PERIOD_W-1:0];
      position_q[axis] <= enc_status_i[axis][0][23:0];
      transfers_q[axis] <= pwm_status_i[axis][PWM_COUNT][TRANSFER_W-1:0];
    end
    div_q <= sdm_div_i;
    tripped_q <= tripped_i;

    if (!rst_ni) begin
      law_seen <= '0;
      status_due <= 1'b0;
      status_axis <= '0;
      busy_axis <= '0;
      busy_kind <= JOB_CONTROL;
      for (int axis = 0; axis < NUM_AXES; axis++) begin
        last_law[axis] <= LAW_PI;
        jobs_since_step[axis] <= STEP_JOBS;
        count_gap[axis] <= '1;
        for (int leg = 0; leg < NUM_LEGS; leg++) begin
          low_run[axis][leg]  <= '0;
          high_run[axis][leg] <= '0;
        end
      end
    end else begin
      // law history
      for (int axis = 0; axis < NUM_AXES; axis++) begin
        if (ref_dq_i[axis] != ref_q[axis]) jobs_since_step[axis] <= 0;
      end
      if (job_issue_i && job_kind_i == JOB_CONTROL) begin
        last_law[job_axis_i] <= job_law_i;
        law_seen[job_axis_i] <= 1'b1;
        if (ref_dq_i[job_axis_i] == ref_q[job_axis_i] && jobs_since_step[job_axis_i] < STEP_JOBS)
          jobs_since_step[job_axis_i] <= jobs_since_step[job_axis_i] + 1;
      end

      // status words follow the done cycle
      if (job_issue_i) begin
        busy_axis <= job_axis_i;
        busy_kind <= job_kind_i;
      end
      status_due  <= job_done_i && busy_kind == JOB_CONTROL;
      status_axis <= busy_axis;

      // encoder counts
      for (int axis = 0; axis < NUM_AXES; axis++) begin
        if (enc_status_i[axis][0][23:0] != position_q[axis]) count_gap[axis] <= '0;
        else if (count_gap[axis] != '1) count_gap[axis] <= count_gap[axis] + 1'b1;
      end

      // legs held at one side
      for (int axis = 0; axis < NUM_AXES; axis++) begin
        for (int leg = 0; leg < NUM_LEGS; leg++) begin
          if (running[axis] && !override_i[axis] && !hyst_active_i[axis]
              && !request_i[axis][2*leg] && request_i[axis][2*leg+1]) begin
            if (low_run[axis][leg] != '1) low_run[axis][leg] <= low_run[axis][leg] + 1'b1;
          end else begin
            low_run[axis][leg] <= '0;
          end
          if (running[axis] && !override_i[axis] && !hyst_active_i[axis]
              && request_i[axis][2*leg] && !request_i[axis][2*leg+1]) begin
            if (high_run[axis][leg] != '1) high_run[axis][leg] <= high_run[axis][leg] + 1'b1;
          end else begin
            high_run[axis][leg] <= '0;
          end
        end
      end
    end
  end

  // law changes at the issue of a control job, early in a reference step
  logic law_step_change;
  int law_from;
  int law_to;

  always_comb begin
    law_step_change = job_issue_i && job_kind_i == JOB_CONTROL && law_seen[job_axis_i]
        && law_class(last_law[job_axis_i]) != law_class(job_law_i)
        && jobs_since_step[job_axis_i] < STEP_JOBS;
    law_from = law_class(last_law[job_axis_i]);
    law_to = law_class(job_law_i);
  end

  // a leg at 0% or 100% for a whole carrier period under a compare law, with both dead
  // times and the minimum pulse set
  logic [NUM_LEGS-1:0] leg_zero;
  logic [NUM_LEGS-1:0] leg_full;

  always_comb begin
    leg_zero = '0;
    leg_full = '0;
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      int unsigned period;
      logic pulse_limits;
      period = prm_i[axis][PRM_PERIOD][PERIOD_W-1:0] < 16 ? 16 : prm_i[axis][PRM_PERIOD][PERIOD_W-1:0];
      pulse_limits = cfg_i[axis][CFG_PWM_FIRST+3][15:0] != '0;
      for (int leg = 0; leg < NUM_LEGS; leg++) begin
        if (pulse_limits && dead_high_i[axis][leg] != '0 && dead_low_i[axis][leg] != '0) begin
          if (low_run[axis][leg] == RUN_W'(2 * period)) leg_zero[leg] = 1'b1;
          if (high_run[axis][leg] == RUN_W'(2 * period)) leg_full[leg] = 1'b1;
        end
      end
    end
  end

  // voltage circle limit in the status words of a control job
  logic limit_pi;
  logic limit_deadbeat;

  always_comb begin
    sid_word_t flags;
    flags = dp_status_i[status_axis][6];
    limit_pi = status_due && flags[0] && flags[5:4] == LAW_PI;
    limit_deadbeat = status_due && flags[0] && flags[5:4] == LAW_DEADBEAT;
  end

  // settings changed while the gates run
  logic osr_running;
  logic period_running;
  logic divider_running;

  always_comb begin
    osr_running = 1'b0;
    period_running = 1'b0;
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      if (running[axis] && cfg_i[axis][CFG_SDM_FIRST][OSR_W-1:0] != osr_q[axis])
        osr_running = 1'b1;
      if (running[axis] && prm_i[axis][PRM_PERIOD][PERIOD_W-1:0] != period_q[axis])
        period_running = 1'b1;
    end
    divider_running = running != '0 && sdm_div_i != div_q;
  end

  // trips
  logic [NUM_AXES-1:0] trip_rise;
  assign trip_rise = tripped_i & ~tripped_q;

  // encoder wraps and index pulses right after a count at the highest rate
  logic wrap_forward;
  logic wrap_backward;
  logic index_forward;
  logic index_backward;
  logic hall_job;

  always_comb begin
    wrap_forward = 1'b0;
    wrap_backward = 1'b0;
    index_forward = 1'b0;
    index_backward = 1'b0;
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      logic [23:0] cpr;
      logic [23:0] position;
      logic fast;
      cpr = cfg_i[axis][CFG_ENC_FIRST][23:0];
      position = enc_status_i[axis][0][23:0];
      fast = 32'(count_gap[axis]) <= 32'(cfg_i[axis][CFG_ENC_FIRST+3][7:0]) + 1;
      if (fast && cpr > 1 && position_q[axis] == cpr - 1 && position == 0) wrap_forward = 1'b1;
      if (fast && cpr > 1 && position_q[axis] == 0 && position == cpr - 1) wrap_backward = 1'b1;
      if (fast && evt_index_i[axis]) begin
        if (enc_status_i[axis][4][2]) index_backward = 1'b1;
        else index_forward = 1'b1;
      end
    end
    hall_job = job_issue_i && job_kind_i == JOB_CONTROL && angle_src_i[job_axis_i] == ANGLE_HALL
        && running[job_axis_i];
  end

  // transfers at the load points of each mode and sample events by mode while the gates run
  logic [3:0] load_by_mode;
  logic [3:0] sample_by_mode;
  logic timer_job;

  always_comb begin
    load_by_mode = '0;
    sample_by_mode = '0;
    timer_job = 1'b0;
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      sid_prm_mode_t mode;
      mode = sid_prm_mode_t'(prm_i[axis][PRM_MODE]);
      if (running[axis] && transfer[axis]) begin
        case (mode.load_mode)
          LOAD_ZERO: load_by_mode[LOAD_ZERO] |= zero_vertex[axis];
          LOAD_PERIOD: load_by_mode[LOAD_PERIOD] |= period_vertex[axis];
          LOAD_BOTH: load_by_mode[LOAD_BOTH] |= zero_vertex[axis] || period_vertex[axis];
          default: load_by_mode[mode.load_mode] = 1'b1;
        endcase
      end
      if (running[axis] && sample_event_i[axis] && !mode.async_enable)
        sample_by_mode[mode.sample_mode] = 1'b1;
      if (running[axis] && job_event_i[axis] && !sample_event_i[axis] && mode.async_enable)
        timer_job = 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // law changes in the middle of a step
  cover_law_pi_to_deadbeat :
  cover property (law_step_change && law_from == LAW_CLASS_PI && law_to == LAW_CLASS_DEADBEAT);

  cover_law_deadbeat_to_pi :
  cover property (law_step_change && law_from == LAW_CLASS_DEADBEAT && law_to == LAW_CLASS_PI);

  cover_law_pi_to_hyst :
  cover property (law_step_change && law_from == LAW_CLASS_PI && law_to == LAW_CLASS_HYST);

  cover_law_hyst_to_pi :
  cover property (law_step_change && law_from == LAW_CLASS_HYST && law_to == LAW_CLASS_PI);

  cover_law_deadbeat_to_hyst :
  cover property (law_step_change && law_from == LAW_CLASS_DEADBEAT && law_to == LAW_CLASS_HYST);

  cover_law_hyst_to_deadbeat :
  cover property (law_step_change && law_from == LAW_CLASS_HYST && law_to == LAW_CLASS_DEADBEAT);

  // duty limits on every leg
  cover_pwm_zero_leg_a :
  cover property (leg_zero[0]);

  cover_pwm_zero_leg_b :
  cover property (leg_zero[1]);

  cover_pwm_zero_leg_c :
  cover property (leg_zero[2]);

  cover_pwm_full_leg_a :
  cover property (leg_full[0]);

  cover_pwm_full_leg_b :
  cover property (leg_full[1]);

  cover_pwm_full_leg_c :
  cover property (leg_full[2]);

  // voltage circle
  cover_sat_pi :
  cover property (limit_pi);

  cover_sat_deadbeat :
  cover property (limit_deadbeat);

  // settings changed while running
  cover_cfg_osr_running :
  cover property (osr_running);

  cover_cfg_period_running :
  cover property (period_running);

  cover_cfg_divider_running :
  cover property (divider_running);

  // trips in corners
  cover_tco_trip_commit :
  cover property ((trip_rise & commit_pending_i) != '0);

  cover_tco_trip_gated :
  cover property (trip_rise != '0 && !en_dp_i);

  cover_tco_trip_hyst :
  cover property ((trip_rise & hyst_active_i) != '0);

  // encoder at the highest count rate, Hall angle
  cover_ang_wrap_forward :
  cover property (wrap_forward);

  cover_ang_wrap_backward :
  cover property (wrap_backward);

  cover_ang_index_forward :
  cover property (index_forward);

  cover_ang_index_backward :
  cover property (index_backward);

  cover_ang_hall_loop :
  cover property (hall_job);

  // load and sample modes
  cover_mod_load_zero :
  cover property (load_by_mode[LOAD_ZERO]);

  cover_mod_load_period :
  cover property (load_by_mode[LOAD_PERIOD]);

  cover_mod_load_both :
  cover property (load_by_mode[LOAD_BOTH]);

  cover_mod_load_immediate :
  cover property (load_by_mode[LOAD_IMMEDIATE]);

  cover_mod_sample_zero :
  cover property (sample_by_mode[SMP_ZERO]);

  cover_mod_sample_period :
  cover property (sample_by_mode[SMP_PERIOD]);

  cover_mod_sample_both :
  cover property (sample_by_mode[SMP_BOTH]);

  cover_mod_sample_quad :
  cover property (sample_by_mode[SMP_QUAD]);

  cover_mod_sample_timer :
  cover property (timer_job);

endmodule
