module sid_host_res
  import sid_pkg::*;
#(
    parameter logic [DIV_W-1:0] SDM_DIV_RESET = DIV_W'(20)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,

    // decode of a global offset
    input logic [11:0] offset_i,
    output logic mapped_o,
    output logic read_only_o,
    output logic needs_core_o,
    output logic write_refused_o,
    output sid_word_t read_value_o,

    // a write taken in its decision cycle
    input logic write_i,
    input sid_word_t wdata_i,
    input logic [3:0] wstrb_i,

    // block interrupt events
    output logic fault_event_o,
    output logic valid_event_o,

    sid_cfg_if.host cfg
);

  localparam int OSR_FIELD_W = OSR_W;
  localparam int PRODUCT_W = 18;
  localparam logic [RES_PERIOD_W-1:0] PERIOD_MASK = '1;

  typedef enum logic [3:0] {
    DEC_NONE,
    DEC_PERIOD,
    DEC_AMPL,
    DEC_CMD,
    DEC_PERIOD_ACTIVE,
    DEC_STATE,
    DEC_SET,
    DEC_SET_ACTIVE,
    DEC_CFG,
    DEC_RESERVED,
    DEC_STATUS,
    DEC_FAULT
  } decode_e;

  decode_e decode;
  logic [RES_W-1:0] set_index;
  logic [RES_W-1:0] block_index;
  logic [3:0] block_word;

  logic [RES_PERIOD_W-1:0] period_q;
  logic [RES_PERIOD_W-1:0] period_active_q;
  logic [RES_AMPL_W-1:0] ampl_q;
  sid_word_t set_q[NUM_RES];
  sid_word_t set_active_q[NUM_RES];
  logic pending_q;
  logic apply;
  logic commit_write;
  sid_word_t cfg_q[NUM_RES][RES_CFG_WORDS-1];
  logic [RES_FAULT_W-1:0] fault_q[NUM_RES];

  // range check of the shadow set
  logic [DIV_W+1:0] div_times3_q;
  logic set_in_range;
  logic set_ok_q;

  function automatic logic [DIV_W+1:0] clamped_times3(input logic [DIV_W-1:0] div);
    logic [DIV_W-1:0] clamped;
    clamped = div < DIV_W'(DIV_MIN) ? DIV_W'(DIV_MIN) : div > DIV_W'(DIV_MAX) ? DIV_W'(DIV_MAX) : div;
    return {clamped, 1'b0} + (DIV_W + 2)'(clamped);
  endfunction

  // One row per bit of the factor, reduced in carry-save adders and added once. Written out so that
  // synthesis keeps the shallow tree.
  function automatic logic [PRODUCT_W-1:0] times(input logic [OSR_FIELD_W-1:0] osr,
                                                 input logic [DIV_W+1:0] factor);
    logic [PRODUCT_W-1:0] rows[DIV_W+2];
    logic [PRODUCT_W-1:0] level1[6];
    logic [PRODUCT_W-1:0] level2[4];
    logic [PRODUCT_W-1:0] level3[3];
    logic [PRODUCT_W-1:0] level4[2];
    for (int row = 0; row < DIV_W + 2; row++) begin
      rows[row] = factor[row] ? PRODUCT_W'(osr) << row : '0;
    end
    {level1[0], level1[1]} = carry_save(rows[0], rows[1], rows[2]);
    {level1[2], level1[3]} = carry_save(rows[3], rows[4], rows[5]);
    level1[4] = rows[6];
    level1[5] = rows[7];
    {level2[0], level2[1]} = carry_save(level1[0], level1[1], level1[2]);
    {level2[2], level2[3]} = carry_save(level1[3], level1[4], level1[5]);
    {level3[0], level3[1]} = carry_save(level2[0], level2[1], level2[2]);
    level3[2] = level2[3];
    {level4[0], level4[1]} = carry_save(level3[0], level3[1], level3[2]);
    return level4[0] + level4[1];
  endfunction

  function automatic logic [2*PRODUCT_W-1:0] carry_save(
      input logic [PRODUCT_W-1:0] a, input logic [PRODUCT_W-1:0] b, input logic [PRODUCT_W-1:0] c);
    logic [PRODUCT_W-1:0] sum;
    logic [PRODUCT_W-1:0] carry;
    sum = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    return {sum, carry};
  endfunction

  // decode
  assign set_index = offset_i[2+:RES_W];
  assign block_index = offset_i[6+:RES_W];
  assign block_word = offset_i[5:2];

  always_comb begin
    decode = DEC_NONE;
    unique casez (offset_i)
      12'h080: decode = DEC_PERIOD;
      12'h084: decode = DEC_AMPL;
      12'h088: decode = DEC_CMD;
      12'h08C: decode = DEC_PERIOD_ACTIVE;
      12'h090: decode = DEC_STATE;
      12'b0000_101?_??00: decode = DEC_SET;
      12'b0000_110?_??00: decode = DEC_SET_ACTIVE;
      12'b100?_????_??00: begin
        if (block_word < 4'(RES_CFG_WORDS - 1)) begin
          decode = DEC_CFG;
        end else if (block_word == 4'(RES_CFG_WORDS - 1)) begin
          decode = DEC_RESERVED;
        end else if (block_word == 4'(RES_FAULT_WORD)) begin
          decode = DEC_FAULT;
        end else begin
          decode = DEC_STATUS;
        end
      end
      default: decode = DEC_NONE;
    endcase
  end

  assign commit_write = decode == DEC_CMD && wstrb_i[0] && wdata_i[RES_CMD_COMMIT];

  always_comb begin
    mapped_o = decode != DEC_NONE;
    read_only_o = decode inside {DEC_PERIOD_ACTIVE, DEC_STATE, DEC_SET_ACTIVE, DEC_STATUS};
    needs_core_o = decode inside {DEC_CMD, DEC_STATE, DEC_STATUS};
    write_refused_o = ((decode inside {DEC_PERIOD, DEC_SET}) && pending_q)
                    || (commit_write && !set_ok_q);
  end

  // shadow set, refused by the decoder while the commit is pending
  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      period_q <= RES_PERIOD_W'(RES_PERIOD_RESET);
      for (int index = 0; index < NUM_RES; index++) begin
        set_q[index] <= RES_SET_RESET;
      end
    end else if (write_i) begin
      if (decode == DEC_PERIOD) begin
        period_q <= RES_PERIOD_W'(write_merge(sid_word_t'(period_q), wdata_i, wstrb_i,
                                              sid_word_t'(PERIOD_MASK)));
      end
      if (decode == DEC_SET) begin
        set_q[set_index] <= write_merge(set_q[set_index], wdata_i, wstrb_i, RES_SET_MASK);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      ampl_q <= '0;
    end else if (write_i && decode == DEC_AMPL) begin
      ampl_q <= RES_AMPL_W'(write_merge(sid_word_t'(ampl_q), wdata_i, wstrb_i, '1));
    end
  end

  // 3 x DIV beside SDM_DIV, so that the products below start at a flop
  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      div_times3_q <= clamped_times3(SDM_DIV_RESET);
    end else if (write_i && offset_i == REG_SDM_DIV[11:0] && wstrb_i[0]) begin
      div_times3_q <= clamped_times3(wdata_i[DIV_W-1:0]);
    end
  end

  // The range check is one register behind the shadow words and SDM_DIV. Two transfers are taken
  // at least two cycles apart, so a commit always sees the words of every earlier write.
  always_comb begin
    set_in_range = !period_q[0]
                && period_q >= RES_PERIOD_W'(RES_PERIOD_MIN)
                && period_q <= RES_PERIOD_W'(RES_PERIOD_MAX);
    for (int index = 0; index < NUM_RES; index++) begin
      logic [OSR_FIELD_W-1:0] osr;
      logic [RES_DELAY_W+1:0] delay_times4;
      logic [  PRODUCT_W-1:0] mark_delay;
      osr = set_q[index][RES_SET_OSR_LSB+:OSR_FIELD_W];
      delay_times4 = {set_q[index][RES_SET_DELAY_LSB+:RES_DELAY_W], 2'b00};
      mark_delay = times(osr, div_times3_q);
      set_in_range &= osr >= OSR_FIELD_W'(OSR_MIN) && osr <= OSR_FIELD_W'(OSR_MAX)
                   && delay_times4 < (RES_DELAY_W + 2)'(period_q)
                   && mark_delay <= PRODUCT_W'(period_q);
    end
  end

  // the reset set is in range
  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      set_ok_q <= 1'b1;
    end else begin
      set_ok_q <= set_in_range;
    end
  end

  // Commit and apply. The resolver unit applies at a positive peak; while no resolver is on it
  // is not clocked, and the host applies at once. A commit write meeting the apply stays pending.
  assign apply = pending_q && rst_ni && (cfg.res_apply || cfg.res_on == '0);

  always_ff @(posedge clk_i) begin
    if (!presetn_i || !rst_ni) begin
      pending_q <= 1'b0;
    end else if (write_i && commit_write) begin
      pending_q <= 1'b1;
    end else if (apply) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      period_active_q <= RES_PERIOD_W'(RES_PERIOD_RESET);
      for (int index = 0; index < NUM_RES; index++) begin
        set_active_q[index] <= RES_SET_RESET;
      end
    end else if (apply) begin
      period_active_q <= period_q;
      for (int index = 0; index < NUM_RES; index++) begin
        set_active_q[index] <= set_q[index];
      end
    end
  end

  // per-resolver words
  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      for (int index = 0; index < NUM_RES; index++) begin
        for (int word = 0; word < RES_CFG_WORDS - 1; word++) begin
          cfg_q[index][word] <= '0;
        end
      end
    end else if (write_i && decode == DEC_CFG) begin
      for (int word = 0; word < RES_CFG_WORDS - 1; word++) begin
        if (block_word == 4'(word)) begin
          cfg_q[block_index][word] <=
              write_merge(cfg_q[block_index][word], wdata_i, wstrb_i, res_cfg_mask(word));
        end
      end
    end
  end

  // fault bits, an event wins over a clear
  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      for (int index = 0; index < NUM_RES; index++) begin
        fault_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_RES; index++) begin
        if (write_i && decode == DEC_FAULT && block_index == RES_W'(index) && wstrb_i[0]) begin
          fault_q[index] <= (fault_q[index] & ~wdata_i[RES_FAULT_W-1:0]) | cfg.evt_res_fault[index];
        end else begin
          fault_q[index] <= fault_q[index] | cfg.evt_res_fault[index];
        end
      end
    end
  end

  always_comb begin
    fault_event_o = 1'b0;
    for (int index = 0; index < NUM_RES; index++) begin
      fault_event_o |= |cfg.evt_res_fault[index];
    end
  end
  assign valid_event_o = |cfg.evt_res_valid;

  // outputs to the units
  assign cfg.res_period_shadow = period_q;
  assign cfg.res_period = period_active_q;
  assign cfg.res_ampl = ampl_q;
  assign cfg.res_commit_pending = pending_q;

  for (genvar index = 0; index < NUM_RES; index++) begin : g_res
    assign cfg.res_set_shadow[index] = set_q[index];
    assign cfg.res_set[index] = set_active_q[index];
    for (genvar word = 0; word < RES_CFG_WORDS; word++) begin : g_word
      if (word < RES_CFG_WORDS - 1) begin : g_used
        assign cfg.res_cfg[index][word] = cfg_q[index][word];
      end else begin : g_reserved
        assign cfg.res_cfg[index][word] = '0;
      end
    end
  end

  // read values
  always_comb begin
    read_value_o = '0;
    unique case (decode)
      DEC_PERIOD: read_value_o = sid_word_t'(period_q);
      DEC_AMPL: read_value_o = sid_word_t'(ampl_q);
      DEC_CMD: read_value_o = sid_word_t'(pending_q) << RES_CMD_COMMIT;
      DEC_PERIOD_ACTIVE: read_value_o = sid_word_t'(period_active_q);
      DEC_STATE: read_value_o = cfg.res_state;
      DEC_SET: read_value_o = set_q[set_index];
      DEC_SET_ACTIVE: read_value_o = set_active_q[set_index];
      DEC_CFG: begin
        if (32'(block_word[2:0]) < RES_CFG_WORDS - 1) begin
          read_value_o = cfg_q[block_index][block_word[2:0]];
        end
      end
      DEC_STATUS: begin
        if (32'(block_word[2:0]) < RES_STATUS_WORDS) begin
          read_value_o = cfg.res_status[block_index][block_word[2:0]];
        end
      end
      DEC_FAULT: read_value_o = sid_word_t'(fault_q[block_index]);
      default: read_value_o = '0;
    endcase
  end

endmodule
