module sid_host_axis
  import sid_pkg::*;
#(
    parameter int AXIS = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,

    // decoded writes
    input logic wr_ctrl_i,
    input logic wr_cmd_i,
    input logic wr_ref_i,
    input logic wr_irq_status_i,
    input logic wr_irq_enable_i,
    input logic wr_cfg_i,
    input logic wr_prm_i,
    input logic wr_sl_i,
    input logic [5:0] word_i,
    input sid_word_t wdata_i,
    input logic [3:0] wstrb_i,

    // register values for reads
    output sid_word_t ctrl_o,
    output sid_word_t cmd_o,
    output sid_word_t ref_o,
    output sid_word_t irq_status_o,
    output sid_word_t irq_enable_o,
    output sid_word_t cfg_word_o[CFG_WORDS],
    output sid_word_t shadow_word_o[PRM_WORDS],
    output sid_word_t active_word_o[PRM_WORDS],
    output sid_word_t sl_word_o[SL_CFG_WORDS],
    output logic commit_pending_o,
    output logic irq_o,

    // refusals, for a write of the addressed word in the setup cycle
    output logic sl_refuse_o,

    sid_cfg_if.host cfg
);

  localparam int CTRL_BITS = AX_CTRL_SENSORLESS + 1;
  localparam sid_word_t CTRL_MASK = sid_word_t'((1 << AX_CTRL_ENABLE) | (((1 << CH_PER_AXIS) - 1) << AX_CTRL_CH_EN_LSB) |
                                                (1 << AX_CTRL_SAFE) | (1 << AX_CTRL_ANGLE_SRC) |
                                                (1 << AX_CTRL_CAPTURE) | (1 << AX_CTRL_LEND) |
                                                (1 << AX_CTRL_RES_SOURCE) |
                                                (3 << AX_CTRL_LENDER_LSB) | (1 << AX_CTRL_PAIR) |
                                                (1 << AX_CTRL_SENSORLESS));
  localparam int SL_WORD_W = $clog2(SL_CFG_WORDS + SL_STATUS_WORDS);

  logic [CTRL_BITS-1:0] ctrl_q;
  sid_word_t ref_q;
  logic [AX_IRQ_W-1:0] irq_status_q;
  logic [AX_IRQ_W-1:0] irq_enable_q;
  sid_word_t cfg_q[CFG_WORDS];
  sid_word_t shadow_q[PRM_WORDS];
  sid_word_t active_q[PRM_WORDS];
  sid_word_t sl_q[SL_CFG_WORDS-1];
  sid_word_t handover_next;
  sid_word_t low_next;
  logic pending_q;
  logic apply_q;
  logic rearm_q;
  logic [AX_IRQ_W-1:0] irq_events;

  // control, enable cleared by either reset
  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      ctrl_q <= '0;
    end else begin
      if (wr_ctrl_i) begin
        ctrl_q <= CTRL_BITS'(write_merge(sid_word_t'(ctrl_q), wdata_i, wstrb_i, CTRL_MASK));
      end
      if (!rst_ni) begin
        ctrl_q[AX_CTRL_ENABLE] <= 1'b0;
      end
    end
  end

  // references
  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      ref_q <= '0;
    end else if (wr_ref_i) begin
      ref_q <= write_merge(ref_q, wdata_i, wstrb_i, '1);
    end
  end

  // direct configuration words
  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      for (int word = 0; word < CFG_WORDS; word++) begin
        cfg_q[word] <= '0;
      end
    end else if (wr_cfg_i) begin
      cfg_q[word_i] <= write_merge(cfg_q[word_i], wdata_i, wstrb_i, cfg_mask(int'(word_i)));
    end
  end

  // shadow set, refused by the decoder while a commit is pending
  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      for (int word = 0; word < PRM_WORDS; word++) begin
        shadow_q[word] <= '0;
      end
    end else if (wr_prm_i) begin
      shadow_q[word_i[4:0]] <=
          write_merge(shadow_q[word_i[4:0]], wdata_i, wstrb_i, prm_mask(int'(word_i[4:0])));
    end
  end

  // sensorless words, word 7 reserved
  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      for (int word = 0; word < SL_CFG_WORDS - 1; word++) begin
        sl_q[word] <= '0;
      end
    end else if (wr_sl_i) begin
      for (int word = 0; word < SL_CFG_WORDS - 1; word++) begin
        if (word_i[SL_WORD_W-1:0] == SL_WORD_W'(word)) begin
          sl_q[word] <= write_merge(sl_q[word], wdata_i, wstrb_i, sl_cfg_mask(word));
        end
      end
    end
  end

  // a nonzero HANDOVER stays above LOW, checked on the words the write would leave
  always_comb begin
    handover_next = sl_q[SL_CFG_HANDOVER];
    low_next = sl_q[SL_CFG_LOW];
    if (word_i[SL_WORD_W-1:0] == SL_WORD_W'(SL_CFG_HANDOVER)) begin
      handover_next = write_merge(handover_next, wdata_i, wstrb_i, sl_cfg_mask(SL_CFG_HANDOVER));
    end
    if (word_i[SL_WORD_W-1:0] == SL_WORD_W'(SL_CFG_LOW)) begin
      low_next = write_merge(low_next, wdata_i, wstrb_i, sl_cfg_mask(SL_CFG_LOW));
    end
  end

  assign sl_refuse_o = handover_next != '0 && low_next >= handover_next;

  // commit and apply
  always_ff @(posedge clk_i) begin
    if (!presetn_i || !rst_ni) begin
      pending_q <= 1'b0;
      apply_q <= 1'b0;
    end else begin
      apply_q <= cfg.apply[AXIS] & pending_q;
      if (wr_cmd_i && wstrb_i[0] && wdata_i[AX_CMD_COMMIT]) begin
        pending_q <= 1'b1;
      end else if (apply_q) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      for (int word = 0; word < PRM_WORDS; word++) begin
        active_q[word] <= '0;
      end
    end else if (apply_q) begin
      for (int word = 0; word < PRM_WORDS; word++) begin
        active_q[word] <= shadow_q[word];
      end
    end
  end

  // re-arm pulse
  always_ff @(posedge clk_i) begin
    if (!presetn_i || !rst_ni) begin
      rearm_q <= 1'b0;
    end else begin
      rearm_q <= wr_cmd_i & wstrb_i[0] & wdata_i[AX_CMD_REARM];
    end
  end

  // interrupts, an event wins over a clear
  always_comb begin
    irq_events = '0;
    irq_events[AX_IRQ_TRIP] = cfg.evt_trip[AXIS];
    irq_events[AX_IRQ_OVERRUN] = cfg.evt_overrun[AXIS];
    irq_events[AX_IRQ_LOCK_LOST] = cfg.evt_lock_lost[AXIS];
    irq_events[AX_IRQ_INDEX] = cfg.evt_index[AXIS];
    irq_events[AX_IRQ_APPLIED] = apply_q;
    irq_events[AX_IRQ_SKIPPED] = cfg.evt_skipped[AXIS];
    irq_events[AX_IRQ_SL_MODE] = cfg.evt_sl_mode[AXIS];
    irq_events[AX_IRQ_SL_LOST] = cfg.evt_sl_lost[AXIS];
  end

  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      if (wr_irq_status_i) begin
        irq_status_q <= (irq_status_q & ~AX_IRQ_W'(write_merge('0, wdata_i, wstrb_i, '1)))
            | irq_events;
      end else begin
        irq_status_q <= irq_status_q | irq_events;
      end
      if (wr_irq_enable_i) begin
        irq_enable_q <= AX_IRQ_W'(write_merge(sid_word_t'(irq_enable_q), wdata_i, wstrb_i, '1));
      end
    end
  end

  // outputs to the units
  assign cfg.axis_enable[AXIS] = ctrl_q[AX_CTRL_ENABLE];
  assign cfg.ch_enable[AXIS] = ctrl_q[AX_CTRL_CH_EN_LSB+:CH_PER_AXIS];
  assign cfg.safe_state[AXIS] = sid_safe_e'(ctrl_q[AX_CTRL_SAFE]);
  assign cfg.angle_src[AXIS] = sid_angle_src_e'(ctrl_q[AX_CTRL_ANGLE_SRC]);
  assign cfg.capture_select[AXIS] = ctrl_q[AX_CTRL_CAPTURE];
  assign cfg.lend[AXIS] = ctrl_q[AX_CTRL_LEND];
  assign cfg.res_source[AXIS] = ctrl_q[AX_CTRL_RES_SOURCE];
  assign cfg.res_select[AXIS] = {ctrl_q[AX_CTRL_LENDER_LSB+:AXIS_W], ctrl_q[AX_CTRL_PAIR]};
  assign cfg.sensorless[AXIS] = ctrl_q[AX_CTRL_SENSORLESS];

  // a pair is on while the axis lends and both of its channels are enabled
  for (genvar pair = 0; pair < PAIRS_PER_AXIS; pair++) begin : g_pair
    assign cfg.res_on[PAIRS_PER_AXIS*AXIS+pair] = ctrl_q[AX_CTRL_LEND]
        && (&ctrl_q[AX_CTRL_CH_EN_LSB+2*pair+:2]);
  end
  assign cfg.ref_dq[AXIS] = ref_q;
  assign cfg.commit_pending[AXIS] = pending_q;
  assign cfg.rearm[AXIS] = rearm_q;

  for (genvar word = 0; word < CFG_WORDS; word++) begin : g_cfg
    assign cfg.cfg[AXIS][word] = cfg_q[word];
    assign cfg_word_o[word] = cfg_q[word];
  end

  for (genvar word = 0; word < PRM_WORDS; word++) begin : g_prm
    assign cfg.prm[AXIS][word] = active_q[word];
    assign cfg.prm_shadow[AXIS][word] = shadow_q[word];
    assign shadow_word_o[word] = shadow_q[word];
    assign active_word_o[word] = active_q[word];
  end

  for (genvar word = 0; word < SL_CFG_WORDS; word++) begin : g_sl
    if (word < SL_CFG_WORDS - 1) begin : g_used
      assign cfg.sl_cfg[AXIS][word] = sl_q[word];
      assign sl_word_o[word] = sl_q[word];
    end else begin : g_reserved
      assign cfg.sl_cfg[AXIS][word] = '0;
      assign sl_word_o[word] = '0;
    end
  end

  // read values
  assign ctrl_o = sid_word_t'(ctrl_q);
  always_comb begin
    cmd_o = '0;
    cmd_o[AX_CMD_COMMIT] = pending_q;
    cmd_o[AX_CMD_COEF_VALID] = cfg.coef_valid[AXIS];
  end
  assign ref_o = ref_q;
  assign irq_status_o = sid_word_t'(irq_status_q);
  assign irq_enable_o = sid_word_t'(irq_enable_q);
  assign commit_pending_o = pending_q;
  assign irq_o = |(irq_status_q & irq_enable_q);

endmodule
