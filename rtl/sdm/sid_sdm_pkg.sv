package sid_sdm_pkg;

  import sid_pkg::*;

  // word indices in the axis CFG block
  localparam int CFG_SDM_FILTER = CFG_SDM_FIRST + 0;
  localparam int CFG_SDM_DELAY = CFG_SDM_FIRST + 1;
  localparam int CFG_SDM_LIMIT = CFG_SDM_FIRST + 2;
  localparam int CFG_SDM_BAND = CFG_SDM_FIRST + 3;
  localparam int CFG_SDM_THRESHOLD0 = CFG_SDM_FIRST + 4;

  // word indices in the axis STATUS block
  localparam int ST_SDM_STATE = ST_SDM_FIRST + 0;
  localparam int ST_SDM_SETTING = ST_SDM_FIRST + 1;
  localparam int ST_SDM_LOSSES = ST_SDM_FIRST + 2;
  localparam int ST_SDM_PAIR = ST_SDM_FIRST + 3;
  localparam int ST_SDM_DATA0 = ST_SDM_FIRST + 4;
  localparam int ST_SDM_COMP0 = ST_SDM_FIRST + 8;

  // field widths
  localparam int DELAY_W = DIV_W;
  localparam int ORDER_W = 2;
  localparam int CLK_LIMIT_W = 8;
  localparam int LOCK_LIMIT_W = 8;
  localparam int STUCK_LIMIT_W = 16;
  localparam int BAND_W = 15;
  localparam int LOSS_RUN_W = 8;
  localparam int LOSSES_W = 16;

  // derived widths
  localparam int DEC_COUNT_W = OSR_W;
  localparam int COMP_COUNT_W = COMP_OSR_W;
  localparam int FILL_W = OSR_W + 2;
  localparam int COMP_FILL_W = COMP_OSR_W + 2;
  localparam int OSR_SQ_W = 2 * OSR_W - 1;
  localparam int COMP_SQ_W = 2 * COMP_OSR_W - 1;

  // typed limits
  localparam logic [DIV_W-1:0] DIV_LOW = DIV_W'(DIV_MIN);
  localparam logic [DIV_W-1:0] DIV_HIGH = DIV_W'(DIV_MAX);
  localparam logic [OSR_W-1:0] OSR_LOW = OSR_W'(OSR_MIN);
  localparam logic [OSR_W-1:0] OSR_HIGH = OSR_W'(OSR_MAX);
  localparam logic [COMP_OSR_W-1:0] COMP_OSR_LOW = COMP_OSR_W'(COMP_OSR_MIN);
  localparam logic [COMP_OSR_W-1:0] COMP_OSR_HIGH = COMP_OSR_W'(COMP_OSR_MAX);
  localparam logic [ORDER_W-1:0] ORDER_ONE = 2'd1;
  localparam logic [ORDER_W-1:0] ORDER_TWO = 2'd2;
  localparam logic [ORDER_W-1:0] ORDER_THREE = 2'd3;

  typedef struct packed {
    logic [1:0] reserved_hi;
    logic [COMP_OSR_W-1:0] cmp_osr;
    logic [5:0] reserved_mid;
    logic [ORDER_W-1:0] cmp_order;
    logic [6:0] reserved_lo;
    logic [OSR_W-1:0] osr;
  } sid_sdm_filter_cfg_t;

  typedef struct packed {
    logic [1:0] reserved3;
    logic [DELAY_W-1:0] delay3;
    logic [1:0] reserved2;
    logic [DELAY_W-1:0] delay2;
    logic [1:0] reserved1;
    logic [DELAY_W-1:0] delay1;
    logic [1:0] reserved0;
    logic [DELAY_W-1:0] delay0;
  } sid_sdm_delay_cfg_t;

  typedef struct packed {
    logic [STUCK_LIMIT_W-1:0] stuck_limit;
    logic [LOCK_LIMIT_W-1:0]  lock_limit;
    logic [CLK_LIMIT_W-1:0]   clk_limit;
  } sid_sdm_limit_cfg_t;

  typedef struct packed {
    logic [16:0] reserved;
    logic [BAND_W-1:0] deadband;
  } sid_sdm_band_cfg_t;

  typedef struct packed {
    logic signed [COMP_W-1:0] low;
    logic signed [COMP_W-1:0] high;
  } sid_sdm_threshold_cfg_t;

  typedef struct packed {
    logic [LOSS_RUN_W-1:0] loss_run;
    logic [3:0] reserved;
    logic clk_missing;
    logic lock_fault;
    logic locked;
    logic running;
    logic [CH_PER_AXIS-1:0] ready;
    logic [CH_PER_AXIS-1:0] stuck;
    logic [CH_PER_AXIS-1:0] active;
    logic [CH_PER_AXIS-1:0] settled;
  } sid_sdm_state_t;

  typedef struct packed {
    logic [LOSS_RUN_W-1:0] loss_run;
    logic [4:0] reserved_hi;
    logic lock_fault;
    logic locked;
    logic [7:0] reserved_lo;
    logic [OSR_W-1:0] osr;
  } sid_sdm_pair_t;

  typedef struct packed {
    logic [1:0] reserved3;
    logic [DIV_W-1:0] divider;
    logic [1:0] reserved2;
    logic [COMP_OSR_W-1:0] cmp_osr;
    logic [1:0] reserved1;
    logic [ORDER_W-1:0] cmp_order;
    logic [2:0] reserved0;
    logic [OSR_W-1:0] osr;
  } sid_sdm_setting_t;

endpackage
