package sid_pkg;

  // block dimensions
  localparam int NUM_AXES = 4;
  localparam int CH_PER_AXIS = 4;
  localparam int NUM_CH = NUM_AXES * CH_PER_AXIS;
  localparam int NUM_LEGS = 3;
  localparam int GATES_PER_AXIS = 2 * NUM_LEGS;
  localparam int NUM_GATES = NUM_AXES * GATES_PER_AXIS;
  localparam int NUM_IRQ = NUM_AXES + 1;
  localparam int AXIS_W = $clog2(NUM_AXES);
  localparam int VDC_CH = 3;

  // number formats
  localparam int Q15_W = 16;
  localparam int WIDE_W = 32;
  localparam int OPERAND_W = 18;
  localparam int SAMPLE_W = 25;
  localparam int COMP_W = 16;
  localparam int ANGLE_W = 32;
  localparam int TRIG_W = 32;
  localparam int OMEGA_W = 32;
  localparam int PERIOD_W = 16;
  localparam int DEAD_W = 8;
  localparam int DIV_W = 6;
  localparam int OSR_W = 9;
  localparam int COMP_OSR_W = 6;
  localparam int TIME_W = 18;

  // modulator clock divider and filter limits
  localparam int DIV_MIN = 16;
  localparam int DIV_MAX = 40;
  localparam int OSR_MIN = 16;
  localparam int OSR_MAX = 256;
  localparam int COMP_OSR_MIN = 8;
  localparam int COMP_OSR_MAX = 32;

  typedef logic [31:0] sid_word_t;
  typedef logic signed [Q15_W-1:0] sid_q15_t;
  typedef logic signed [WIDE_W-1:0] sid_wide_t;
  typedef logic signed [SAMPLE_W-1:0] sid_sample_t;
  typedef logic signed [COMP_W-1:0] sid_comp_t;
  typedef logic [ANGLE_W-1:0] sid_angle_t;
  typedef logic signed [TRIG_W-1:0] sid_trig_t;
  typedef logic signed [OMEGA_W-1:0] sid_omega_t;
  typedef logic [PERIOD_W-1:0] sid_period_t;
  typedef logic [TIME_W-1:0] sid_time_t;

  // hysteresis references, comparator counts
  localparam int HYST_REF_W = 18;
  typedef logic signed [HYST_REF_W-1:0] sid_hyst_ref_t;

  typedef enum logic [1:0] {
    LEVEL_ZERO = 2'b00,
    LEVEL_POS = 2'b01,
    LEVEL_NEG = 2'b11
  } sid_hyst_level_e;

  // mantissa and exponent coefficient, value = mant * 2^(exp - 17)
  typedef struct packed {
    logic [1:0] reserved_hi;
    logic signed [5:0] exp;
    logic [5:0] reserved_lo;
    logic signed [OPERAND_W-1:0] mant;
  } sid_coef_t;

  typedef enum logic [1:0] {
    LAW_PI = 2'd0,
    LAW_DEADBEAT = 2'd1,
    LAW_HYST_VAR = 2'd2,
    LAW_HYST_LIM = 2'd3
  } sid_law_e;

  typedef enum logic [1:0] {
    SMP_ZERO = 2'd0,
    SMP_PERIOD = 2'd1,
    SMP_BOTH = 2'd2,
    SMP_QUAD = 2'd3
  } sid_sample_mode_e;

  typedef enum logic [1:0] {
    LOAD_ZERO = 2'd0,
    LOAD_PERIOD = 2'd1,
    LOAD_BOTH = 2'd2,
    LOAD_IMMEDIATE = 2'd3
  } sid_load_mode_e;

  typedef enum logic {
    SAFE_ALL_OFF = 1'b0,
    SAFE_LOW_SHORT = 1'b1
  } sid_safe_e;

  typedef enum logic {
    ANGLE_ENCODER = 1'b0,
    ANGLE_HALL = 1'b1
  } sid_angle_src_e;

  typedef enum logic {
    JOB_CONTROL = 1'b0,
    JOB_PREPARE = 1'b1
  } sid_job_kind_e;

  typedef enum logic {
    PAIR_PARK = 1'b0,
    PAIR_OUT = 1'b1
  } sid_pair_e;

  // register map, byte addresses

  localparam int PADDR_W = 14;

  localparam logic [31:0] SID_ID_VALUE = 32'h51D0_0100;

  // global block
  localparam logic [PADDR_W-1:0] REG_ID = 14'h0000;
  localparam logic [PADDR_W-1:0] REG_GLB_CTRL = 14'h0004;
  localparam logic [PADDR_W-1:0] REG_GLB_CMD = 14'h0008;
  localparam logic [PADDR_W-1:0] REG_SDM_DIV = 14'h000C;
  localparam logic [PADDR_W-1:0] REG_GLB_STATUS = 14'h0010;
  localparam logic [PADDR_W-1:0] REG_GLB_IRQ_STATUS = 14'h0014;
  localparam logic [PADDR_W-1:0] REG_GLB_IRQ_ENABLE = 14'h0018;
  localparam logic [PADDR_W-1:0] REG_CAP_CTRL = 14'h0020;
  localparam logic [PADDR_W-1:0] REG_CAP_STATUS = 14'h0024;
  localparam logic [PADDR_W-1:0] REG_PM_COUNT_BASE = 14'h0040;
  localparam int PM_COUNT_WORDS = 13;
  localparam int PM_COUNT_TOTAL = 0;
  localparam int PM_COUNT_DP = 1;
  localparam int PM_COUNT_CORDIC = 2;
  localparam int PM_COUNT_FILTER0 = 3;
  localparam int PM_COUNT_CAP = 7;
  localparam int PM_COUNT_MOD0 = 8;
  localparam int PM_COUNT_RES = 12;

  // resolver set, state and per-resolver blocks
  localparam logic [PADDR_W-1:0] REG_RES_PERIOD = 14'h0080;
  localparam logic [PADDR_W-1:0] REG_RES_AMPL = 14'h0084;
  localparam logic [PADDR_W-1:0] REG_RES_CMD = 14'h0088;
  localparam logic [PADDR_W-1:0] REG_RES_PERIOD_ACTIVE = 14'h008C;
  localparam logic [PADDR_W-1:0] REG_RES_STATE = 14'h0090;
  localparam logic [PADDR_W-1:0] REG_RES_SET_BASE = 14'h00A0;
  localparam logic [PADDR_W-1:0] REG_RES_SET_ACTIVE_BASE = 14'h00C0;
  localparam logic [PADDR_W-1:0] REG_RES_BASE = 14'h0800;
  localparam int RES_STRIDE = 'h40;

  // axis blocks
  localparam logic [PADDR_W-1:0] AXIS_BASE = 14'h1000;
  localparam int AXIS_STRIDE = 'h400;
  localparam logic [9:0] AX_CTRL = 10'h000;
  localparam logic [9:0] AX_CMD = 10'h004;
  localparam logic [9:0] AX_REF = 10'h008;
  localparam logic [9:0] AX_IRQ_STATUS = 10'h00C;
  localparam logic [9:0] AX_IRQ_ENABLE = 10'h010;
  localparam logic [9:0] AX_CFG_BASE = 10'h100;
  localparam logic [9:0] AX_PRM_SHADOW_BASE = 10'h200;
  localparam logic [9:0] AX_PRM_ACTIVE_BASE = 10'h280;
  localparam logic [9:0] AX_STATUS_BASE = 10'h300;

  // capture window
  localparam logic [PADDR_W-1:0] CAP_WINDOW_BASE = 14'h2000;
  localparam int CAP_DEPTH = 256;
  localparam int CAP_RECORD_W = 128;
  localparam int CAP_SLOT_W = $clog2(CAP_DEPTH);
  localparam int CAP_WORD_W = $clog2(CAP_RECORD_W / 32);

  // CAP_CTRL fields
  localparam int CAP_CTRL_ARM = 0;
  localparam int CAP_CTRL_FAULT_TRIGGER = 1;
  localparam int CAP_CTRL_POST_LSB = 8;
  localparam int CAP_POST_W = 8;
  localparam sid_word_t CAP_CTRL_MASK = 32'h0000_FF02;

  // CAP_STATUS fields
  localparam int CAP_ST_STATE_LSB = 0;
  localparam int CAP_ST_WRAPPED = 2;
  localparam int CAP_ST_FAULT = 3;
  localparam int CAP_ST_WPTR_LSB = 8;
  localparam int CAP_ST_TRIG_PTR_LSB = 16;
  localparam int CAP_ST_POST_LEFT_LSB = 24;

  typedef enum logic [1:0] {
    CAP_IDLE = 2'd0,
    CAP_RUN = 2'd1,
    CAP_POST = 2'd2,
    CAP_FROZEN = 2'd3
  } sid_cap_state_e;

  // AX_CMD read-only bits
  localparam int AX_CMD_COEF_VALID = 2;

  localparam int CFG_WORDS = 64;
  localparam int PRM_WORDS = 32;
  localparam int STATUS_WORDS = 64;

  // derived coefficients and preparation
  localparam int COEF_WORDS = 18;
  localparam int COEF_OBS_SALIENCY = 16;
  localparam int COEF_OBS_WTS = 17;
  localparam logic [9:0] AX_COEF_BASE = 10'h080;
  localparam int PREP_CHUNK_W = 4;
  localparam int PREP_CHUNKS = 8;

  // resolvers: pair p of a lending axis n (channels 2p and 2p + 1) is resolver 2n + p
  localparam int PAIRS_PER_AXIS = 2;
  localparam int NUM_RES = NUM_AXES * PAIRS_PER_AXIS;
  localparam int RES_W = $clog2(NUM_RES);
  localparam int MAX_LENDERS = 2;
  localparam int RES_PERIOD_W = 17;
  localparam int RES_PERIOD_MIN = 20000;
  localparam int RES_PERIOD_MAX = 80000;
  localparam int RES_PERIOD_RESET = 40000;
  localparam int RES_DELAY_W = 16;
  localparam int RES_AMPL_W = 16;
  localparam int RES_AGE_W = 16;
  localparam int RES_CFG_WORDS = 8;
  localparam int RES_STATUS_WORDS = 7;
  localparam int RES_STATUS_FIRST = 8;
  localparam int RES_FAULT_WORD = 15;

  // RES_SET fields
  localparam int RES_SET_OSR_LSB = 0;
  localparam int RES_SET_DELAY_LSB = 16;
  localparam sid_word_t RES_SET_MASK = 32'hFFFF_01FF;
  localparam sid_word_t RES_SET_RESET = 32'h0000_00FA;

  // RES_CMD fields
  localparam int RES_CMD_COMMIT = 0;

  // RES_STATE fields
  localparam int RES_STATE_ON_LSB = 0;
  localparam int RES_STATE_VALID_LSB = 8;
  localparam int RES_STATE_RUNNING = 16;

  // per-resolver configuration words
  localparam int RES_CFG_KP = 0;
  localparam int RES_CFG_KI = 1;
  localparam int RES_CFG_MAG = 2;
  localparam int RES_CFG_DC = 3;
  localparam int RES_CFG_TRACK = 4;
  localparam int RES_CFG_ACQ = 5;
  localparam int RES_CFG_SPEED = 6;
  localparam int RES_DC_RAIL_CHECK = 16;

  // per-resolver status words, index into the status part (block word - RES_STATUS_FIRST)
  localparam int RES_ST_ANGLE = 0;
  localparam int RES_ST_SPEED = 1;
  localparam int RES_ST_PSI = 2;
  localparam int RES_ST_MAG = 3;
  localparam int RES_ST_ERROR = 4;
  localparam int RES_ST_FLAGS = 5;
  localparam int RES_ST_DC = 6;

  // RES_FLAGS fields
  localparam int RES_FLAG_ON = 0;
  localparam int RES_FLAG_VALID = 1;
  localparam int RES_FLAG_SETTLED = 2;
  localparam int RES_FLAG_ACQUIRING = 3;
  localparam int RES_FLAG_FAULT = 4;
  localparam int RES_FLAG_NOW_LSB = 8;
  localparam int RES_FLAG_UPDATES_LSB = 16;

  // resolver fault bits, in RES_FAULT and RES_FLAGS
  localparam int RES_FAULT_MAG_LOW = 0;
  localparam int RES_FAULT_MAG_HIGH = 1;
  localparam int RES_FAULT_RAIL = 2;
  localparam int RES_FAULT_DC = 3;
  localparam int RES_FAULT_TRACK = 4;
  localparam int RES_FAULT_SPEED = 5;
  localparam int RES_FAULT_ACQ = 6;
  localparam int RES_FAULT_CHANNEL = 7;
  localparam int RES_FAULT_W = 8;

  // sensorless observer: observer slot s of the resolver unit serves axis s; the
  // resolver unit's sources are the resolvers 0..7 and the observer slots 8..11
  localparam int NUM_OBS = NUM_AXES;
  localparam int NUM_SRC = NUM_RES + NUM_OBS;
  localparam int RDC_SRC_W = $clog2(NUM_SRC);
  localparam int RDC_QUEUE_DEPTH = 8;
  localparam int OBS_AGE_W = 16;
  localparam logic [PADDR_W-1:0] REG_OBS_BASE = 14'h0A00;

  typedef enum logic [1:0] {
    SL_OFF = 2'd0,
    SL_FORCED = 2'd1,
    SL_OBSERVER = 2'd2,
    SL_LOST = 2'd3
  } sid_sl_mode_e;

  // reason of an entry into LOST, SL_STATE.LOST_CAUSE
  localparam logic [1:0] SL_LOST_TIMEOUT = 2'd1;
  localparam logic [1:0] SL_LOST_LOSS = 2'd2;

  // per-axis sensorless block, words 0..7 configuration, 8..15 status
  localparam logic [9:0] AX_SL_BASE = 10'h040;
  localparam int SL_CFG_WORDS = 8;
  localparam int SL_STATUS_WORDS = 8;
  localparam int SL_CFG_ALIGN = 0;
  localparam int SL_CFG_TARGET = 1;
  localparam int SL_CFG_ACCEL = 2;
  localparam int SL_CFG_HANDOVER = 3;
  localparam int SL_CFG_LOW = 4;
  localparam int SL_CFG_STEP = 5;
  localparam int SL_CFG_TIMEOUT = 6;
  localparam int SL_ALIGN_SAMPLES_LSB = 16;
  localparam int SL_ST_STATE = 0;
  localparam int SL_ST_FORCED_ANGLE = 1;
  localparam int SL_ST_FORCED_SPEED = 2;
  localparam int SL_ST_OBS_ANGLE = 3;
  localparam int SL_ST_OBS_SPEED = 4;
  localparam int SL_ST_OFFSET = 5;
  localparam int SL_ST_ANGLE = 6;
  localparam int SL_ST_SPEED = 7;

  // SL_STATE fields
  localparam int SL_STATE_MODE_LSB = 0;
  localparam int SL_STATE_ALIGNING = 2;
  localparam int SL_STATE_SLOT_VALID = 3;
  localparam int SL_STATE_LOST_CAUSE_LSB = 4;
  localparam int SL_STATE_TIMEOUT_COUNT_LSB = 16;

  // sample-event tag of sine and cosine requests
  localparam int EVENT_TAG_W = 2;

  // GLB_CTRL fields
  localparam int GLB_CTRL_PARK = 0;

  // GLB_CMD fields, write-only pulses
  localparam int GLB_CMD_RESTART = 0;
  localparam int GLB_CMD_CAP_TRIGGER = 1;

  // GLB_IRQ bits
  localparam int GLB_IRQ_CAP_TRIGGERED = 0;
  localparam int GLB_IRQ_PARKED = 1;
  localparam int GLB_IRQ_RES_FAULT = 2;
  localparam int GLB_IRQ_RES_VALID = 3;
  localparam int GLB_IRQ_W = 4;

  // AX_CTRL fields
  localparam int AX_CTRL_ENABLE = 0;
  localparam int AX_CTRL_CH_EN_LSB = 4;
  localparam int AX_CTRL_SAFE = 8;
  localparam int AX_CTRL_ANGLE_SRC = 9;
  localparam int AX_CTRL_CAPTURE = 10;
  localparam int AX_CTRL_LEND = 11;
  localparam int AX_CTRL_RES_SOURCE = 12;
  localparam int AX_CTRL_LENDER_LSB = 13;
  localparam int AX_CTRL_PAIR = 15;
  localparam int AX_CTRL_SENSORLESS = 16;

  // AX_CMD fields
  localparam int AX_CMD_COMMIT = 0;
  localparam int AX_CMD_REARM = 1;

  // AX_IRQ bits
  localparam int AX_IRQ_TRIP = 0;
  localparam int AX_IRQ_OVERRUN = 1;
  localparam int AX_IRQ_LOCK_LOST = 2;
  localparam int AX_IRQ_INDEX = 3;
  localparam int AX_IRQ_APPLIED = 4;
  localparam int AX_IRQ_SKIPPED = 5;
  localparam int AX_IRQ_SL_MODE = 6;
  localparam int AX_IRQ_SL_LOST = 7;
  localparam int AX_IRQ_W = 8;

  // direct configuration words, index into the axis CFG block; each unit
  // owns a range and defines the fields of its own words
  localparam int CFG_SDM_FIRST = 0;
  localparam int CFG_SDM_LAST = 15;
  localparam int CFG_PWM_FIRST = 16;
  localparam int CFG_PWM_LAST = 23;
  localparam int CFG_ENC_FIRST = 24;
  localparam int CFG_ENC_LAST = 31;
  localparam int CFG_PROT_FIRST = 32;
  localparam int CFG_PROT_LAST = 39;
  localparam int CFG_SCHED_FIRST = 40;
  localparam int CFG_SCHED_LAST = 47;
  localparam int CFG_DP_FIRST = 48;
  localparam int CFG_DP_LAST = 55;

  // shadowed parameter words, index into the axis PRM blocks
  localparam int PRM_MODE = 0;
  localparam int PRM_PERIOD = 1;
  localparam int PRM_TIMER = 2;
  localparam int PRM_VLIMIT = 3;
  localparam int PRM_GAIN0 = 4;
  localparam int PRM_OFFSET0 = 8;
  localparam int PRM_KP_D = 12;
  localparam int PRM_KI_D = 13;
  localparam int PRM_KP_Q = 14;
  localparam int PRM_KI_Q = 15;
  localparam int PRM_KB = 16;
  localparam int PRM_R = 17;
  localparam int PRM_LD = 18;
  localparam int PRM_LQ = 19;
  localparam int PRM_PSI = 20;
  localparam int PRM_TS = 21;
  localparam int PRM_WSCALE = 22;
  localparam int PRM_VDC_MIN = 23;
  localparam int PRM_HYST_SCALE = 24;
  localparam int PRM_HYST_BAND = 25;
  localparam int PRM_HYST_DWELL = 26;
  localparam int PRM_HYST_RATE = 27;
  localparam int PRM_OBS_G1 = 28;
  localparam int PRM_OBS_G2 = 29;

  // status words, index into the axis STATUS block; each unit owns a range
  localparam int ST_SDM_FIRST = 0;
  localparam int ST_SDM_WORDS = 16;
  localparam int ST_ENC_FIRST = 16;
  localparam int ST_ENC_WORDS = 8;
  localparam int ST_PROT_FIRST = 24;
  localparam int ST_PROT_WORDS = 8;
  localparam int ST_SCHED_FIRST = 32;
  localparam int ST_SCHED_WORDS = 8;
  localparam int ST_PWM_FIRST = 40;
  localparam int ST_PWM_WORDS = 8;
  localparam int ST_DP_FIRST = 48;
  localparam int ST_DP_WORDS = 8;
  localparam int ST_HYST_FIRST = 56;
  localparam int ST_HYST_WORDS = 8;

  // trip causes, bit index in CFG_PROT_ENABLE, CFG_PROT_SCOPE and ST_TRIP
  localparam int CAUSE_CMP_HIGH0 = 0;
  localparam int CAUSE_CMP_LOW0 = 4;
  localparam int CAUSE_DRV_FAULT0 = 8;
  localparam int CAUSE_ENCODER = 11;
  localparam int CAUSE_STUCK = 12;
  localparam int CAUSE_CLK_MISSING = 13;
  localparam int CAUSE_LOCK = 14;
  localparam int CAUSE_OVERRUN = 15;
  localparam int CAUSE_MISSED = 16;
  localparam int CAUSE_GATE_CONFLICT = 17;
  localparam int CAUSE_RESET = 18;
  localparam int NUM_CAUSES = 19;

  // word layouts

  typedef struct packed {
    logic [31:8] reserved;
    logic ff_enable;
    sid_load_mode_e load_mode;
    logic async_enable;
    sid_sample_mode_e sample_mode;
    sid_law_e law;
  } sid_prm_mode_t;

  // per-unit views of the host's registers
  typedef sid_word_t [CFG_WORDS-1:0] sid_cfg_words_t;
  typedef sid_word_t [PRM_WORDS-1:0] sid_prm_words_t;
  typedef sid_word_t [COEF_WORDS-1:0] sid_coef_words_t;

  // writable bits of each CFG and PRM word; reserved bits hold zero
  function automatic sid_word_t cfg_mask(input int word);
    unique case (word)
      0: return 32'h3F03_01FF;
      1: return 32'h3F3F_3F3F;
      2, 4, 5, 6, 7: return 32'hFFFF_FFFF;
      3: return 32'h0000_7FFF;
      16: return 32'h0001_FFFF;
      17, 18, 19: return 32'h0000_FFFF;
      20: return 32'h0000_00FF;
      24: return 32'h00FF_FFFF;
      25, 27: return 32'h0000_00FF;
      26: return 32'hFFFF_FFFF;
      28: return 32'h0FFF_FFFF;
      29: return 32'hFFFF_FF07;
      30: return 32'h0000_FFFF;
      32, 33: return 32'h0007_FFFF;
      40: return 32'h0001_F0FF;
      default: return 32'h0000_0000;
    endcase
  endfunction

  function automatic sid_word_t prm_mask(input int word);
    unique case (word)
      PRM_MODE: return 32'h0000_00FF;
      PRM_PERIOD, PRM_TIMER, PRM_VDC_MIN: return 32'h0000_FFFF;
      PRM_VLIMIT: return 32'hFFFF_FFFF;
      PRM_OFFSET0, PRM_OFFSET0 + 1, PRM_OFFSET0 + 2, PRM_OFFSET0 + 3: return 32'h01FF_FFFF;
      PRM_GAIN0, PRM_GAIN0 + 1, PRM_GAIN0 + 2, PRM_GAIN0 + 3: return 32'h3F03_FFFF;
      PRM_KP_D, PRM_KI_D, PRM_KP_Q, PRM_KI_Q, PRM_KB: return 32'h3F03_FFFF;
      PRM_R, PRM_LD, PRM_LQ, PRM_PSI, PRM_TS, PRM_WSCALE: return 32'h3F03_FFFF;
      PRM_HYST_SCALE, PRM_OBS_G1, PRM_OBS_G2: return 32'h3F03_FFFF;
      PRM_HYST_BAND: return 32'hFFFF_FFFF;
      PRM_HYST_DWELL: return 32'h0000_FFFF;
      PRM_HYST_RATE: return 32'h00FF_FFFF;
      default: return 32'h0000_0000;
    endcase
  endfunction

  function automatic sid_word_t res_cfg_mask(input int word);
    unique case (word)
      RES_CFG_KP, RES_CFG_KI: return 32'h001F_FFFF;
      RES_CFG_MAG: return 32'hFFFF_FFFF;
      RES_CFG_DC: return 32'h0001_FFFF;
      RES_CFG_TRACK: return 32'h00FF_FFFF;
      RES_CFG_ACQ: return 32'h0000_FFFF;
      RES_CFG_SPEED: return 32'hFFFF_FFFF;
      default: return 32'h0000_0000;
    endcase
  endfunction

  function automatic sid_word_t sl_cfg_mask(input int word);
    unique case (word)
      SL_CFG_ALIGN, SL_CFG_TARGET, SL_CFG_ACCEL: return 32'hFFFF_FFFF;
      SL_CFG_HANDOVER, SL_CFG_LOW, SL_CFG_STEP: return 32'hFFFF_FFFF;
      SL_CFG_TIMEOUT: return 32'h0000_FFFF;
      default: return 32'h0000_0000;
    endcase
  endfunction

  // a register write under its byte strobes and field mask
  function automatic sid_word_t write_merge(input sid_word_t old_value, input sid_word_t new_value,
                                            input logic [3:0] strobe, input sid_word_t mask);
    sid_word_t result;
    result = old_value;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (strobe[byte_index]) begin
        result[8*byte_index+:8] = new_value[8*byte_index+:8];
      end
    end
    return result & mask;
  endfunction

  function automatic sid_coef_t coef(input sid_word_t word);
    return sid_coef_t'(word);
  endfunction

endpackage
