module sid_cover_sensorless
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // host settings and events
    input logic [NUM_AXES-1:0] axis_enable_i,
    input logic [NUM_AXES-1:0] sensorless_i,
    input logic [NUM_AXES-1:0] lend_i,
    input logic [NUM_AXES-1:0] res_source_i,
    input logic [NUM_AXES-1:0] rearm_i,
    input sid_prm_words_t prm_i[NUM_AXES],
    input sid_prm_words_t prm_shadow_i[NUM_AXES],
    input sid_word_t sl_cfg_i[NUM_AXES][SL_CFG_WORDS],
    input sid_word_t sl_status_i[NUM_AXES][SL_STATUS_WORDS],
    input sid_word_t sched_status_i[NUM_AXES][ST_SCHED_WORDS],
    input logic [NUM_AXES-1:0] evt_sl_mode_i,
    input logic [NUM_AXES-1:0] evt_sl_lost_i,

    // observer entries, slots and jobs
    input logic update_valid_i,
    input logic update_obs_i,
    input logic [NUM_OBS-1:0] obs_valid_i,
    input logic job_issue_i,
    input sid_job_kind_e job_kind_i,
    input logic job_observe_i,
    input logic job_restart_i,
    input logic job_reseed_i,
    input logic parked_i,

    // resolvers turned on while the excitation runs
    input logic [NUM_RES-1:0] res_on_i,
    input logic res_exc_en_i,

    // host bus
    input logic [PADDR_W-1:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic pready_i,
    input logic pslverr_i
);

  localparam int SCHED_GATE_SKIPS = 6;

  int unsigned hits[string];

  final begin
    foreach (hits[label]) $display("cover hit %s %0d", label, hits[label]);
  end

  // mode of each axis and its change, alignment, offset and gate skips
  sid_sl_mode_e mode[NUM_AXES];
  sid_sl_mode_e mode_q[NUM_AXES];
  logic [NUM_AXES-1:0] aligning;
  logic [NUM_AXES-1:0] aligning_q;
  sid_word_t offset_q[NUM_AXES];
  logic [15:0] gate_skips_q[NUM_AXES];
  logic [NUM_AXES-1:0] changed;
  logic [NUM_AXES-1:0] offset_step;
  logic [NUM_AXES-1:0] gate_skip;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      mode[n] = sid_sl_mode_e'(sl_status_i[n][SL_ST_STATE][SL_STATE_MODE_LSB+:2]);
      aligning[n] = sl_status_i[n][SL_ST_STATE][SL_STATE_ALIGNING];
      changed[n] = mode[n] != mode_q[n];
      offset_step[n] = mode[n] == SL_OBSERVER && mode_q[n] == SL_OBSERVER
          && sl_status_i[n][SL_ST_OFFSET] != offset_q[n] && offset_q[n] != '0;
      gate_skip[n] = sched_status_i[n][SCHED_GATE_SKIPS][15:0] != gate_skips_q[n];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      mode_q[n] <= rst_ni ? mode[n] : SL_OFF;
      offset_q[n] <= sl_status_i[n][SL_ST_OFFSET];
      gate_skips_q[n] <= sched_status_i[n][SCHED_GATE_SKIPS][15:0];
    end
    aligning_q <= rst_ni ? aligning : '0;
  end

  function automatic logic any_change(input sid_sl_mode_e from, input sid_sl_mode_e to);
    for (int n = 0; n < NUM_AXES; n++) begin
      if (changed[n] && mode_q[n] == from && mode[n] == to) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic any_mode(input sid_sl_mode_e value);
    for (int n = 0; n < NUM_AXES; n++) begin
      if (sensorless_i[n] && mode[n] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a re-arm of an enabled sensorless axis in FORCED or OBSERVER restarts it
  logic rearm_running;
  logic lost_timeout;
  logic lost_loss;
  logic gate_skip_lost;
  logic gate_skip_resolver;

  always_comb begin
    rearm_running = 1'b0;
    lost_timeout = 1'b0;
    lost_loss = 1'b0;
    gate_skip_lost = 1'b0;
    gate_skip_resolver = 1'b0;
    for (int n = 0; n < NUM_AXES; n++) begin
      if (rearm_i[n] && sensorless_i[n] && axis_enable_i[n]
          && (mode[n] == SL_FORCED || mode[n] == SL_OBSERVER)) begin
        rearm_running = 1'b1;
      end
      if (evt_sl_lost_i[n] || (changed[n] && mode[n] == SL_LOST)) begin
        lost_timeout |= sl_status_i[n][SL_ST_STATE][SL_STATE_LOST_CAUSE_LSB+:2] == SL_LOST_TIMEOUT;
        lost_loss |= sl_status_i[n][SL_ST_STATE][SL_STATE_LOST_CAUSE_LSB+:2] == SL_LOST_LOSS;
      end
      if (gate_skip[n] && sensorless_i[n] && mode[n] == SL_LOST) gate_skip_lost = 1'b1;
      if (gate_skip[n] && res_source_i[n]) gate_skip_resolver = 1'b1;
    end
  end

  // observer entries and jobs
  logic job_fresh;
  logic job_reseed;
  logic update_slot;

  assign job_fresh = job_issue_i && job_kind_i == JOB_CONTROL && job_observe_i && job_restart_i;
  assign job_reseed = job_issue_i && job_kind_i == JOB_CONTROL && job_observe_i && job_reseed_i
      && !job_restart_i;
  assign update_slot = update_valid_i && update_obs_i;

  logic [NUM_RES-1:0] res_on_q;
  logic turn_on_running;

  always_ff @(posedge clk_i) res_on_q <= rst_ni ? res_on_i : '0;

  assign turn_on_running = (res_on_i & ~res_on_q) != '0 && res_exc_en_i;

  // refusals of the sensorless rules, and the asynchronous settings a sensorless axis takes,
  // classified in the setup cycle of a write and counted by its answer
  typedef enum int {
    REFUSE_NONE,
    REFUSE_ENABLE,
    REFUSE_RES_SOURCE,
    REFUSE_LEND,
    TAKE_ASYNC,
    TAKE_COMMIT,
    REFUSE_ORDER
  } refusal_e;

  refusal_e refusal;
  refusal_e refusal_q;

  function automatic sid_word_t merged(input sid_word_t old, input sid_word_t data,
                                       input logic [3:0] strobe);
    sid_word_t value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    return value;
  endfunction

  // the rule that a write in its setup cycle breaks on axis n, if any
  function automatic refusal_e refusal_of(input int n);
    logic [PADDR_W-1:0] base;
    logic [PADDR_W-1:0] handover_addr;
    logic [PADDR_W-1:0] low_addr;
    logic sensorless;
    logic source;
    logic lend;
    sid_word_t handover;
    sid_word_t low;
    sid_prm_mode_t active_mode;
    sid_prm_mode_t shadow_mode;
    active_mode = sid_prm_mode_t'(prm_i[n][PRM_MODE]);
    shadow_mode = sid_prm_mode_t'(prm_shadow_i[n][PRM_MODE]);
    base = AXIS_BASE + PADDR_W'(n * AXIS_STRIDE);
    handover_addr = base + PADDR_W'(AX_SL_BASE) + PADDR_W'(4 * SL_CFG_HANDOVER);
    low_addr = base + PADDR_W'(AX_SL_BASE) + PADDR_W'(4 * SL_CFG_LOW);
    sensorless = pstrb_i[2] ? pwdata_i[AX_CTRL_SENSORLESS] : sensorless_i[n];
    source = pstrb_i[1] ? pwdata_i[AX_CTRL_RES_SOURCE] : res_source_i[n];
    lend = pstrb_i[1] ? pwdata_i[AX_CTRL_LEND] : lend_i[n];
    handover = paddr_i == handover_addr ? merged(sl_cfg_i[n][SL_CFG_HANDOVER], pwdata_i, pstrb_i)
        : sl_cfg_i[n][SL_CFG_HANDOVER];
    low = paddr_i == low_addr ? merged(sl_cfg_i[n][SL_CFG_LOW], pwdata_i, pstrb_i)
        : sl_cfg_i[n][SL_CFG_LOW];
    if (paddr_i == base + PADDR_W'(AX_CTRL)) begin
      if (axis_enable_i[n] && sensorless != sensorless_i[n]) return REFUSE_ENABLE;
      if (sensorless && source) return REFUSE_RES_SOURCE;
      if (sensorless && lend) return REFUSE_LEND;
      if (sensorless && active_mode.async_enable) return TAKE_ASYNC;
    end
    if (paddr_i == base + PADDR_W'(AX_CMD) && pstrb_i[0] && pwdata_i[AX_CMD_COMMIT]
        && sensorless_i[n] && shadow_mode.async_enable) begin
      return TAKE_COMMIT;
    end
    if ((paddr_i == handover_addr || paddr_i == low_addr) && handover != '0 && low >= handover) begin
      return REFUSE_ORDER;
    end
    return REFUSE_NONE;
  endfunction

  always_comb begin
    refusal = REFUSE_NONE;
    if (psel_i && !penable_i && pwrite_i) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (refusal_of(n) != REFUSE_NONE) refusal = refusal_of(n);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (psel_i && !penable_i) refusal_q <= refusal;
    else if (pready_i) refusal_q <= REFUSE_NONE;
  end

  logic refused;
  logic taken;
  assign refused = pready_i && pslverr_i;
  assign taken = pready_i && !pslverr_i;

  // modes
  cover_sls_mode_forced :
  cover property (@(posedge clk_i) disable iff (!rst_ni) any_mode(SL_FORCED)) hits["cover_sls_mode_forced"]++;

  cover_sls_mode_observer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) any_mode(SL_OBSERVER)) hits["cover_sls_mode_observer"]++;

  cover_sls_mode_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) any_mode(SL_LOST)) hits["cover_sls_mode_lost"]++;

  cover_sls_mode_off_parked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) parked_i && any_mode(SL_OFF)) hits["cover_sls_mode_off_parked"]++;

  // transitions
  cover_sls_off_forced :
  cover property (@(posedge clk_i) disable iff (!rst_ni) any_change(SL_OFF, SL_FORCED)) hits["cover_sls_off_forced"]++;

  cover_sls_handover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) any_change(SL_FORCED, SL_OBSERVER)) hits["cover_sls_handover"]++;

  cover_sls_observer_forced :
  cover property (@(posedge clk_i) disable iff (!rst_ni) any_change(SL_OBSERVER, SL_FORCED)) hits["cover_sls_observer_forced"]++;

  cover_sls_forced_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) any_change(SL_FORCED, SL_LOST)) hits["cover_sls_forced_lost"]++;

  cover_sls_observer_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) any_change(SL_OBSERVER, SL_LOST)) hits["cover_sls_observer_lost"]++;

  cover_sls_lost_forced :
  cover property (@(posedge clk_i) disable iff (!rst_ni) any_change(SL_LOST, SL_FORCED)) hits["cover_sls_lost_forced"]++;

  cover_sls_lost_off :
  cover property (@(posedge clk_i) disable iff (!rst_ni) any_change(SL_LOST, SL_OFF)) hits["cover_sls_lost_off"]++;

  cover_sls_forced_off :
  cover property (@(posedge clk_i) disable iff (!rst_ni) any_change(SL_FORCED, SL_OFF)) hits["cover_sls_forced_off"]++;

  cover_sls_observer_off :
  cover property (@(posedge clk_i) disable iff (!rst_ni) any_change(SL_OBSERVER, SL_OFF)) hits["cover_sls_observer_off"]++;

  cover_sls_rearm_restart :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rearm_running) hits["cover_sls_rearm_restart"]++;

  cover_sls_mode_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_sl_mode_i != '0) hits["cover_sls_mode_event"]++;

  // alignment, offset and losses
  cover_sls_align :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (aligning & ~aligning_q) != '0) hits["cover_sls_align"]++;

  cover_sls_align_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (~aligning & aligning_q & sensorless_i) != '0) hits["cover_sls_align_end"]++;

  cover_sls_offset_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni) offset_step != '0) hits["cover_sls_offset_step"]++;

  cover_sls_lost_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lost_timeout) hits["cover_sls_lost_timeout"]++;

  cover_sls_lost_loss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lost_loss) hits["cover_sls_lost_loss"]++;

  // observer jobs, entries and slots
  cover_sls_job_fresh :
  cover property (@(posedge clk_i) disable iff (!rst_ni) job_fresh) hits["cover_sls_job_fresh"]++;

  cover_sls_job_reseed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) job_reseed) hits["cover_sls_job_reseed"]++;

  cover_sls_slot_update :
  cover property (@(posedge clk_i) disable iff (!rst_ni) update_slot) hits["cover_sls_slot_update"]++;

  cover_sls_slot_valid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) obs_valid_i != '0) hits["cover_sls_slot_valid"]++;

  // gate skips
  cover_sls_gate_skip_resolver :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gate_skip_resolver) hits["cover_sls_gate_skip_resolver"]++;

  cover_sls_gate_skip_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gate_skip_lost) hits["cover_sls_gate_skip_lost"]++;

  // a resolver that turns on while the excitation runs, so a peak can come just before it
  cover_res_on_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) turn_on_running) hits["cover_res_on_running"]++;

  // refusals
  cover_sls_refuse_enable :
  cover property (@(posedge clk_i) refused && refusal_q == REFUSE_ENABLE) hits["cover_sls_refuse_enable"]++;

  cover_sls_refuse_res_source :
  cover property (@(posedge clk_i) refused && refusal_q == REFUSE_RES_SOURCE) hits["cover_sls_refuse_res_source"]++;

  cover_sls_refuse_lend :
  cover property (@(posedge clk_i) refused && refusal_q == REFUSE_LEND) hits["cover_sls_refuse_lend"]++;

  // asynchronous sampling taken on a sensorless axis
  cover_sls_take_async :
  cover property (@(posedge clk_i) taken && refusal_q == TAKE_ASYNC) hits["cover_sls_take_async"]++;

  cover_sls_take_commit :
  cover property (@(posedge clk_i) taken && refusal_q == TAKE_COMMIT) hits["cover_sls_take_commit"]++;

  cover_sls_refuse_order :
  cover property (@(posedge clk_i) refused && refusal_q == REFUSE_ORDER) hits["cover_sls_refuse_order"]++;

endmodule
