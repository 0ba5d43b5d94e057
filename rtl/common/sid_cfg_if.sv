interface sid_cfg_if;
  import sid_pkg::*;

  // global
  logic park_request;
  logic [DIV_W-1:0] sdm_div;
  logic restart;
  logic cap_trigger_sw;
  sid_word_t cap_ctrl;

  // per axis, host reset domain
  logic [NUM_AXES-1:0] axis_enable;
  logic [CH_PER_AXIS-1:0] ch_enable[NUM_AXES];
  sid_safe_e safe_state[NUM_AXES];
  sid_angle_src_e angle_src[NUM_AXES];
  logic [NUM_AXES-1:0] capture_select;
  sid_word_t ref_dq[NUM_AXES];
  sid_cfg_words_t cfg[NUM_AXES];
  sid_prm_words_t prm[NUM_AXES];
  sid_prm_words_t prm_shadow[NUM_AXES];

  // resolvers: lending, angle source, excitation set, per-resolver words
  logic [NUM_AXES-1:0] lend;
  logic [NUM_AXES-1:0] res_source;
  logic [RES_W-1:0] res_select[NUM_AXES];
  logic [NUM_RES-1:0] res_on;
  logic [RES_PERIOD_W-1:0] res_period_shadow;
  logic [RES_PERIOD_W-1:0] res_period;
  sid_word_t res_set_shadow[NUM_RES];
  sid_word_t res_set[NUM_RES];
  logic [RES_AMPL_W-1:0] res_ampl;
  logic res_commit_pending;
  logic res_apply;
  sid_word_t res_cfg[NUM_RES][RES_CFG_WORDS];
  sid_word_t res_status[NUM_RES][RES_STATUS_WORDS];
  sid_word_t res_state;

  // sensorless source, per-axis sensorless words, observer slot words
  logic [NUM_AXES-1:0] sensorless;
  sid_word_t sl_cfg[NUM_AXES][SL_CFG_WORDS];
  sid_word_t sl_status[NUM_AXES][SL_STATUS_WORDS];
  sid_word_t obs_cfg[NUM_OBS][RES_CFG_WORDS];
  sid_word_t obs_status[NUM_OBS][RES_STATUS_WORDS];

  // commit and re-arm
  logic [NUM_AXES-1:0] commit_pending;
  logic [NUM_AXES-1:0] apply;
  logic [NUM_AXES-1:0] rearm;
  logic host_reset;

  // derived coefficients
  logic [NUM_AXES-1:0] coef_active;
  logic [NUM_AXES-1:0] coef_valid;
  sid_coef_words_t dp_coef[NUM_AXES];

  // unit status words
  sid_word_t sdm_status[NUM_AXES][ST_SDM_WORDS];
  sid_word_t enc_status[NUM_AXES][ST_ENC_WORDS];
  sid_word_t prot_status[NUM_AXES][ST_PROT_WORDS];
  sid_word_t sched_status[NUM_AXES][ST_SCHED_WORDS];
  sid_word_t pwm_status[NUM_AXES][ST_PWM_WORDS];
  sid_word_t dp_status[NUM_AXES][ST_DP_WORDS];
  sid_word_t hyst_status[NUM_AXES][ST_HYST_WORDS];
  sid_word_t pm_count[PM_COUNT_WORDS];
  sid_word_t glb_status;
  sid_word_t cap_status;

  // interrupt events, one-cycle pulses
  logic [NUM_AXES-1:0] evt_trip;
  logic [NUM_AXES-1:0] evt_overrun;
  logic [NUM_AXES-1:0] evt_lock_lost;
  logic [NUM_AXES-1:0] evt_index;
  logic [NUM_AXES-1:0] evt_skipped;
  logic evt_cap_triggered;
  logic evt_parked;
  logic [RES_FAULT_W-1:0] evt_res_fault[NUM_RES];
  logic [NUM_RES-1:0] evt_res_valid;
  logic [NUM_AXES-1:0] evt_sl_mode;
  logic [NUM_AXES-1:0] evt_sl_lost;

  modport host(
      output park_request, sdm_div, restart, cap_trigger_sw, cap_ctrl,
      output axis_enable, ch_enable, safe_state, angle_src, capture_select, ref_dq, cfg, prm,
      output prm_shadow, commit_pending, rearm,
      input apply, coef_valid, dp_coef,
      input sdm_status, enc_status, prot_status, sched_status, pwm_status, dp_status, hyst_status,
      input pm_count,
      input glb_status, cap_status,
      input evt_trip, evt_overrun, evt_lock_lost, evt_index, evt_skipped, evt_cap_triggered,
      input evt_parked,
      output lend, res_source, res_select, res_on, res_period_shadow, res_period, res_set_shadow,
      output res_set, res_ampl, res_commit_pending, res_cfg,
      input res_apply, res_status, res_state, evt_res_fault, evt_res_valid,
      output sensorless, sl_cfg, obs_cfg,
      input sl_status, obs_status, evt_sl_mode, evt_sl_lost
  );

  modport sdm(
      input sdm_div, axis_enable, ch_enable, cfg, lend, res_on, res_set,
      output sdm_status, evt_lock_lost
  );

  modport angle(
      input axis_enable, angle_src, cfg, res_source, res_select, res_on,
      input sensorless, sl_cfg, rearm,
      output enc_status, evt_index, sl_status, evt_sl_mode, evt_sl_lost
  );

  modport sched(
      input axis_enable, ch_enable, ref_dq, prm, cfg, commit_pending, host_reset, sensorless,
      output apply, coef_active, coef_valid, sched_status, evt_overrun, evt_skipped
  );

  modport dp(
      input axis_enable, prm, prm_shadow, cfg, coef_active,
      output dp_status, dp_coef
  );

  modport hyst(
      input prm,
      output hyst_status
  );

  modport pwm(
      input restart, axis_enable, prm, prm_shadow, apply, cfg, evt_lock_lost,
      output pwm_status
  );

  modport prot(
      input axis_enable, safe_state, cfg, rearm,
      output prot_status, evt_trip
  );

  modport pm(
      input park_request, axis_enable, lend, ch_enable, res_on, sensorless,
      output pm_count, glb_status, evt_parked
  );

  modport cap(
      input cap_ctrl, cap_trigger_sw, capture_select,
      output cap_status, evt_cap_triggered
  );

  modport rdc(
      input res_on, res_period_shadow, res_period, res_set_shadow, res_set, res_ampl,
      input res_commit_pending, res_cfg, obs_cfg, sensorless, axis_enable,
      output res_apply, res_status, res_state, evt_res_fault, evt_res_valid, obs_status
  );

endinterface
