module sid_dp
  import sid_pkg::*;
  import sid_dp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    sid_cfg_if.dp cfg,
    sid_pm_if.dp pm,
    sid_job_if.dp job,
    sid_vref_if.dp vref,
    sid_switch_if.dp sw,
    sid_record_if.dp rec
);

  localparam int SOURCES = 1 << SRC_W;
  localparam int REF_SHIFT = FRAC_W - (Q15_W - 1);
  localparam sid_wide_t ONE_VALUE = 1 << FRAC_W;
  localparam sid_wide_t THREE_HALVES_VALUE = 3 << (FRAC_W - 1);
  localparam sid_wide_t TWO_VALUE = 1 << (FRAC_W + 1);
  // floor of |v|^2 / 16 before the inverse square root
  localparam sid_wide_t SQ_MIN_VALUE = 1 << (FRAC_W - 24);
  localparam int TRIG_LOW_EXP = OPERAND_W - 1 - (TRIG_W - 2);
  localparam int TRIG_HIGH_EXP = TRIG_LOW_EXP + LOW_W;
  localparam logic signed [WINDOW_W-1:0] WIDE_MAX = {
    {(WINDOW_W - WIDE_W + 1) {1'b0}}, {(WIDE_W - 1) {1'b1}}
  };
  localparam logic signed [WINDOW_W-1:0] WIDE_MIN = {
    {(WINDOW_W - WIDE_W + 1) {1'b1}}, {(WIDE_W - 1) {1'b0}}
  };

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_LAUNCH,
    SEQ_RUN
  } sid_dp_seq_e;

  // sequencer and job registers
  sid_dp_seq_e seq_q;
  sid_dp_pc_t pc_q;
  sid_dp_pc_t entry;
  sid_dp_instr_t instr;
  logic accept;
  logic running;
  logic issue_op;
  logic done_q;
  logic [AXIS_W-1:0] axis_q;
  sid_law_e law_q;
  logic init_q;
  logic hold_q;
  logic preload;
  sid_sample_t sample_q[CH_PER_AXIS];
  sid_trig_t sin_park_q;
  sid_trig_t cos_park_q;
  sid_trig_t sin_out_q;
  sid_trig_t cos_out_q;
  sid_omega_t omega_q;
  sid_q15_t id_ref_q;
  sid_q15_t iq_ref_q;
  logic [FLAG_W-1:0] flags_q;

  // state file and scratch file
  sid_wide_t int_d_q[NUM_AXES];
  sid_wide_t int_q_q[NUM_AXES];
  sid_wide_t vlast_d_q[NUM_AXES];
  sid_wide_t vlast_q_q[NUM_AXES];
  sid_wide_t scratch_q[SCRATCH_REGS];

  // operand stage
  sid_prm_words_t prm;
  // only ff_enable of the mode word matters to the datapath
  /* verilator lint_off UNUSEDSIGNAL */
  sid_prm_mode_t mode;
  /* verilator lint_on UNUSEDSIGNAL */
  sid_wide_t source_value[SOURCES];
  logic kill_product;
  sid_dp_src_t c_source;
  sid_wide_t b_value;
  sid_dp_operand_t b_norm;
  sid_dp_operand_t b_recip;
  sid_dp_operand_t b_rsqrt;
  sid_dp_operand_t b_square;
  sid_dp_operand_t b_operand;
  sid_wide_t a_value;
  logic isolate;

  // pipeline registers
  sid_dp_mant_t op_a_high_q;
  sid_dp_mant_t op_a_low_q;
  sid_dp_mant_t op_b_q;
  logic signed [SHIFT_W:0] op_shift_q;
  sid_wide_t op_c_q;
  sid_wide_t op_d_q;
  logic op_neg_p_q;
  logic op_neg_c_q;
  sid_dp_limit_e op_limit_q;
  sid_dp_src_t op_dst_q;
  sid_dp_flag_e op_flag_q;
  logic op_valid_q;

  logic signed [SHIFT_W:0] m1_shift_q;
  sid_wide_t m1_c_q;
  sid_wide_t m1_d_q;
  logic m1_neg_p_q;
  logic m1_neg_c_q;
  sid_dp_limit_e m1_limit_q;
  sid_dp_src_t m1_dst_q;
  sid_dp_flag_e m1_flag_q;
  logic m1_valid_q;

  sid_dp_product_t product_high;
  sid_dp_product_t product_low;
  sid_dp_window_t m2_high_q;
  sid_dp_window_t m2_low_q;
  sid_wide_t m2_c_q;
  sid_wide_t m2_d_q;
  logic m2_neg_p_q;
  logic m2_neg_c_q;
  sid_dp_limit_e m2_limit_q;
  sid_dp_src_t m2_dst_q;
  sid_dp_flag_e m2_flag_q;
  logic m2_valid_q;

  sid_dp_sum_t sum;
  sid_dp_sum_t difference;
  sid_dp_sum_t ad_sum_q;
  logic ad_below_q;
  logic ad_above_q;
  sid_wide_t ad_d_q;
  sid_dp_limit_e ad_limit_q;
  sid_dp_src_t ad_dst_q;
  sid_dp_flag_e ad_flag_q;
  logic ad_valid_q;

  logic signed [WINDOW_W-1:0] rounded;
  sid_wide_t saturated;
  sid_wide_t result;
  logic limited;

  // outputs
  logic [NUM_AXES-1:0] vref_valid_q;
  sid_law_e vref_law_q[NUM_AXES];
  sid_q15_t v_alpha_q[NUM_AXES];
  sid_q15_t v_beta_q[NUM_AXES];
  sid_word_t status_q[NUM_AXES][ST_DP_WORDS];
  logic [COUNT_W-1:0] count_q[NUM_AXES];
  logic [COUNT_W-1:0] count_next;
  logic rec_valid_q;
  logic [CAP_RECORD_W-1:0] rec_data_q;
  logic [FLAG_W-1:0] report_flags;
  sid_q15_t report_id;
  sid_q15_t report_iq;
  sid_q15_t report_vd;
  sid_q15_t report_vq;
  sid_q15_t report_alpha;
  sid_q15_t report_beta;

  // sequencer
  always_comb begin
    if (job.kind == JOB_PREPARE) begin
      entry = PC_PREPARE;
    end else begin
      unique case (job.law)
        LAW_PI: entry = PC_PI;
        LAW_DEADBEAT: entry = PC_DEADBEAT;
        default: entry = PC_HYST;
      endcase
    end
  end

  sid_dp_rom u_rom (
      .pc_i(pc_q),
      .instr_o(instr)
  );

  // an issue while busy, done cycle included, is ignored
  assign accept   = job.issue && !job.busy;
  assign running  = seq_q == SEQ_RUN;
  assign issue_op = running && instr.op;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_q  <= SEQ_IDLE;
      pc_q   <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (seq_q)
        SEQ_IDLE: begin
          if (accept) begin
            seq_q <= SEQ_LAUNCH;
            pc_q  <= entry;
          end
        end
        SEQ_LAUNCH: seq_q <= SEQ_RUN;
        SEQ_RUN: begin
          pc_q <= pc_q + 1'b1;
          if (instr.ctl == CTL_FINISH || instr.ctl == CTL_REPORT) begin
            seq_q  <= SEQ_IDLE;
            done_q <= 1'b1;
          end
        end
        default: seq_q <= SEQ_IDLE;
      endcase
    end
  end

  assign job.busy   = seq_q != SEQ_IDLE || done_q;
  assign job.done   = done_q;
  assign pm.dp_busy = job.busy;

  // job fields, valid in the issue cycle only
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      axis_q <= '0;
      law_q <= LAW_PI;
      init_q <= 1'b0;
      hold_q <= 1'b0;
      sin_park_q <= '0;
      cos_park_q <= '0;
      sin_out_q <= '0;
      cos_out_q <= '0;
      omega_q <= '0;
      id_ref_q <= '0;
      iq_ref_q <= '0;
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        sample_q[c] <= '0;
      end
    end else if (accept) begin
      axis_q <= job.axis;
      law_q <= job.law;
      init_q <= job.init;
      hold_q <= job.hold;
      sin_park_q <= job.sin_park;
      cos_park_q <= job.cos_park;
      sin_out_q <= job.sin_out;
      cos_out_q <= job.cos_out;
      omega_q <= job.omega;
      id_ref_q <= job.id_ref;
      iq_ref_q <= job.iq_ref;
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        sample_q[c] <= job.sample[c];
      end
    end
  end

  assign preload = init_q || hold_q;

  // operand sources
  assign prm = cfg.prm[axis_q];
  assign mode = sid_prm_mode_t'(prm[PRM_MODE]);

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      source_value[s] = '0;
    end
    for (int r = 0; r < SCRATCH_REGS; r++) begin
      source_value[r] = scratch_q[r];
    end
    source_value[SRC_INT_D]   = int_d_q[axis_q];
    source_value[SRC_INT_Q]   = int_q_q[axis_q];
    source_value[SRC_VLAST_D] = vlast_d_q[axis_q];
    source_value[SRC_VLAST_Q] = vlast_q_q[axis_q];
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      source_value[int'(SRC_SAMPLE0)+c] = WIDE_W'(sample_q[c]) -
          WIDE_W'($signed(prm[PRM_OFFSET0+c][SAMPLE_W-1:0]));
    end
    source_value[SRC_SIN_PARK] = sin_park_q;
    source_value[SRC_COS_PARK] = cos_park_q;
    source_value[SRC_SIN_OUT] = sin_out_q;
    source_value[SRC_COS_OUT] = cos_out_q;
    source_value[SRC_OMEGA] = omega_q;
    source_value[SRC_ID_REF] = WIDE_W'(id_ref_q) <<< REF_SHIFT;
    source_value[SRC_IQ_REF] = WIDE_W'(iq_ref_q) <<< REF_SHIFT;
    source_value[SRC_VLIMIT] = WIDE_W'($signed(prm[PRM_VLIMIT][Q15_W-1:0])) <<< REF_SHIFT;
    source_value[SRC_VDC_MIN] = WIDE_W'($signed(prm[PRM_VDC_MIN][Q15_W-1:0])) <<< REF_SHIFT;
    source_value[SRC_ONE] = ONE_VALUE;
    source_value[SRC_THREE_HALVES] = THREE_HALVES_VALUE;
    source_value[SRC_TWO] = TWO_VALUE;
    source_value[SRC_SQ_MIN] = SQ_MIN_VALUE;
  end

  // predicates
  always_comb begin
    kill_product = 1'b0;
    c_source = instr.c;
    unique case (instr.pred)
      PRED_PRELOAD_ALT: begin
        if (preload) begin
          kill_product = 1'b1;
          c_source = instr.alt;
        end
      end
      PRED_PRELOAD_CZERO: begin
        if (preload) begin
          c_source = SRC_ZERO;
        end
      end
      PRED_IBASE: begin
        if (preload) begin
          c_source = instr.alt;
        end else begin
          kill_product = 1'b1;
        end
      end
      PRED_HOLD_KILL: kill_product = hold_q;
      PRED_HOLD_ALT: begin
        if (hold_q) begin
          kill_product = 1'b1;
          c_source = instr.alt;
        end
      end
      PRED_FF: kill_product = !mode.ff_enable;
      default: ;
    endcase
  end

  // normalized value and newton-raphson seeds
  assign b_value = source_value[instr.b_index];

  sid_dp_norm u_norm (
      .value_i (b_value),
      .norm_o  (b_norm),
      .recip_o (b_recip),
      .rsqrt_o (b_rsqrt),
      .square_o(b_square)
  );

  always_comb begin
    b_operand = '{mant: '0, exp: '0};
    unique case (instr.b_sel)
      B_PRM: begin
        b_operand.mant = coef(prm[instr.b_index[4:0]]).mant;
        b_operand.exp  = coef(prm[instr.b_index[4:0]]).exp;
      end
      B_CONST: b_operand = const_coef(instr.b_index);
      B_TRIG_HI: begin
        b_operand.mant = b_value[WIDE_W-1-:OPERAND_W];
        b_operand.exp  = EXP_W'(TRIG_HIGH_EXP);
      end
      B_TRIG_LO: begin
        b_operand.mant = OPERAND_W'(b_value[LOW_W-1:0]);
        b_operand.exp  = EXP_W'(TRIG_LOW_EXP);
      end
      B_NORM: b_operand = b_norm;
      B_RECIP: b_operand = b_recip;
      B_RSQRT: b_operand = b_rsqrt;
      B_RSQRT_SQ: b_operand = b_square;
      default: ;
    endcase
  end

  assign a_value = source_value[instr.a];
  assign isolate = pm.isolate_dp || !issue_op;

  // operand registers, multiplier inputs isolated
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      op_a_high_q <= '0;
      op_a_low_q <= '0;
      op_b_q <= '0;
      op_shift_q <= '0;
      op_c_q <= '0;
      op_d_q <= '0;
      op_neg_p_q <= 1'b0;
      op_neg_c_q <= 1'b0;
      op_limit_q <= LIMIT_NONE;
      op_dst_q <= SRC_ZERO;
      op_flag_q <= FLAG_NONE;
      op_valid_q <= 1'b0;
    end else begin
      op_a_high_q <= isolate ? '0 : a_value[WIDE_W-1:LOW_W];
      op_a_low_q <= isolate ? '0 : OPERAND_W'(a_value[LOW_W-1:0]);
      op_b_q <= (isolate || kill_product) ? '0 : b_operand.mant;
      op_shift_q <= (SHIFT_W + 1)'(b_operand.exp) + (SHIFT_W + 1)'(instr.shift);
      op_c_q <= source_value[c_source];
      op_d_q <= source_value[instr.d];
      op_neg_p_q <= instr.neg_p;
      op_neg_c_q <= instr.neg_c;
      op_limit_q <= instr.limit;
      op_dst_q <= instr.dst;
      op_flag_q <= instr.flag;
      op_valid_q <= issue_op;
    end
  end

  // multipliers, the high and low parts of a against b
  sid_dp_mul u_mul_high (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(op_a_high_q),
      .b_i(op_b_q),
      .product_o(product_high)
  );

  sid_dp_mul u_mul_low (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(op_a_low_q),
      .b_i(op_b_q),
      .product_o(product_low)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      m1_shift_q <= '0;
      m1_c_q <= '0;
      m1_d_q <= '0;
      m1_neg_p_q <= 1'b0;
      m1_neg_c_q <= 1'b0;
      m1_limit_q <= LIMIT_NONE;
      m1_dst_q <= SRC_ZERO;
      m1_flag_q <= FLAG_NONE;
      m1_valid_q <= 1'b0;
    end else begin
      m1_shift_q <= op_shift_q;
      m1_c_q <= op_c_q;
      m1_d_q <= op_d_q;
      m1_neg_p_q <= op_neg_p_q;
      m1_neg_c_q <= op_neg_c_q;
      m1_limit_q <= op_limit_q;
      m1_dst_q <= op_dst_q;
      m1_flag_q <= op_flag_q;
      m1_valid_q <= op_valid_q;
    end
  end

  // exponent shifter, both products into the adder window
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      m2_high_q <= '0;
      m2_low_q <= '0;
      m2_c_q <= '0;
      m2_d_q <= '0;
      m2_neg_p_q <= 1'b0;
      m2_neg_c_q <= 1'b0;
      m2_limit_q <= LIMIT_NONE;
      m2_dst_q <= SRC_ZERO;
      m2_flag_q <= FLAG_NONE;
      m2_valid_q <= 1'b0;
    end else begin
      m2_high_q <= place(product_high, m1_shift_q + (SHIFT_W + 1)'(LOW_W + GUARD_W));
      m2_low_q <= place(product_low, m1_shift_q + (SHIFT_W + 1)'(GUARD_W));
      m2_c_q <= m1_c_q;
      m2_d_q <= m1_d_q;
      m2_neg_p_q <= m1_neg_p_q;
      m2_neg_c_q <= m1_neg_c_q;
      m2_limit_q <= m1_limit_q;
      m2_dst_q <= m1_dst_q;
      m2_flag_q <= m1_flag_q;
      m2_valid_q <= m1_valid_q;
    end
  end

  // adder, with the limit compared in parallel
  always_comb begin
    sid_dp_sum_t products;
    sid_dp_sum_t addend;
    products = SUM_W'(m2_high_q) + SUM_W'(m2_low_q);
    addend = SUM_W'(m2_c_q) <<< GUARD_W;
    sum = (m2_neg_p_q ? -products : products) + (m2_neg_c_q ? -addend : addend) +
        SUM_W'(1 << (GUARD_W - 1));
    difference = sum - (SUM_W'(m2_d_q) <<< GUARD_W);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ad_sum_q <= '0;
      ad_below_q <= 1'b0;
      ad_above_q <= 1'b0;
      ad_d_q <= '0;
      ad_limit_q <= LIMIT_NONE;
      ad_dst_q <= SRC_ZERO;
      ad_flag_q <= FLAG_NONE;
      ad_valid_q <= 1'b0;
    end else begin
      ad_sum_q <= sum;
      ad_below_q <= difference < 0;
      ad_above_q <= difference >= SUM_W'(1 << GUARD_W);
      ad_d_q <= m2_d_q;
      ad_limit_q <= m2_limit_q;
      ad_dst_q <= m2_dst_q;
      ad_flag_q <= m2_flag_q;
      ad_valid_q <= m2_valid_q;
    end
  end

  // limiter, a select
  always_comb begin
    rounded = WINDOW_W'(ad_sum_q >>> GUARD_W);
    if (rounded > WIDE_MAX) begin
      saturated = WIDE_MAX[WIDE_W-1:0];
    end else if (rounded < WIDE_MIN) begin
      saturated = WIDE_MIN[WIDE_W-1:0];
    end else begin
      saturated = rounded[WIDE_W-1:0];
    end
    limited = (ad_limit_q == LIMIT_MAX && ad_below_q) || (ad_limit_q == LIMIT_MIN && ad_above_q);
    result  = limited ? ad_d_q : saturated;
  end

  // write back
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int r = 0; r < SCRATCH_REGS; r++) begin
        scratch_q[r] <= '0;
      end
      for (int n = 0; n < NUM_AXES; n++) begin
        int_d_q[n]   <= '0;
        int_q_q[n]   <= '0;
        vlast_d_q[n] <= '0;
        vlast_q_q[n] <= '0;
      end
    end else if (ad_valid_q) begin
      if (ad_dst_q < SRC_W'(SCRATCH_REGS)) begin
        scratch_q[ad_dst_q[REG_W-1:0]] <= result;
      end
      unique case (ad_dst_q)
        SRC_INT_D: int_d_q[axis_q] <= result;
        SRC_INT_Q: int_q_q[axis_q] <= result;
        SRC_VLAST_D: vlast_d_q[axis_q] <= result;
        SRC_VLAST_Q: vlast_q_q[axis_q] <= result;
        default: ;
      endcase
    end
  end

  // job flags
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else if (accept) begin
      flags_q <= '0;
      flags_q[FLAG_BIT_INIT] <= job.init;
      flags_q[FLAG_BIT_HOLD] <= job.hold;
    end else if (ad_valid_q) begin
      // the circle limits when the minimum keeps the product, below one
      if (ad_flag_q == FLAG_LIMIT) begin
        flags_q[FLAG_BIT_LIMIT] <= !limited;
      end
      if (ad_flag_q == FLAG_VDC) begin
        flags_q[FLAG_BIT_VDC] <= limited;
      end
    end
  end

  // voltage reference
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vref_valid_q <= '0;
      for (int n = 0; n < NUM_AXES; n++) begin
        vref_law_q[n] <= LAW_PI;
        v_alpha_q[n]  <= '0;
        v_beta_q[n]   <= '0;
      end
    end else begin
      vref_valid_q <= '0;
      if (running && instr.ctl == CTL_EMIT && !hold_q) begin
        vref_valid_q[axis_q] <= 1'b1;
        vref_law_q[axis_q] <= law_q;
        v_alpha_q[axis_q] <= round_q15(scratch_q[R_VA[REG_W-1:0]]);
        v_beta_q[axis_q] <= round_q15(scratch_q[R_VB[REG_W-1:0]]);
      end
    end
  end

  assign vref.valid = vref_valid_q;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      vref.law[n] = vref_law_q[n];
      vref.v_alpha[n] = v_alpha_q[n];
      vref.v_beta[n] = v_beta_q[n];
      vref.i_alpha_ref[n] = '0;
      vref.i_beta_ref[n] = '0;
    end
  end

  // status and record
  assign report_id = round_q15(scratch_q[R_ID[REG_W-1:0]]);
  assign report_iq = round_q15(scratch_q[R_IQ[REG_W-1:0]]);
  assign report_vd = round_q15(scratch_q[R_MLD[REG_W-1:0]]);
  assign report_vq = round_q15(scratch_q[R_MLQ[REG_W-1:0]]);
  assign report_alpha = round_q15(scratch_q[R_VA[REG_W-1:0]]);
  assign report_beta = round_q15(scratch_q[R_VB[REG_W-1:0]]);
  assign report_flags = flags_q;
  assign count_next = count_q[axis_q] + 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_data_q  <= '0;
      for (int n = 0; n < NUM_AXES; n++) begin
        count_q[n] <= '0;
        for (int w = 0; w < ST_DP_WORDS; w++) begin
          status_q[n][w] <= '0;
        end
      end
    end else begin
      rec_valid_q <= 1'b0;
      if (running && instr.ctl == CTL_REPORT) begin
        rec_valid_q <= 1'b1;
        rec_data_q <= {
          count_next[Q15_W-1:0],
          8'd0,
          report_flags,
          law_q,
          axis_q,
          round_trig_q15(cos_park_q),
          round_trig_q15(sin_park_q),
          report_vq,
          report_vd,
          report_iq,
          report_id
        };
        count_q[axis_q] <= count_next;
        status_q[axis_q][DP_ST_ID] <= WIDE_W'(report_id);
        status_q[axis_q][DP_ST_IQ] <= WIDE_W'(report_iq);
        status_q[axis_q][DP_ST_VD] <= WIDE_W'(report_vd);
        status_q[axis_q][DP_ST_VQ] <= WIDE_W'(report_vq);
        status_q[axis_q][DP_ST_VALPHA_BETA] <= {report_beta, report_alpha};
        status_q[axis_q][DP_ST_VDC] <= scratch_q[R_V[REG_W-1:0]];
        status_q[axis_q][DP_ST_FLAGS] <= WIDE_W'({law_q, report_flags});
        status_q[axis_q][DP_ST_COUNT] <= count_next;
      end
    end
  end

  assign rec.valid = rec_valid_q;
  assign rec.data  = rec_data_q;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      for (int w = 0; w < ST_DP_WORDS; w++) begin
        cfg.dp_status[n][w] = status_q[n][w];
      end
    end
  end

endmodule
