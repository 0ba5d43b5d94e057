module tb_regs_header;
  import sid_pkg::*;

  import "DPI-C" function int sid_header_value(
    input string name,
    input int index,
    input int word
  );

  int errors;
  int checks;
  int status_words[] = '{RES_ST_ANGLE, RES_ST_SPEED, RES_ST_PSI, RES_ST_MAG, RES_ST_ERROR,
                         RES_ST_FLAGS, RES_ST_DC};
  int sl_named_words[] = '{SL_CFG_ALIGN, SL_CFG_TARGET, SL_CFG_ACCEL, SL_CFG_HANDOVER, SL_CFG_LOW,
                           SL_CFG_STEP, SL_CFG_TIMEOUT, SL_CFG_WORDS + SL_ST_STATE,
                           SL_CFG_WORDS + SL_ST_FORCED_ANGLE, SL_CFG_WORDS + SL_ST_FORCED_SPEED,
                           SL_CFG_WORDS + SL_ST_OBS_ANGLE, SL_CFG_WORDS + SL_ST_OBS_SPEED,
                           SL_CFG_WORDS + SL_ST_OFFSET, SL_CFG_WORDS + SL_ST_ANGLE,
                           SL_CFG_WORDS + SL_ST_SPEED};
  int obs_named_words[] = '{RES_CFG_KP, RES_CFG_KI, RES_CFG_MAG, RES_CFG_TRACK, RES_CFG_ACQ,
                            RES_CFG_SPEED, RES_STATUS_FIRST + RES_ST_ANGLE,
                            RES_STATUS_FIRST + RES_ST_SPEED, RES_STATUS_FIRST + RES_ST_PSI,
                            RES_STATUS_FIRST + RES_ST_MAG, RES_STATUS_FIRST + RES_ST_ERROR,
                            RES_STATUS_FIRST + RES_ST_FLAGS, RES_STATUS_FIRST + RES_ST_DC};

  task automatic check(input string name, input int index, input int word, input longint expected);
    int header;
    header = sid_header_value(name, index, word);
    checks++;
    if (header != int'(expected)) begin
      errors++;
      $error("%s[%0d][%0d]: header 0x%08h, package 0x%08h", name, index, word, header, expected);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;

    // global block
    check("ID", 0, 0, REG_ID);
    check("GLB_CTRL", 0, 0, REG_GLB_CTRL);
    check("GLB_CMD", 0, 0, REG_GLB_CMD);
    check("SDM_DIV", 0, 0, REG_SDM_DIV);
    check("GLB_STATUS", 0, 0, REG_GLB_STATUS);
    check("GLB_IRQ_STATUS", 0, 0, REG_GLB_IRQ_STATUS);
    check("GLB_IRQ_ENABLE", 0, 0, REG_GLB_IRQ_ENABLE);
    check("CAP_CTRL", 0, 0, REG_CAP_CTRL);
    check("CAP_STATUS", 0, 0, REG_CAP_STATUS);
    check("ID_VALUE", 0, 0, SID_ID_VALUE);
    for (int count = 0; count < PM_COUNT_WORDS; count++) begin
      check("PM_COUNT", count, 0, REG_PM_COUNT_BASE + 4 * count);
    end
    check("GLB_IRQ", 0, 0, 1 << GLB_IRQ_CAP_TRIGGERED);
    check("GLB_IRQ", 1, 0, 1 << GLB_IRQ_PARKED);
    check("GLB_IRQ_RES", 0, 0, 1 << GLB_IRQ_RES_FAULT);
    check("GLB_IRQ_RES", 1, 0, 1 << GLB_IRQ_RES_VALID);
    check("PM_COUNT_WORDS", 0, 0, PM_COUNT_WORDS);
    check("PM_COUNT_INDEX", 0, 0, PM_COUNT_TOTAL);
    check("PM_COUNT_INDEX", 1, 0, PM_COUNT_DP);
    check("PM_COUNT_INDEX", 2, 0, PM_COUNT_CORDIC);
    check("PM_COUNT_INDEX", 3, 0, PM_COUNT_FILTER0);
    check("PM_COUNT_INDEX", 4, 0, PM_COUNT_CAP);
    check("PM_COUNT_INDEX", 5, 0, PM_COUNT_MOD0);
    check("PM_COUNT_INDEX", 6, 0, PM_COUNT_RES);

    // resolver set and state
    check("RES_PERIOD", 0, 0, REG_RES_PERIOD);
    check("RES_AMPL", 0, 0, REG_RES_AMPL);
    check("RES_CMD", 0, 0, REG_RES_CMD);
    check("RES_PERIOD_ACTIVE", 0, 0, REG_RES_PERIOD_ACTIVE);
    check("RES_STATE", 0, 0, REG_RES_STATE);
    for (int index = 0; index < NUM_RES; index++) begin
      check("RES_SET", index, 0, REG_RES_SET_BASE + 4 * index);
      check("RES_SET_ACTIVE", index, 0, REG_RES_SET_ACTIVE_BASE + 4 * index);
    end
    check("RES_PERIOD_MASK", 0, 0, (1 << RES_PERIOD_W) - 1);
    check("RES_PERIOD_RESET", 0, 0, RES_PERIOD_RESET);
    check("RES_PERIOD_MIN", 0, 0, RES_PERIOD_MIN);
    check("RES_PERIOD_MAX", 0, 0, RES_PERIOD_MAX);
    check("RES_AMPL_MASK", 0, 0, (1 << RES_AMPL_W) - 1);
    check("RES_AMPL_MAX", 0, 0, 'h6666);
    check("RES_CMD_COMMIT", 0, 0, 1 << RES_CMD_COMMIT);
    check("RES_SET_OSR_SHIFT", 0, 0, RES_SET_OSR_LSB);
    check("RES_SET_OSR_MASK", 0, 0, ((1 << OSR_W) - 1) << RES_SET_OSR_LSB);
    check("RES_SET_DELAY_SHIFT", 0, 0, RES_SET_DELAY_LSB);
    check("RES_SET_DELAY_MASK", 0, 0, ((1 << RES_DELAY_W) - 1) << RES_SET_DELAY_LSB);
    check("RES_SET_DELAY_MASK", 0, 0, RES_SET_MASK & ~(((1 << OSR_W) - 1) << RES_SET_OSR_LSB));
    check("RES_SET_RESET", 0, 0, RES_SET_RESET);
    check("RES_SET_VALUE", 250, 0, RES_SET_RESET);
    check("RES_SET_VALUE", 'h3FF, 'h1FFFF, RES_SET_MASK);
    check("RES_SET_VALUE", 125, 1234, (1234 << RES_SET_DELAY_LSB) | (125 << RES_SET_OSR_LSB));
    check("RES_OSR_MIN", 0, 0, OSR_MIN);
    check("RES_OSR_MAX", 0, 0, OSR_MAX);
    for (int index = 0; index < NUM_RES; index++) begin
      check("RES_STATE_ON", index, 0, 1 << (RES_STATE_ON_LSB + index));
      check("RES_STATE_VALID", index, 0, 1 << (RES_STATE_VALID_LSB + index));
    end
    check("RES_STATE_RUNNING", 0, 0, 1 << RES_STATE_RUNNING);

    // resolver blocks
    check("NUM_RES", 0, 0, NUM_RES);
    check("RES_BASE", 0, 0, REG_RES_BASE);
    check("RES_STRIDE", 0, 0, RES_STRIDE);
    for (int index = 0; index < NUM_RES; index++) begin
      int base;
      base = REG_RES_BASE + RES_STRIDE * index;
      check("RES_BLOCK", index, 0, base);
      for (int word = 0; word < RES_CFG_WORDS - 1; word++) begin
        check("RES_WORD", index, word, base + 4 * word);
      end
      for (int word = 0; word < RES_STATUS_WORDS; word++) begin
        check("RES_WORD", index, RES_STATUS_FIRST + word, base + 4 * (RES_STATUS_FIRST + word));
      end
      check("RES_WORD", index, RES_FAULT_WORD, base + 4 * RES_FAULT_WORD);
    end
    check("RES_WORD", 0, RES_CFG_KP, REG_RES_BASE + 4 * RES_CFG_KP);
    check("RES_WORD", 0, RES_CFG_KI, REG_RES_BASE + 4 * RES_CFG_KI);
    check("RES_WORD", 0, RES_CFG_MAG, REG_RES_BASE + 4 * RES_CFG_MAG);
    check("RES_WORD", 0, RES_CFG_DC, REG_RES_BASE + 4 * RES_CFG_DC);
    check("RES_WORD", 0, RES_CFG_TRACK, REG_RES_BASE + 4 * RES_CFG_TRACK);
    check("RES_WORD", 0, RES_CFG_ACQ, REG_RES_BASE + 4 * RES_CFG_ACQ);
    check("RES_WORD", 0, RES_CFG_SPEED, REG_RES_BASE + 4 * RES_CFG_SPEED);
    foreach (status_words[index]) begin
      check("RES_WORD", 0, RES_STATUS_FIRST + status_words[index],
            REG_RES_BASE + 4 * (RES_STATUS_FIRST + status_words[index]));
    end
    for (int word = 0; word < RES_CFG_WORDS - 1; word++) begin
      check("RES_CFG_MASK", word, 0, res_cfg_mask(word));
    end
    check("RES_MAG_VALUE", 'hFFFF, 'hFFFF, res_cfg_mask(RES_CFG_MAG));
    check("RES_MAG_VALUE", 'h0012, 'h3400, 32'h3400_0012);
    check("RES_MAG_MAX_SHIFT", 0, 0, 16);
    check("RES_GAIN_SHIFT_SHIFT", 0, 0, 16);
    check("RES_TRACK_VALID_COUNT_SHIFT", 0, 0, 16);
    check("RES_DC_ST_COS_SHIFT", 0, 0, 16);
    check("RES_DC_RAIL_CHECK", 0, 0, 1 << RES_DC_RAIL_CHECK);
    check("RES_FLAGS", 0, 0, 1 << RES_FLAG_ON);
    check("RES_FLAGS", 1, 0, 1 << RES_FLAG_VALID);
    check("RES_FLAGS", 2, 0, 1 << RES_FLAG_SETTLED);
    check("RES_FLAGS", 3, 0, 1 << RES_FLAG_ACQUIRING);
    check("RES_FLAGS", 4, 0, 1 << RES_FLAG_FAULT);
    check("RES_FLAGS_FAULTS_SHIFT", 0, 0, RES_FLAG_NOW_LSB);
    check("RES_FLAGS_FAULTS_MASK", 0, 0, ((1 << RES_FAULT_W) - 1) << RES_FLAG_NOW_LSB);
    check("RES_FLAGS_UPDATES_SHIFT", 0, 0, RES_FLAG_UPDATES_LSB);
    check("RES_FLAGS_UPDATES_MASK", 0, 0, 32'hFFFF_FFFF << RES_FLAG_UPDATES_LSB);
    check("RES_FAULT_BIT", 0, 0, 1 << RES_FAULT_MAG_LOW);
    check("RES_FAULT_BIT", 1, 0, 1 << RES_FAULT_MAG_HIGH);
    check("RES_FAULT_BIT", 2, 0, 1 << RES_FAULT_RAIL);
    check("RES_FAULT_BIT", 3, 0, 1 << RES_FAULT_DC);
    check("RES_FAULT_BIT", 4, 0, 1 << RES_FAULT_TRACK);
    check("RES_FAULT_BIT", 5, 0, 1 << RES_FAULT_SPEED);
    check("RES_FAULT_BIT", 6, 0, 1 << RES_FAULT_ACQ);
    check("RES_FAULT_BIT", 7, 0, 1 << RES_FAULT_CHANNEL);

    // axis blocks
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      int base;
      base = AXIS_BASE + AXIS_STRIDE * axis;
      check("AX_CTRL", axis, 0, base + AX_CTRL);
      check("AX_CMD", axis, 0, base + AX_CMD);
      check("AX_REF", axis, 0, base + AX_REF);
      check("AX_IRQ_STATUS", axis, 0, base + AX_IRQ_STATUS);
      check("AX_IRQ_ENABLE", axis, 0, base + AX_IRQ_ENABLE);
      for (int word = 0; word < CFG_WORDS; word++) begin
        check("AX_CFG", axis, word, base + AX_CFG_BASE + 4 * word);
      end
      for (int word = 0; word < PRM_WORDS; word++) begin
        check("AX_PRM_SHADOW", axis, word, base + AX_PRM_SHADOW_BASE + 4 * word);
        check("AX_PRM_ACTIVE", axis, word, base + AX_PRM_ACTIVE_BASE + 4 * word);
      end
      for (int word = 0; word < STATUS_WORDS; word++) begin
        check("AX_STATUS", axis, word, base + AX_STATUS_BASE + 4 * word);
      end
      for (int word = 0; word < COEF_WORDS; word++) begin
        check("AX_COEF", axis, word, base + AX_COEF_BASE + 4 * word);
      end
    end
    check("COEF_WORDS", 0, 0, COEF_WORDS);
    check("COEF_OBS", 0, 0, COEF_OBS_SALIENCY);
    check("COEF_OBS", 1, 0, COEF_OBS_WTS);

    // sensorless blocks
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      int base;
      base = AXIS_BASE + AXIS_STRIDE * axis + AX_SL_BASE;
      for (int word = 0; word < SL_CFG_WORDS + SL_STATUS_WORDS; word++) begin
        check("AX_SL", axis, word, base + 4 * word);
      end
      for (int word = 0; word < SL_CFG_WORDS - 1; word++) begin
        check("AX_SL_WORD", axis, word, base + 4 * word);
      end
      for (int word = 0; word < SL_STATUS_WORDS; word++) begin
        check("AX_SL_WORD", axis, SL_CFG_WORDS + word, base + 4 * (SL_CFG_WORDS + word));
      end
    end
    // each header name at the package's index of its word
    foreach (sl_named_words[index]) begin
      check("AX_SL_NAMED", index, 0, AXIS_BASE + AX_SL_BASE + 4 * sl_named_words[index]);
    end
    for (int word = 0; word < SL_CFG_WORDS; word++) begin
      check("SL_CFG_MASK", word, 0, sl_cfg_mask(word));
    end
    check("SL_ALIGN_SAMPLES_SHIFT", 0, 0, SL_ALIGN_SAMPLES_LSB);
    check("SL_ALIGN_VALUE", 'h4000, 12, (12 << SL_ALIGN_SAMPLES_LSB) | 'h4000);
    check("SL_ALIGN_VALUE", 'hFFFF, 'hFFFF, sl_cfg_mask(SL_CFG_ALIGN));
    check("SL_STATE_MODE_MASK", 0, 0, ((1 << $bits(sid_sl_mode_e)) - 1) << SL_STATE_MODE_LSB);
    check("SL_MODE", 0, 0, SL_OFF);
    check("SL_MODE", 1, 0, SL_FORCED);
    check("SL_MODE", 2, 0, SL_OBSERVER);
    check("SL_MODE", 3, 0, SL_LOST);
    check("SL_STATE_ALIGNING", 0, 0, 1 << SL_STATE_ALIGNING);
    check("SL_STATE_SLOT_VALID", 0, 0, 1 << SL_STATE_SLOT_VALID);
    check("SL_STATE_LOST_CAUSE_SHIFT", 0, 0, SL_STATE_LOST_CAUSE_LSB);
    check("SL_STATE_LOST_CAUSE_MASK", 0, 0, 3 << SL_STATE_LOST_CAUSE_LSB);
    check("SL_LOST", 0, 0, SL_LOST_TIMEOUT);
    check("SL_LOST", 1, 0, SL_LOST_LOSS);
    check("SL_STATE_TIMEOUT_COUNT_SHIFT", 0, 0, SL_STATE_TIMEOUT_COUNT_LSB);
    check("SL_STATE_TIMEOUT_COUNT_MASK", 0, 0, 32'hFFFF_FFFF << SL_STATE_TIMEOUT_COUNT_LSB);

    // observer slot blocks
    check("NUM_OBS", 0, 0, NUM_OBS);
    check("OBS_BASE", 0, 0, REG_OBS_BASE);
    check("OBS_STRIDE", 0, 0, RES_STRIDE);
    for (int slot = 0; slot < NUM_OBS; slot++) begin
      int base;
      base = REG_OBS_BASE + RES_STRIDE * slot;
      check("OBS_BLOCK", slot, 0, base);
      for (int word = 0; word < RES_CFG_WORDS - 1; word++) begin
        if (word != RES_CFG_DC) check("OBS_WORD", slot, word, base + 4 * word);
      end
      for (int word = 0; word < RES_STATUS_WORDS; word++) begin
        check("OBS_WORD", slot, RES_STATUS_FIRST + word, base + 4 * (RES_STATUS_FIRST + word));
      end
    end
    foreach (obs_named_words[index]) begin
      check("OBS_NAMED", index, 0, REG_OBS_BASE + 4 * obs_named_words[index]);
    end
    check("OBS_EMF_BETA_SHIFT", 0, 0, 16);
    check("OBS_EMF_MASK", 0, 0, 32'hFFFF_FFFF);

    // capture window and its registers
    check("CAP_WINDOW_BASE", 0, 0, CAP_WINDOW_BASE);
    check("CAP_SLOTS", 0, 0, CAP_DEPTH);
    check("CAP_RECORD_WORDS", 0, 0, CAP_RECORD_W / 32);
    for (int slot = 0; slot < CAP_DEPTH; slot += 17) begin
      for (int word = 0; word < CAP_RECORD_W / 32; word++) begin
        check("CAP_WORD", slot, word, CAP_WINDOW_BASE + (CAP_RECORD_W / 8) * slot + 4 * word);
      end
    end
    check("CAP_WORD", CAP_DEPTH - 1, 3, CAP_WINDOW_BASE + (CAP_RECORD_W / 8) * (CAP_DEPTH - 1) + 12);
    check("CAP_CTRL_ARM", 0, 0, 1 << CAP_CTRL_ARM);
    check("CAP_CTRL_FAULT_TRIGGER", 0, 0, 1 << CAP_CTRL_FAULT_TRIGGER);
    check("CAP_CTRL_POST_SHIFT", 0, 0, CAP_CTRL_POST_LSB);
    check("CAP_CTRL_POST_MASK", 0, 0, ((1 << CAP_POST_W) - 1) << CAP_CTRL_POST_LSB);
    check("CAP_CTRL_FAULT_TRIGGER", 0, 0, CAP_CTRL_MASK & ~(((1 << CAP_POST_W) - 1) << CAP_CTRL_POST_LSB));
    check("CAP_ST_STATE_MASK", 0, 0, 3 << CAP_ST_STATE_LSB);
    check("CAP_STATE", 0, 0, CAP_IDLE);
    check("CAP_STATE", 1, 0, CAP_RUN);
    check("CAP_STATE", 2, 0, CAP_POST);
    check("CAP_STATE", 3, 0, CAP_FROZEN);
    check("CAP_ST_WRAPPED", 0, 0, 1 << CAP_ST_WRAPPED);
    check("CAP_ST_FAULT", 0, 0, 1 << CAP_ST_FAULT);
    check("CAP_ST_WPTR_SHIFT", 0, 0, CAP_ST_WPTR_LSB);
    check("CAP_ST_TRIG_PTR_SHIFT", 0, 0, CAP_ST_TRIG_PTR_LSB);
    check("CAP_ST_POST_LEFT_SHIFT", 0, 0, CAP_ST_POST_LEFT_LSB);
    check("CAP_ST_FIELD_MASK", 0, 0, (1 << CAP_SLOT_W) - 1);

    // fields
    check("AX_CTRL_ENABLE", 0, 0, 1 << AX_CTRL_ENABLE);
    check("AX_CTRL_CH_EN_SHIFT", 0, 0, AX_CTRL_CH_EN_LSB);
    check("AX_CTRL_SAFE", 0, 0, 1 << AX_CTRL_SAFE);
    check("AX_CTRL_ANGLE_SRC", 0, 0, 1 << AX_CTRL_ANGLE_SRC);
    check("AX_CTRL_CAPTURE", 0, 0, 1 << AX_CTRL_CAPTURE);
    check("AX_CTRL_LEND", 0, 0, 1 << AX_CTRL_LEND);
    check("AX_CTRL_RES_SOURCE", 0, 0, 1 << AX_CTRL_RES_SOURCE);
    check("AX_CTRL_LENDER_SHIFT", 0, 0, AX_CTRL_LENDER_LSB);
    check("AX_CTRL_LENDER_MASK", 0, 0, ((1 << AXIS_W) - 1) << AX_CTRL_LENDER_LSB);
    check("AX_CTRL_PAIR", 0, 0, 1 << AX_CTRL_PAIR);
    for (int index = 0; index < NUM_RES; index++) begin
      check("AX_CTRL_RESOLVER", index, 0, ((index / PAIRS_PER_AXIS) << AX_CTRL_LENDER_LSB) |
            ((index % PAIRS_PER_AXIS) << AX_CTRL_PAIR));
    end
    check("AX_CMD_COMMIT", 0, 0, 1 << AX_CMD_COMMIT);
    check("AX_CMD_REARM", 0, 0, 1 << AX_CMD_REARM);
    check("AX_CMD_COEF_VALID", 0, 0, 1 << AX_CMD_COEF_VALID);
    check("AX_IRQ", 0, 0, 1 << AX_IRQ_TRIP);
    check("AX_IRQ", 1, 0, 1 << AX_IRQ_OVERRUN);
    check("AX_IRQ", 2, 0, 1 << AX_IRQ_LOCK_LOST);
    check("AX_IRQ", 3, 0, 1 << AX_IRQ_INDEX);
    check("AX_IRQ", 4, 0, 1 << AX_IRQ_APPLIED);
    check("AX_IRQ", 5, 0, 1 << AX_IRQ_SKIPPED);
    check("AX_IRQ", 6, 0, 1 << AX_IRQ_SL_MODE);
    check("AX_IRQ", 7, 0, 1 << AX_IRQ_SL_LOST);
    check("AX_CTRL_SENSORLESS", 0, 0, 1 << AX_CTRL_SENSORLESS);

    // parameter words
    check("PRM", 0, 0, PRM_MODE);
    check("PRM", 1, 0, PRM_PERIOD);
    check("PRM", 2, 0, PRM_TIMER);
    check("PRM", 3, 0, PRM_VLIMIT);
    check("PRM", 4, 0, PRM_GAIN0);
    check("PRM", 5, 0, PRM_OFFSET0);
    check("PRM", 6, 0, PRM_KP_D);
    check("PRM", 7, 0, PRM_KI_D);
    check("PRM", 8, 0, PRM_KP_Q);
    check("PRM", 9, 0, PRM_KI_Q);
    check("PRM", 10, 0, PRM_KB);
    check("PRM", 11, 0, PRM_R);
    check("PRM", 12, 0, PRM_LD);
    check("PRM", 13, 0, PRM_LQ);
    check("PRM", 14, 0, PRM_PSI);
    check("PRM", 15, 0, PRM_TS);
    check("PRM", 16, 0, PRM_WSCALE);
    check("PRM", 17, 0, PRM_VDC_MIN);
    check("PRM", 18, 0, PRM_HYST_BAND);
    check("PRM", 19, 0, PRM_HYST_DWELL);
    check("PRM", 20, 0, PRM_HYST_RATE);
    check("PRM", 21, 0, PRM_HYST_SCALE);
    check("PRM", 22, 0, PRM_OBS_G1);
    check("PRM", 23, 0, PRM_OBS_G2);

    // word ranges
    check("FIRST", 0, 0, CFG_SDM_FIRST);
    check("FIRST", 1, 0, CFG_PWM_FIRST);
    check("FIRST", 2, 0, CFG_ENC_FIRST);
    check("FIRST", 3, 0, CFG_PROT_FIRST);
    check("FIRST", 4, 0, CFG_SCHED_FIRST);
    check("FIRST", 5, 0, CFG_DP_FIRST);
    check("FIRST", 6, 0, ST_SDM_FIRST);
    check("FIRST", 7, 0, ST_ENC_FIRST);
    check("FIRST", 8, 0, ST_PROT_FIRST);
    check("FIRST", 9, 0, ST_SCHED_FIRST);
    check("FIRST", 10, 0, ST_PWM_FIRST);
    check("FIRST", 11, 0, ST_DP_FIRST);
    check("FIRST", 12, 0, ST_HYST_FIRST);
    check("FIRST", 13, 0, ST_SCHED_FIRST + 6);

    // trip causes
    check("CAUSE", 0, 0, 1 << CAUSE_CMP_HIGH0);
    check("CAUSE", 1, 0, 1 << CAUSE_CMP_LOW0);
    check("CAUSE", 2, 0, 1 << CAUSE_DRV_FAULT0);
    check("CAUSE", 3, 0, 1 << CAUSE_ENCODER);
    check("CAUSE", 4, 0, 1 << CAUSE_STUCK);
    check("CAUSE", 5, 0, 1 << CAUSE_CLK_MISSING);
    check("CAUSE", 6, 0, 1 << CAUSE_LOCK);
    check("CAUSE", 7, 0, 1 << CAUSE_OVERRUN);
    check("CAUSE", 8, 0, 1 << CAUSE_MISSED);
    check("CAUSE", 9, 0, 1 << CAUSE_GATE_CONFLICT);
    check("CAUSE", 10, 0, 1 << CAUSE_RESET);

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED regs_header (%0d checks)", checks);
    end else begin
      $error("TEST FAILED regs_header (%0d of %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
