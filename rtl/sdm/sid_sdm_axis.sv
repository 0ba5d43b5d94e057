module sid_sdm_axis
  import sid_pkg::*;
  import sid_sdm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_filter_i,

    // divider
    input logic [DIV_W-1:0] div_i,
    input logic [DIV_W-1:0] div_next_i,
    input logic [DIV_W-1:0] count_i,
    input logic load_i,
    input logic tick_i,
    input logic high_i,

    // enables and settings
    input logic axis_enable_i,
    input logic lend_i,
    input logic [CH_PER_AXIS-1:0] ch_enable_i,
    input logic domain_enable_i,
    // reserved bits of the words are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input sid_sdm_filter_cfg_t filter_cfg_i,
    input sid_sdm_delay_cfg_t delay_cfg_i,
    input sid_sdm_limit_cfg_t limit_cfg_i,
    input sid_sdm_band_cfg_t band_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input sid_sdm_threshold_cfg_t threshold_cfg_i[CH_PER_AXIS],
    input logic [OSR_W-1:0] res_osr_i[PAIRS_PER_AXIS],
    input logic sample_event_i,
    input logic [PAIRS_PER_AXIS-1:0] mark_i,

    // pins
    output logic [CH_PER_AXIS-1:0] sd_clk_o,
    input logic sd_clk_ret_i,
    input logic [CH_PER_AXIS-1:0] sd_data_i,

    // samples
    output logic sample_valid_o,
    output sid_sample_t sample_data_o[CH_PER_AXIS],
    output logic [CH_PER_AXIS-1:0] sample_settled_o,
    output logic [CH_PER_AXIS-1:0] sample_fault_o,

    // comparator
    output logic comp_valid_o,
    output sid_comp_t comp_value_o[CH_PER_AXIS],
    output logic [CH_PER_AXIS-1:0] over_high_o,
    output logic [CH_PER_AXIS-1:0] under_low_o,
    output logic [NUM_LEGS-1:0] current_pos_o,
    output logic [NUM_LEGS-1:0] current_neg_o,

    // lent pairs
    output logic [PAIRS_PER_AXIS-1:0] res_valid_o,
    output logic [PAIRS_PER_AXIS-1:0] res_settled_o,
    output logic [1:0] res_rail_o[PAIRS_PER_AXIS],
    output logic [PAIRS_PER_AXIS-1:0] res_fault_o,

    // faults, events and status
    output logic stuck_o,
    output logic clk_missing_o,
    output logic lock_fault_o,
    output logic lock_lost_o,
    output sid_word_t status_o[ST_SDM_WORDS]
);

  logic run;
  logic in_reset_q;
  logic lent_q;
  logic [CH_PER_AXIS-1:0] enable;
  logic [CH_PER_AXIS-1:0] active;
  logic [CH_PER_AXIS-1:0] bits;
  logic [CH_PER_AXIS-1:0] stuck;
  logic [DELAY_W-1:0] delay[CH_PER_AXIS];

  // control strobes
  logic [CH_PER_AXIS-1:0] clear;
  logic [CH_PER_AXIS-1:0] comp_clear;
  logic [CH_PER_AXIS-1:0] filter_bits;
  logic integrate;
  logic stage2;
  logic stage3;
  logic [CH_PER_AXIS-1:0] comb1;
  logic [CH_PER_AXIS-1:0] comb2;
  logic [CH_PER_AXIS-1:0] comb3;
  logic [CH_PER_AXIS-1:0] write;
  logic comp_comb1;
  logic comp_comb2;
  logic comp_comb3;
  logic [SAMPLE_W-1:0] half[CH_PER_AXIS];
  logic [SAMPLE_W-1:0] full[CH_PER_AXIS];
  logic [COMP_W-1:0] comp_half;
  logic [ORDER_W-1:0] comp_order;
  logic [COMP_OSR_W-1:0] comp_osr;
  logic [OSR_W-1:0] osr[PAIRS_PER_AXIS];
  logic [CH_PER_AXIS-1:0] comp_ready;
  logic [CH_PER_AXIS-1:0] comp_flush;
  logic [CH_PER_AXIS-1:0] data_fresh;
  logic [CH_PER_AXIS-1:0] comp_fresh;
  logic [CH_PER_AXIS-1:0] settled;
  logic [PAIRS_PER_AXIS-1:0] locked;
  logic [PAIRS_PER_AXIS-1:0] lock_fault;
  logic [LOSS_RUN_W-1:0] loss_run[PAIRS_PER_AXIS];
  logic [LOSSES_W-1:0] losses[PAIRS_PER_AXIS];
  logic [CH_PER_AXIS-1:0] rail;

  // filter outputs
  logic [SAMPLE_W-1:0] data_value[CH_PER_AXIS];
  logic [COMP_W-1:0] comp_value[CH_PER_AXIS];
  logic [COMP_W-1:0] comp_next[CH_PER_AXIS];
  // the data filter's unregistered output and the comparator's rail flag have no reader
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SAMPLE_W-1:0] data_next[CH_PER_AXIS];
  logic [CH_PER_AXIS-1:0] comp_rail;
  /* verilator lint_on UNUSEDSIGNAL */

  // comparator flags
  logic [CH_PER_AXIS-1:0] over_high_q;
  logic [CH_PER_AXIS-1:0] under_low_q;
  logic [CH_PER_AXIS-1:0] ready_q;
  logic [CH_PER_AXIS-1:0] flag_ready;
  logic [NUM_LEGS-1:0] current_pos_q;
  logic [NUM_LEGS-1:0] current_neg_q;
  logic signed [COMP_W-1:0] band_pos;
  logic signed [COMP_W-1:0] band_neg;

  // returned clock
  logic clock_sync;
  logic clock_last_q;
  logic clock_edge;
  logic [CLK_LIMIT_W-1:0] missing_q;
  logic [CLK_LIMIT_W-1:0] missing_next;
  logic clk_missing_q;

  assign run = (axis_enable_i || lend_i) && domain_enable_i;

  // the filters are held in a core reset, so the axis does not read as running from its first edge
  always_ff @(posedge clk_i) begin
    in_reset_q <= !rst_ni;
  end
  assign enable = run ? ch_enable_i : '0;

  // the detector flags are registers, so they are routed by the lending of the cycle that set them
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lent_q <= 1'b0;
    end else begin
      lent_q <= lend_i;
    end
  end

  assign delay[0] = delay_cfg_i.delay0;
  assign delay[1] = delay_cfg_i.delay1;
  assign delay[2] = delay_cfg_i.delay2;
  assign delay[3] = delay_cfg_i.delay3;

  // channel front ends
  for (genvar c = 0; c < CH_PER_AXIS; c++) begin : g_channel
    sid_sdm_frontend u_frontend (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .div_next_i(div_next_i),
        .count_i(count_i),
        .load_i(load_i),
        .high_i(high_i),
        .enable_i(enable[c]),
        .delay_i(delay[c]),
        .stuck_limit_i(limit_cfg_i.stuck_limit),
        .sd_clk_o(sd_clk_o[c]),
        .sd_data_i(sd_data_i[c]),
        .active_o(active[c]),
        .bit_o(bits[c]),
        .stuck_o(stuck[c])
    );
  end

  sid_sdm_control u_control (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tick_i(tick_i),
      .run_i(run),
      .lend_i(lend_i),
      .active_i(active),
      .bits_i(bits),
      .sample_event_i(sample_event_i),
      .mark_i(mark_i),
      .osr_i(filter_cfg_i.osr),
      .res_osr_i(res_osr_i),
      .comp_order_i(filter_cfg_i.cmp_order),
      .comp_osr_i(filter_cfg_i.cmp_osr),
      .lock_limit_i(limit_cfg_i.lock_limit),
      .clear_o(clear),
      .comp_clear_o(comp_clear),
      .bits_o(filter_bits),
      .integrate_o(integrate),
      .stage2_o(stage2),
      .stage3_o(stage3),
      .comb1_o(comb1),
      .comb2_o(comb2),
      .comb3_o(comb3),
      .write_o(write),
      .comp_comb1_o(comp_comb1),
      .comp_comb2_o(comp_comb2),
      .comp_comb3_o(comp_comb3),
      .half_o(half),
      .full_o(full),
      .comp_half_o(comp_half),
      .comp_order_o(comp_order),
      .comp_osr_o(comp_osr),
      .osr_o(osr),
      .comp_ready_o(comp_ready),
      .comp_flush_o(comp_flush),
      .data_fresh_o(data_fresh),
      .comp_fresh_o(comp_fresh),
      .settled_o(settled),
      .sample_valid_o(sample_valid_o),
      .res_valid_o(res_valid_o),
      .comp_valid_o(comp_valid_o),
      .lock_lost_o(lock_lost_o),
      .lock_fault_o(lock_fault),
      .locked_o(locked),
      .loss_run_o(loss_run),
      .losses_o(losses)
  );

  // filters on the filter domain clock
  for (genvar c = 0; c < CH_PER_AXIS; c++) begin : g_filter
    sid_sdm_cic #(
        .WIDTH(SAMPLE_W),
        .RAIL (1'b1)
    ) u_data (
        .clk_i(clk_filter_i),
        .rst_ni(rst_ni),
        .clear_i(clear[c]),
        .integrate_i(integrate),
        .stage2_i(stage2),
        .stage3_i(stage3),
        .comb1_i(comb1[c]),
        .comb2_i(comb2[c]),
        .comb3_i(comb3[c]),
        .write_i(write[c]),
        .order_i(ORDER_THREE),
        .bit_i(filter_bits[c]),
        .half_i(half[c]),
        .full_i(full[c]),
        .value_o(data_value[c]),
        .value_next_o(data_next[c]),
        .rail_o(rail[c])
    );

    sid_sdm_cic #(
        .WIDTH(COMP_W)
    ) u_comp (
        .clk_i(clk_filter_i),
        .rst_ni(rst_ni),
        .clear_i(comp_clear[c]),
        .integrate_i(integrate),
        .stage2_i(stage2),
        .stage3_i(stage3),
        .comb1_i(comp_comb1),
        .comb2_i(comp_comb2),
        .comb3_i(comp_comb3),
        .write_i(comp_comb3),
        .order_i(comp_order),
        .bit_i(filter_bits[c]),
        .half_i(comp_half),
        .full_i('0),
        .value_o(comp_value[c]),
        .value_next_o(comp_next[c]),
        .rail_o(comp_rail[c])
    );

    // no value from before a stop, a channel clear or a comparator restart is shown
    assign sample_data_o[c] = sid_sample_t'(active[c] && data_fresh[c] ? data_value[c] : '0);
    assign comp_value_o[c]  = sid_comp_t'(active[c] && comp_fresh[c] ? comp_value[c] : '0);
  end

  // threshold flags and current signs, registered on the ungated clock; a lent channel has none
  assign flag_ready = lend_i ? '0 : comp_ready;
  assign band_pos   = sid_comp_t'(band_cfg_i.deadband);
  assign band_neg   = -band_pos;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      over_high_q <= '0;
      under_low_q <= '0;
      ready_q <= '0;
      current_pos_q <= '0;
      current_neg_q <= '0;
    end else begin
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        if (!active[c] || comp_flush[c]) begin
          over_high_q[c] <= 1'b0;
          under_low_q[c] <= 1'b0;
          ready_q[c] <= 1'b0;
        end else if (comp_comb3) begin
          over_high_q[c] <= flag_ready[c] && $signed(comp_next[c]) > threshold_cfg_i[c].high;
          under_low_q[c] <= flag_ready[c] && $signed(comp_next[c]) < threshold_cfg_i[c].low;
          ready_q[c] <= comp_ready[c];
        end else if (lend_i) begin
          over_high_q[c] <= 1'b0;
          under_low_q[c] <= 1'b0;
        end
      end
      for (int k = 0; k < NUM_LEGS; k++) begin
        if (!active[k] || comp_flush[k] || lend_i) begin
          current_pos_q[k] <= 1'b0;
          current_neg_q[k] <= 1'b0;
        end else if (comp_comb3) begin
          current_pos_q[k] <= comp_ready[k] && $signed(comp_next[k]) > band_pos;
          current_neg_q[k] <= comp_ready[k] && $signed(comp_next[k]) < band_neg;
        end
      end
    end
  end

  assign over_high_o   = over_high_q;
  assign under_low_o   = under_low_q;
  assign current_pos_o = current_pos_q;
  assign current_neg_o = current_neg_q;

  // missing clock
  sid_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_clock_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(sd_clk_ret_i),
      .q_o(clock_sync)
  );

  assign clock_edge = clock_sync && !clock_last_q;

  always_comb begin
    missing_next = missing_q;
    if (active == '0 || clock_edge) begin
      missing_next = '0;
    end else if (tick_i && missing_q != '1) begin
      missing_next = missing_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clock_last_q <= 1'b0;
      missing_q <= '0;
      clk_missing_q <= 1'b0;
    end else begin
      clock_last_q <= clock_sync;
      missing_q <= missing_next;
      clk_missing_q <= active != '0 && limit_cfg_i.clk_limit != '0 &&
          missing_next > limit_cfg_i.clk_limit;
    end
  end

  // faults of a motor axis go to protection, those of a lent pair to its resolver
  assign stuck_o = stuck != '0 && !lent_q;
  assign clk_missing_o = clk_missing_q && !lent_q;
  assign lock_fault_o = lock_fault[0] && !lent_q;
  assign sample_settled_o = settled;
  assign sample_fault_o = stuck | {CH_PER_AXIS{clk_missing_q}};

  for (genvar p = 0; p < PAIRS_PER_AXIS; p++) begin : g_pair
    localparam int SINE = 2 * p;
    localparam int COSINE = 2 * p + 1;

    assign res_settled_o[p] = settled[SINE] && settled[COSINE];
    assign res_rail_o[p] = {
      rail[COSINE] && active[COSINE] && data_fresh[COSINE],
      rail[SINE] && active[SINE] && data_fresh[SINE]
    };
    assign res_fault_o[p] = lent_q &&
        (stuck[SINE] || stuck[COSINE] || clk_missing_q || lock_fault[p]);
  end

  // status words
  sid_sdm_state_t   state;
  sid_sdm_setting_t setting;
  sid_sdm_pair_t    pair;

  always_comb begin
    state = '0;
    state.settled = settled;
    state.active = active;
    state.stuck = stuck;
    state.ready = ready_q;
    state.running = run && !(in_reset_q && !rst_ni);
    state.locked = locked[0];
    state.lock_fault = lock_fault[0];
    state.clk_missing = clk_missing_q;
    state.loss_run = loss_run[0];

    pair = '0;
    pair.osr = osr[1];
    pair.locked = locked[1];
    pair.lock_fault = lock_fault[1];
    pair.loss_run = loss_run[1];

    setting = '0;
    setting.osr = osr[0];
    setting.cmp_order = comp_order;
    setting.cmp_osr = comp_osr;
    setting.divider = div_i;

    for (int w = 0; w < ST_SDM_WORDS; w++) begin
      status_o[w] = '0;
    end
    status_o[ST_SDM_STATE-ST_SDM_FIRST]   = state;
    status_o[ST_SDM_SETTING-ST_SDM_FIRST] = setting;
    status_o[ST_SDM_LOSSES-ST_SDM_FIRST]  = {lend_i ? losses[1] : LOSSES_W'(0), losses[0]};
    status_o[ST_SDM_PAIR-ST_SDM_FIRST]    = lend_i ? pair : '0;
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      status_o[ST_SDM_DATA0-ST_SDM_FIRST+c] = sid_word_t'(32'(sample_data_o[c]));
      status_o[ST_SDM_COMP0-ST_SDM_FIRST+c] = sid_word_t'(32'(comp_value_o[c]));
    end
  end

endmodule
