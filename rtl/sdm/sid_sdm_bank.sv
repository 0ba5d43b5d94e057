module sid_sdm_bank
  import sid_pkg::*;
  import sid_sdm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_AXES-1:0] clk_filter_i,

    output logic [  NUM_CH-1:0] sd_clk_o,
    input  logic [NUM_AXES-1:0] sd_clk_ret_i,
    input  logic [  NUM_CH-1:0] sd_data_i,

    sid_cfg_if.sdm cfg,
    sid_pm_if.bank pm,
    sid_event_if.bank events,
    sid_sample_if.bank sample,
    sid_comp_if.bank comp,
    sid_fault_if.sdm fault,
    sid_res_if.bank res
);

  logic [DIV_W-1:0] div;
  logic [DIV_W-1:0] div_next;
  logic [DIV_W-1:0] count;
  logic load;
  logic tick;
  logic high;

  sid_sdm_divider u_divider (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .div_i(cfg.sdm_div),
      .div_o(div),
      .div_next_o(div_next),
      .count_o(count),
      .load_o(load),
      .tick_o(tick),
      .high_o(high)
  );

  assign res.tick = tick;
  assign res.div  = div;

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis
    sid_sdm_threshold_cfg_t threshold_cfg[CH_PER_AXIS];
    logic [OSR_W-1:0] res_osr[PAIRS_PER_AXIS];
    logic [PAIRS_PER_AXIS-1:0] res_valid;
    logic [PAIRS_PER_AXIS-1:0] res_settled;
    logic [1:0] res_rail[PAIRS_PER_AXIS];
    logic [PAIRS_PER_AXIS-1:0] res_fault;
    sid_sample_t sample_data[CH_PER_AXIS];
    sid_comp_t comp_value[CH_PER_AXIS];
    sid_word_t status[ST_SDM_WORDS];
    logic sample_valid;
    logic comp_valid;
    logic stuck;
    logic clk_missing;
    logic lock_fault;
    logic lock_lost;

    for (genvar c = 0; c < CH_PER_AXIS; c++) begin : g_threshold
      assign threshold_cfg[c] = sid_sdm_threshold_cfg_t'(cfg.cfg[n][CFG_SDM_THRESHOLD0+c]);
    end

    for (genvar p = 0; p < PAIRS_PER_AXIS; p++) begin : g_res_osr
      assign res_osr[p] = cfg.res_set[PAIRS_PER_AXIS*n+p][RES_SET_OSR_LSB+:OSR_W];
    end

    sid_sdm_axis u_axis (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .clk_filter_i(clk_filter_i[n]),
        .div_i(div),
        .div_next_i(div_next),
        .count_i(count),
        .load_i(load),
        .tick_i(tick),
        .high_i(high),
        .axis_enable_i(cfg.axis_enable[n]),
        .lend_i(cfg.lend[n]),
        .ch_enable_i(cfg.ch_enable[n]),
        .domain_enable_i(pm.en_filter[n]),
        .filter_cfg_i(sid_sdm_filter_cfg_t'(cfg.cfg[n][CFG_SDM_FILTER])),
        .delay_cfg_i(sid_sdm_delay_cfg_t'(cfg.cfg[n][CFG_SDM_DELAY])),
        .limit_cfg_i(sid_sdm_limit_cfg_t'(cfg.cfg[n][CFG_SDM_LIMIT])),
        .band_cfg_i(sid_sdm_band_cfg_t'(cfg.cfg[n][CFG_SDM_BAND])),
        .threshold_cfg_i(threshold_cfg),
        .res_osr_i(res_osr),
        .sample_event_i(events.sample_event[n]),
        .mark_i(res.mark[PAIRS_PER_AXIS*n+:PAIRS_PER_AXIS]),
        .sd_clk_o(sd_clk_o[CH_PER_AXIS*n+:CH_PER_AXIS]),
        .sd_clk_ret_i(sd_clk_ret_i[n]),
        .sd_data_i(sd_data_i[CH_PER_AXIS*n+:CH_PER_AXIS]),
        .sample_valid_o(sample_valid),
        .sample_data_o(sample_data),
        .sample_settled_o(sample.settled[n]),
        .sample_fault_o(sample.fault[n]),
        .comp_valid_o(comp_valid),
        .comp_value_o(comp_value),
        .over_high_o(comp.over_high[n]),
        .under_low_o(comp.under_low[n]),
        .current_pos_o(comp.current_pos[n]),
        .current_neg_o(comp.current_neg[n]),
        .res_valid_o(res_valid),
        .res_settled_o(res_settled),
        .res_rail_o(res_rail),
        .res_fault_o(res_fault),
        .stuck_o(stuck),
        .clk_missing_o(clk_missing),
        .lock_fault_o(lock_fault),
        .lock_lost_o(lock_lost),
        .status_o(status)
    );

    assign sample.valid[n] = sample_valid;
    assign comp.valid[n] = comp_valid;
    assign fault.stuck[n] = stuck;
    assign fault.clk_missing[n] = clk_missing;
    assign fault.lock_fault[n] = lock_fault;
    assign cfg.evt_lock_lost[n] = lock_lost;

    for (genvar c = 0; c < CH_PER_AXIS; c++) begin : g_channel
      assign sample.data[n][c] = sample_data[c];
      assign comp.value[n][c]  = comp_value[c];
    end

    // pair p of the axis is resolver 2n + p, on channels 2p (sine) and 2p + 1 (cosine)
    for (genvar p = 0; p < PAIRS_PER_AXIS; p++) begin : g_pair
      localparam int R = PAIRS_PER_AXIS * n + p;
      assign res.valid[R] = res_valid[p];
      assign res.data_sin[R] = sample_data[2*p];
      assign res.data_cos[R] = sample_data[2*p+1];
      assign res.settled[R] = res_settled[p];
      assign res.rail[R] = res_rail[p];
      assign res.channel_fault[R] = res_fault[p];
    end

    for (genvar w = 0; w < ST_SDM_WORDS; w++) begin : g_status
      assign cfg.sdm_status[n][w] = status[w];
    end
  end

endmodule
