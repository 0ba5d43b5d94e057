module sid_host_obs
  import sid_pkg::*;
(
    input logic clk_i,
    input logic presetn_i,

    // decode of a global offset
    input logic [11:0] offset_i,
    output logic mapped_o,
    output logic read_only_o,
    output logic needs_core_o,
    output sid_word_t read_value_o,

    // a write taken in its decision cycle
    input logic write_i,
    input sid_word_t wdata_i,
    input logic [3:0] wstrb_i,

    sid_cfg_if.host cfg
);

  localparam int SLOT_W = $clog2(NUM_OBS);
  localparam logic [11:0] FIRST = REG_OBS_BASE[11:0];
  localparam logic [11:0] LAST = 12'(int'(REG_OBS_BASE[11:0]) + NUM_OBS * RES_STRIDE - 1);
  localparam int BLOCK_WORDS = RES_STRIDE / 4;

  typedef enum logic [1:0] {
    DEC_NONE,
    DEC_CFG,
    DEC_RESERVED,
    DEC_STATUS
  } decode_e;

  decode_e decode;
  logic [SLOT_W-1:0] slot;
  logic [3:0] block_word;

  sid_word_t cfg_q[NUM_OBS][RES_CFG_WORDS-1];
  sid_word_t block_value[NUM_OBS][BLOCK_WORDS];

  // decode, words 7 and 15 reserved
  assign slot = offset_i[6+:SLOT_W];
  assign block_word = offset_i[5:2];

  always_comb begin
    decode = DEC_NONE;
    if (offset_i >= FIRST && offset_i <= LAST && offset_i[1:0] == 2'b00) begin
      if (block_word < 4'(RES_CFG_WORDS - 1)) begin
        decode = DEC_CFG;
      end else if (block_word >= 4'(RES_STATUS_FIRST)
                   && block_word < 4'(RES_STATUS_FIRST + RES_STATUS_WORDS)) begin
        decode = DEC_STATUS;
      end else begin
        decode = DEC_RESERVED;
      end
    end
  end

  assign mapped_o = decode != DEC_NONE;
  assign read_only_o = decode == DEC_STATUS;
  assign needs_core_o = decode == DEC_STATUS;

  // slot words
  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      for (int index = 0; index < NUM_OBS; index++) begin
        for (int word = 0; word < RES_CFG_WORDS - 1; word++) begin
          cfg_q[index][word] <= '0;
        end
      end
    end else if (write_i && decode == DEC_CFG) begin
      for (int word = 0; word < RES_CFG_WORDS - 1; word++) begin
        if (block_word == 4'(word)) begin
          cfg_q[slot][word] <= write_merge(cfg_q[slot][word], wdata_i, wstrb_i, res_cfg_mask(word));
        end
      end
    end
  end

  for (genvar index = 0; index < NUM_OBS; index++) begin : g_slot
    for (genvar word = 0; word < RES_CFG_WORDS; word++) begin : g_word
      if (word < RES_CFG_WORDS - 1) begin : g_used
        assign cfg.obs_cfg[index][word] = cfg_q[index][word];
      end else begin : g_reserved
        assign cfg.obs_cfg[index][word] = '0;
      end
    end

    // the block as read, reserved words zero
    for (genvar word = 0; word < BLOCK_WORDS; word++) begin : g_read
      if (word < RES_CFG_WORDS - 1) begin : g_cfg
        assign block_value[index][word] = cfg_q[index][word];
      end else if (word >= RES_STATUS_FIRST && word < RES_STATUS_FIRST + RES_STATUS_WORDS)
      begin : g_status
        assign block_value[index][word] = cfg.obs_status[index][word-RES_STATUS_FIRST];
      end else begin : g_reserved
        assign block_value[index][word] = '0;
      end
    end
  end

  assign read_value_o = mapped_o ? block_value[slot][block_word] : '0;

endmodule
