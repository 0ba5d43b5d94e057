module sid_host
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,

    input logic [PADDR_W-1:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,

    output logic [NUM_IRQ-1:0] irq_o,

    sid_cfg_if.host cfg,
    sid_cap_bus_if.host cap_bus
);

  localparam logic [DIV_W-1:0] SDM_DIV_RESET = DIV_W'(20);
  // coefficient words take axis offsets 0x080 to 0x0FF
  localparam int COEF_SLOTS = 32;

  typedef enum logic [1:0] {
    REGION_GLOBAL = 2'd0,
    REGION_AXIS = 2'd1,
    REGION_CAPTURE = 2'd2,
    REGION_NONE = 2'd3
  } region_e;

  typedef enum logic [1:0] {
    BLOCK_CONTROL = 2'd0,
    BLOCK_CFG = 2'd1,
    BLOCK_PRM = 2'd2,
    BLOCK_STATUS = 2'd3
  } block_e;

  // address fields
  region_e region;
  logic [AXIS_W-1:0] axis;
  block_e block;
  logic [5:0] word;
  logic prm_active;
  logic [9:0] axis_offset;

  // decode
  logic mapped;
  logic read_only;
  logic needs_core;
  logic is_shadow;
  logic is_window;
  logic coef_word;
  logic sl_word;
  logic write_en;

  // transfer taken in its decision cycle
  logic held_q;
  logic take;
  logic take_error;
  logic window_start;

  // capture window reads
  logic window_pending_q;
  logic window_wait_q;
  logic window_request;
  logic window_fail;
  logic window_done;

  // response, loaded at the end of the decision cycle
  logic finish;
  logic finish_error;
  sid_word_t finish_data;
  logic ready_q;
  logic error_q;
  sid_word_t rdata_q;

  // global registers
  logic park_q;
  logic [DIV_W-1:0] sdm_div_q;
  logic [GLB_IRQ_W-1:0] glb_irq_status_q;
  logic [GLB_IRQ_W-1:0] glb_irq_enable_q;
  logic glb_irq;
  sid_word_t cap_ctrl_q;
  logic restart_q;
  logic cap_trigger_q;
  logic cap_arm_q;
  logic [GLB_IRQ_W-1:0] glb_events;

  // resolver registers
  logic res_mapped;
  logic res_read_only;
  logic res_needs_core;
  logic res_write_refused;
  sid_word_t res_read_value;
  logic res_fault_event;
  logic res_valid_event;
  logic obs_mapped;
  logic obs_read_only;
  logic obs_needs_core;
  sid_word_t obs_read_value;

  // refusals of axis writes
  logic ctrl_write;
  logic ctrl_refused;
  logic sl_write;

  // per-axis register views
  sid_word_t ax_ctrl[NUM_AXES];
  sid_word_t ax_cmd[NUM_AXES];
  sid_word_t ax_ref[NUM_AXES];
  sid_word_t ax_irq_status[NUM_AXES];
  sid_word_t ax_irq_enable[NUM_AXES];
  sid_word_t ax_cfg[NUM_AXES][CFG_WORDS];
  sid_word_t ax_shadow[NUM_AXES][PRM_WORDS];
  sid_word_t ax_active[NUM_AXES][PRM_WORDS];
  sid_word_t ax_status[NUM_AXES][STATUS_WORDS];
  sid_word_t ax_sl_cfg[NUM_AXES][SL_CFG_WORDS];
  sid_word_t ax_coef[NUM_AXES][COEF_SLOTS];
  logic [NUM_AXES-1:0] ax_sl_refused;
  logic [NUM_AXES-1:0] ax_pending;
  logic [NUM_AXES-1:0] ax_irq;

  // read path
  sid_word_t read_value;

  assign region = region_e'(paddr_i[13:12]);
  assign axis = paddr_i[11:10];
  assign axis_offset = paddr_i[9:0];
  assign block = block_e'(axis_offset[9:8]);
  assign word = axis_offset[7:2];
  assign prm_active = axis_offset[7];
  assign coef_word = axis_offset[7];
  assign sl_word = axis_offset[7:6] == 2'b01;

  always_comb begin
    mapped = 1'b0;
    read_only = 1'b0;
    needs_core = 1'b0;
    is_shadow = 1'b0;
    is_window = 1'b0;
    unique case (region)
      REGION_GLOBAL: begin
        unique casez (paddr_i[11:0])
          12'h000: begin
            mapped = 1'b1;
            read_only = 1'b1;
          end
          12'h004, 12'h00C, 12'h018: begin
            mapped = 1'b1;
          end
          12'h008, 12'h020: begin
            mapped = 1'b1;
            needs_core = 1'b1;
          end
          12'h010, 12'h024: begin
            mapped = 1'b1;
            read_only = 1'b1;
            needs_core = 1'b1;
          end
          12'h014: begin
            mapped = 1'b1;
          end
          12'b0000_01??_??00: begin
            mapped = 32'(paddr_i[5:2]) < PM_COUNT_WORDS;
            read_only = 1'b1;
            needs_core = 1'b1;
          end
          default: begin
            mapped = res_mapped || obs_mapped;
            read_only = res_read_only || obs_read_only;
            needs_core = res_needs_core || obs_needs_core;
          end
        endcase
      end
      REGION_AXIS: begin
        unique case (block)
          BLOCK_CONTROL: begin
            if (coef_word) begin
              mapped = 32'(axis_offset[6:2]) < COEF_WORDS;
              read_only = 1'b1;
              needs_core = 1'b1;
            end else if (sl_word) begin
              mapped = 1'b1;
              read_only = axis_offset[5];
              needs_core = axis_offset[5];
            end else begin
              mapped = axis_offset[7:0] <= 8'h10;
              needs_core = axis_offset[7:0] == 8'h04;
            end
          end
          BLOCK_CFG: begin
            mapped = 1'b1;
          end
          BLOCK_PRM: begin
            mapped = 1'b1;
            read_only = prm_active;
            is_shadow = !prm_active;
          end
          BLOCK_STATUS: begin
            mapped = 1'b1;
            read_only = 1'b1;
            needs_core = 1'b1;
          end
          default: begin
            mapped = 1'b0;
          end
        endcase
      end
      REGION_CAPTURE: begin
        mapped = 1'b1;
        read_only = 1'b1;
        needs_core = 1'b1;
        is_window = 1'b1;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase
    if (paddr_i[1:0] != 2'b00) begin
      mapped = 1'b0;
    end
  end

  // A transfer is taken in its setup cycle, or in its first access cycle after a host reset
  // that covered the setup cycle. Register accesses are decided and written there.
  assign take = psel_i && presetn_i && (!penable_i || !held_q);
  assign ctrl_write = pwrite_i && region == REGION_AXIS && block == BLOCK_CONTROL
                    && axis_offset[7:0] == 8'h00;
  assign sl_write = pwrite_i && region == REGION_AXIS && block == BLOCK_CONTROL && sl_word;
  assign take_error = !mapped
                    || (pwrite_i && read_only)
                    || (pwrite_i && is_shadow && ax_pending[axis])
                    || (pwrite_i && region == REGION_GLOBAL && res_write_refused)
                    || (ctrl_write && ctrl_refused)
                    || (sl_write && ax_sl_refused[axis])
                    || (needs_core && !rst_ni);
  assign write_en = take && pwrite_i && !take_error;
  assign window_start = take && !pwrite_i && is_window && !take_error;

  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      held_q <= 1'b0;
    end else begin
      held_q <= take || (held_q && psel_i && !(penable_i && ready_q));
    end
  end

  // window read: requested while the capture buffer is free, answered with its done
  assign window_request = presetn_i && psel_i && rst_ni && !cap_bus.busy
                        && (take ? window_start : window_pending_q);
  assign window_fail = !take && psel_i && (window_pending_q || window_wait_q) && !rst_ni;
  assign window_done = !take && psel_i && window_wait_q && cap_bus.done && rst_ni;

  assign cap_bus.read = window_request;

  assign cap_bus.slot = paddr_i[4+:CAP_SLOT_W];
  assign cap_bus.word = paddr_i[2+:CAP_WORD_W];

  // a host reset drops the read, whose answer then comes while busy is high and is ignored
  always_ff @(posedge clk_i) begin
    if (!presetn_i || !psel_i || !rst_ni) begin
      window_pending_q <= 1'b0;
      window_wait_q <= 1'b0;
    end else if (take) begin
      window_pending_q <= window_start && !window_request;
      window_wait_q <= window_request;
    end else if (window_request) begin
      window_pending_q <= 1'b0;
      window_wait_q <= 1'b1;
    end else if (cap_bus.done) begin
      window_wait_q <= 1'b0;
    end
  end

  // response
  always_comb begin
    finish = 1'b0;
    finish_error = 1'b0;
    finish_data = '0;
    if (take) begin
      finish = !window_start;
      finish_error = take_error;
      finish_data = (pwrite_i || take_error) ? '0 : read_value;
    end else if (window_fail) begin
      finish = 1'b1;
      finish_error = 1'b1;
    end else if (window_done) begin
      finish = 1'b1;
      finish_error = cap_bus.error;
      finish_data = cap_bus.error ? '0 : cap_bus.rdata;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= finish;
      error_q <= finish && finish_error;
      rdata_q <= finish ? finish_data : '0;
    end
  end

  assign pready_o = ready_q;
  assign pslverr_o = error_q;
  assign prdata_o = rdata_q;

  // global registers
  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      park_q <= 1'b0;
      sdm_div_q <= SDM_DIV_RESET;
      glb_irq_enable_q <= '0;
      cap_ctrl_q <= '0;
    end else if (write_en && region == REGION_GLOBAL) begin
      unique case (paddr_i[11:0])
        12'h004: begin
          if (pstrb_i[0]) begin
            park_q <= pwdata_i[GLB_CTRL_PARK];
          end
        end
        12'h00C: begin
          if (pstrb_i[0]) begin
            sdm_div_q <= pwdata_i[DIV_W-1:0];
          end
        end
        12'h018: begin
          if (pstrb_i[0]) begin
            glb_irq_enable_q <= pwdata_i[GLB_IRQ_W-1:0];
          end
        end
        12'h020: begin
          for (int byte_index = 0; byte_index < 4; byte_index++) begin
            if (pstrb_i[byte_index]) begin
              cap_ctrl_q[8*byte_index+:8] <= pwdata_i[8*byte_index+:8] & CAP_CTRL_MASK[8*byte_index+:8];
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // commands, one-cycle pulses
  always_ff @(posedge clk_i) begin
    if (!presetn_i || !rst_ni) begin
      restart_q <= 1'b0;
      cap_trigger_q <= 1'b0;
      cap_arm_q <= 1'b0;
    end else begin
      restart_q <= write_en && region == REGION_GLOBAL && paddr_i[11:0] == 12'h008
                 && pstrb_i[0] && pwdata_i[GLB_CMD_RESTART];
      cap_trigger_q <= write_en && region == REGION_GLOBAL && paddr_i[11:0] == 12'h008
                     && pstrb_i[0] && pwdata_i[GLB_CMD_CAP_TRIGGER];
      cap_arm_q <= write_en && region == REGION_GLOBAL && paddr_i[11:0] == 12'h020
                 && pstrb_i[0] && pwdata_i[CAP_CTRL_ARM];
    end
  end

  // block interrupts
  always_comb begin
    glb_events = '0;
    glb_events[GLB_IRQ_CAP_TRIGGERED] = cfg.evt_cap_triggered;
    glb_events[GLB_IRQ_PARKED] = cfg.evt_parked;
    glb_events[GLB_IRQ_RES_FAULT] = res_fault_event;
    glb_events[GLB_IRQ_RES_VALID] = res_valid_event;
  end

  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      glb_irq_status_q <= '0;
    end else begin
      if (write_en && region == REGION_GLOBAL && paddr_i[11:0] == 12'h014 && pstrb_i[0]) begin
        glb_irq_status_q <= (glb_irq_status_q & ~pwdata_i[GLB_IRQ_W-1:0]) | glb_events;
      end else begin
        glb_irq_status_q <= glb_irq_status_q | glb_events;
      end
    end
  end

  assign glb_irq = |(glb_irq_status_q & glb_irq_enable_q);

  assign cfg.park_request = park_q;
  assign cfg.sdm_div = sdm_div_q;
  assign cfg.restart = restart_q;
  assign cfg.cap_trigger_sw = cap_trigger_q;
  // the arm pulse rides on its own bit, which the register itself never holds
  always_comb begin
    cfg.cap_ctrl = cap_ctrl_q;
    cfg.cap_ctrl[CAP_CTRL_ARM] = cap_arm_q;
  end

  // resolvers
  sid_host_res #(
      .SDM_DIV_RESET(SDM_DIV_RESET)
  ) u_res (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .presetn_i(presetn_i),
      .offset_i(paddr_i[11:0]),
      .mapped_o(res_mapped),
      .read_only_o(res_read_only),
      .needs_core_o(res_needs_core),
      .write_refused_o(res_write_refused),
      .read_value_o(res_read_value),
      .write_i(write_en && region == REGION_GLOBAL),
      .wdata_i(pwdata_i),
      .wstrb_i(pstrb_i),
      .fault_event_o(res_fault_event),
      .valid_event_o(res_valid_event),
      .cfg(cfg)
  );

  // observer slots
  sid_host_obs u_obs (
      .clk_i(clk_i),
      .presetn_i(presetn_i),
      .offset_i(paddr_i[11:0]),
      .mapped_o(obs_mapped),
      .read_only_o(obs_read_only),
      .needs_core_o(obs_needs_core),
      .read_value_o(obs_read_value),
      .write_i(write_en && region == REGION_GLOBAL),
      .wdata_i(pwdata_i),
      .wstrb_i(pstrb_i),
      .cfg(cfg)
  );

  // lending, resolver and sensorless source, checked against the control words of every axis
  sid_host_lend u_lend (
      .ctrl_i(ax_ctrl),
      .axis_i(axis),
      .wdata_i(pwdata_i),
      .wstrb_i(pstrb_i),
      .refuse_o(ctrl_refused)
  );

  // axes
  for (genvar axis_index = 0; axis_index < NUM_AXES; axis_index++) begin : g_axis
    logic axis_write;

    assign axis_write = write_en && region == REGION_AXIS && axis == AXIS_W'(axis_index);

    sid_host_axis #(
        .AXIS(axis_index)
    ) u_axis (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .presetn_i(presetn_i),
        .wr_ctrl_i(axis_write && block == BLOCK_CONTROL && axis_offset[7:0] == 8'h00),
        .wr_cmd_i(axis_write && block == BLOCK_CONTROL && axis_offset[7:0] == 8'h04),
        .wr_ref_i(axis_write && block == BLOCK_CONTROL && axis_offset[7:0] == 8'h08),
        .wr_irq_status_i(axis_write && block == BLOCK_CONTROL && axis_offset[7:0] == 8'h0C),
        .wr_irq_enable_i(axis_write && block == BLOCK_CONTROL && axis_offset[7:0] == 8'h10),
        .wr_cfg_i(axis_write && block == BLOCK_CFG),
        .wr_prm_i(axis_write && block == BLOCK_PRM && !prm_active),
        .wr_sl_i(axis_write && block == BLOCK_CONTROL && sl_word),
        .word_i(word),
        .wdata_i(pwdata_i),
        .wstrb_i(pstrb_i),
        .ctrl_o(ax_ctrl[axis_index]),
        .cmd_o(ax_cmd[axis_index]),
        .ref_o(ax_ref[axis_index]),
        .irq_status_o(ax_irq_status[axis_index]),
        .irq_enable_o(ax_irq_enable[axis_index]),
        .cfg_word_o(ax_cfg[axis_index]),
        .shadow_word_o(ax_shadow[axis_index]),
        .active_word_o(ax_active[axis_index]),
        .sl_word_o(ax_sl_cfg[axis_index]),
        .commit_pending_o(ax_pending[axis_index]),
        .irq_o(ax_irq[axis_index]),
        .sl_refuse_o(ax_sl_refused[axis_index]),
        .cfg(cfg)
    );

    // coefficient words
    for (genvar coef_index = 0; coef_index < COEF_SLOTS; coef_index++) begin : g_coef
      if (coef_index < COEF_WORDS) begin : g_used
        assign ax_coef[axis_index][coef_index] = cfg.dp_coef[axis_index][coef_index];
      end else begin : g_unused
        assign ax_coef[axis_index][coef_index] = '0;
      end
    end

    // status words of the units
    for (genvar status_word = 0; status_word < STATUS_WORDS; status_word++) begin : g_status
      if (status_word < ST_SDM_FIRST + ST_SDM_WORDS) begin : g_sdm
        assign ax_status[axis_index][status_word] =
            cfg.sdm_status[axis_index][status_word-ST_SDM_FIRST];
      end else if (status_word < ST_ENC_FIRST + ST_ENC_WORDS) begin : g_enc
        assign ax_status[axis_index][status_word] =
            cfg.enc_status[axis_index][status_word-ST_ENC_FIRST];
      end else if (status_word < ST_PROT_FIRST + ST_PROT_WORDS) begin : g_prot
        assign ax_status[axis_index][status_word] =
            cfg.prot_status[axis_index][status_word-ST_PROT_FIRST];
      end else if (status_word < ST_SCHED_FIRST + ST_SCHED_WORDS) begin : g_sched
        assign ax_status[axis_index][status_word] =
            cfg.sched_status[axis_index][status_word-ST_SCHED_FIRST];
      end else if (status_word < ST_PWM_FIRST + ST_PWM_WORDS) begin : g_pwm
        assign ax_status[axis_index][status_word] =
            cfg.pwm_status[axis_index][status_word-ST_PWM_FIRST];
      end else if (status_word < ST_DP_FIRST + ST_DP_WORDS) begin : g_dp
        assign ax_status[axis_index][status_word] =
            cfg.dp_status[axis_index][status_word-ST_DP_FIRST];
      end else begin : g_hyst
        assign ax_status[axis_index][status_word] =
            cfg.hyst_status[axis_index][status_word-ST_HYST_FIRST];
      end
    end
  end

  // read multiplexer, taken in the decision cycle
  always_comb begin
    read_value = '0;
    unique case (region)
      REGION_GLOBAL: begin
        unique casez (paddr_i[11:0])
          12'h000: read_value = SID_ID_VALUE;
          12'h004: read_value = sid_word_t'(park_q);
          12'h00C: read_value = sid_word_t'(sdm_div_q);
          12'h010: read_value = cfg.glb_status;
          12'h014: read_value = sid_word_t'(glb_irq_status_q);
          12'h018: read_value = sid_word_t'(glb_irq_enable_q);
          12'h020: read_value = cap_ctrl_q;
          12'h024: read_value = cfg.cap_status;
          12'b0000_01??_??00: begin
            read_value = 32'(paddr_i[5:2]) < PM_COUNT_WORDS ? cfg.pm_count[paddr_i[5:2]] : '0;
          end
          default: read_value = res_read_value | obs_read_value;
        endcase
      end
      REGION_AXIS: begin
        unique case (block)
          BLOCK_CONTROL: begin
            unique case (axis_offset[7:0])
              8'h00:   read_value = ax_ctrl[axis];
              8'h04:   read_value = ax_cmd[axis];
              8'h08:   read_value = ax_ref[axis];
              8'h0C:   read_value = ax_irq_status[axis];
              8'h10:   read_value = ax_irq_enable[axis];
              default: begin
                if (coef_word) begin
                  read_value = ax_coef[axis][axis_offset[6:2]];
                end else if (sl_word) begin
                  read_value = axis_offset[5] ? cfg.sl_status[axis][axis_offset[4:2]]
                                              : ax_sl_cfg[axis][axis_offset[4:2]];
                end
              end
            endcase
          end
          BLOCK_CFG: read_value = ax_cfg[axis][word];
          BLOCK_PRM: begin
            read_value = prm_active ? ax_active[axis][word[4:0]] : ax_shadow[axis][word[4:0]];
          end
          BLOCK_STATUS: read_value = ax_status[axis][word];
          default: read_value = '0;
        endcase
      end
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!presetn_i) begin
      irq_o <= '0;
    end else begin
      irq_o <= {glb_irq, ax_irq};
    end
  end

  // pprot is accepted and ignored
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

endmodule
