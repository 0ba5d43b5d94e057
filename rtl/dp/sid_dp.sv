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
    sid_record_if.dp rec,
    sid_obs_if.dp obs
);

  localparam int SOURCES = 1 << SRC_W;
  localparam logic [BANK_INDEX_W-1:0] LAST_WORD = BANK_INDEX_W'(COEF_WORDS - 1);
  localparam int REF_SHIFT = FRAC_W - (Q15_W - 1);
  localparam int ROUND_VALUE = 1 << (GUARD_W - 1);
  localparam sid_wide_t ONE_VALUE = 1 << FRAC_W;
  localparam sid_wide_t THREE_HALVES_VALUE = 3 << (FRAC_W - 1);
  localparam sid_wide_t TWO_VALUE = 1 << (FRAC_W + 1);
  // floor of |v|^2 / 16 before the inverse square root
  localparam sid_wide_t SQ_MIN_VALUE = 1 << (FRAC_W - 24);
  localparam int TRIG_LOW_EXP = OPERAND_W - 1 - (TRIG_W - 2);
  localparam int TRIG_HIGH_EXP = TRIG_LOW_EXP + LOW_W;
  // carrier period as P / 2048, on-times as integers
  localparam int PERIOD_SHIFT = FRAC_W - 11;
  localparam int SHARE_LSB = 16;
  localparam int SHARE_W = 16;
  // on-time sums 2 t0 - t1 - t2 and t1 - t2
  localparam int ONTIME_SUM_W = PERIOD_W + 2;
  // addends of the rotation series, rounded to the nearest code
  localparam sid_wide_t SIXTH_VALUE = ((1 << (FRAC_W + 1)) / 6 + 1) >> 1;
  localparam sid_wide_t TWENTY_FOURTH_VALUE = ((1 << (FRAC_W + 1)) / 24 + 1) >> 1;
  localparam sid_wide_t HUNDRED_TWENTIETH_VALUE = ((1 << (FRAC_W + 1)) / 120 + 1) >> 1;
  localparam sid_wide_t HALF_VALUE = 1 << (FRAC_W - 1);

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_LAUNCH,
    SEQ_RUN
  } sid_dp_seq_e;

  // sequencer and job registers
  sid_dp_seq_e seq_q;
  sid_dp_pc_t pc_q;
  sid_dp_pc_t entry;
  sid_dp_instr_t fetched;
  sid_dp_instr_t obs_fetched;
  sid_dp_instr_t merged;
  sid_dp_instr_t instr;
  logic accept;
  logic running;
  logic issue_op;
  logic done_q;
  logic [AXIS_W-1:0] axis_q;
  sid_law_e law_q;
  logic init_q;
  logic hold_q;
  logic restart_q;
  logic prepare_q;
  logic prep_active_q;
  logic coef_bank_q;
  logic preload;
  logic restart_clear;
  sid_sample_t sample_q[CH_PER_AXIS];
  sid_trig_t sin_park_q;
  sid_trig_t cos_park_q;
  sid_trig_t sin_out_q;
  sid_trig_t cos_out_q;
  sid_omega_t omega_q;
  sid_q15_t id_ref_q;
  sid_q15_t iq_ref_q;
  sid_period_t ontime_q[NUM_LEGS];
  logic [FLAG_W-1:0] flags_q;

  // observer job fields and sequencing
  logic observe_q;
  logic reseed_q;
  logic reseed_job;
  sid_omega_t omega_obs_q;
  logic [OBS_AGE_W-1:0] age_q;
  logic signed [ONTIME_SUM_W-1:0] ontime_alpha;
  logic signed [ONTIME_SUM_W-1:0] ontime_beta;
  logic signed [ONTIME_SUM_W-1:0] ontime_alpha_q;
  logic signed [ONTIME_SUM_W-1:0] ontime_beta_q;
  sid_dp_obs_prog_e obs_prog;
  logic [OBS_PC_W-1:0] obs_pc_q;
  logic main_end_q;
  logic neg_product;
  logic entry_pending;
  logic disabled_q;
  logic disabled;

  // state file and scratch file
  sid_wide_t int_d_q[NUM_AXES];
  sid_wide_t int_q_q[NUM_AXES];
  sid_wide_t vlast_d_q[NUM_AXES];
  sid_wide_t vlast_q_q[NUM_AXES];
  sid_wide_t vprev_d_q[NUM_AXES];
  sid_wide_t vprev_q_q[NUM_AXES];
  sid_wide_t scratch_q[SCRATCH_REGS];
  sid_wide_t scratch_next[SCRATCH_REGS];
  sid_wide_t int_d_next;
  sid_wide_t int_q_next;
  sid_wide_t vlast_d_next;
  sid_wide_t vlast_q_next;
  sid_wide_t vprev_d_next;
  sid_wide_t vprev_q_next;
  sid_wide_t obs_temp_next[OBS_TEMPS];
  sid_wide_t obs_state_next[OBS_STATES];
  logic obs_clear;

  // coefficient bank of the job
  sid_word_t bank_next[COEF_WORDS];
  sid_coef_words_t bank_active[NUM_AXES];
  logic bank_write;

  // operand select stage
  sid_prm_words_t prm;
  // ff_enable and the sample mode of the mode word matter to the datapath
  /* verilator lint_off UNUSEDSIGNAL */
  sid_prm_mode_t mode;
  /* verilator lint_on UNUSEDSIGNAL */
  sid_wide_t mode_factor;
  sid_wide_t source_value[SOURCES];
  sid_wide_t sample_value[CH_PER_AXIS];
  logic kill_product;
  sid_dp_src_t c_source;
  sid_wide_t a_value;
  sid_wide_t b_value;
  sid_dp_operand_t b_direct;

  sid_wide_t sel_a_q;
  sid_wide_t sel_b_q;
  logic [LEAD_W-1:0] b_lead;
  logic [LEAD_W-1:0] sel_lead_q;
  logic [WIDE_W-1:0] sel_lead_onehot_q;
  sid_dp_operand_t sel_b_direct_q;
  sid_dp_bsel_e sel_b_sel_q;
  logic sel_kill_q;
  sid_dp_shift_t sel_shift_q;
  sid_wide_t sel_c_q;
  sid_wide_t sel_d_q;
  logic sel_neg_p_q;
  logic sel_neg_c_q;
  sid_dp_limit_e sel_limit_q;
  sid_dp_src_t sel_dst_q;
  sid_dp_flag_e sel_flag_q;
  logic sel_pack_q;
  logic sel_valid_q;

  // normaliser stage
  sid_dp_operand_t b_norm;
  sid_dp_operand_t b_recip;
  sid_dp_operand_t b_rsqrt;
  sid_dp_operand_t b_square;
  sid_dp_operand_t b_operand;
  logic isolate;
  sid_dp_sum_t addend;
  sid_dp_sum_t packed_addend;
  logic signed [SHIFT_W:0] op_shift;
  logic signed [SHIFT_W:0] pack_exp;
  logic pack_zero;
  sid_word_t packed_word;

  sid_dp_mant_t op_a_high_q;
  sid_dp_mant_t op_a_low_q;
  sid_dp_mant_t op_b_q;
  logic signed [SHIFT_W:0] op_shift_q;
  sid_dp_sum_t op_addend_q;
  sid_wide_t op_d_q;
  logic op_neg_p_q;
  sid_dp_limit_e op_limit_q;
  sid_dp_src_t op_dst_q;
  sid_dp_flag_e op_flag_q;
  logic op_valid_q;

  // arithmetic, multiply to limiter
  sid_wide_t sum;
  logic overflow;
  logic limited;
  sid_wide_t limit_value;
  sid_dp_src_t result_dst;
  sid_dp_flag_e result_flag;
  logic result_valid;

  // write back stage
  sid_wide_t wb_sum_q;
  logic wb_overflow_q;
  sid_wide_t wb_limit_q;
  sid_wide_t wb_result;
  sid_dp_src_t wb_dst_q;
  logic wb_valid_q;
  logic wb_limited_q;
  sid_dp_flag_e wb_flag_q;

  // outputs
  logic [NUM_AXES-1:0] vref_valid_q;
  sid_law_e vref_law_q[NUM_AXES];
  sid_q15_t v_alpha_q[NUM_AXES];
  sid_q15_t v_beta_q[NUM_AXES];
  sid_hyst_ref_t i_alpha_ref_q[NUM_AXES];
  sid_hyst_ref_t i_beta_ref_q[NUM_AXES];
  logic hyst_law;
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
      if (job.chunk < PREP_CHUNK_W'(PREP_CHUNKS)) begin
        entry = PC_PREPARE + sid_dp_pc_t'(job.chunk) * sid_dp_pc_t'(CHUNK_WORDS);
      end else begin
        entry = PC_PREPARE_SPARE;
      end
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
      .instr_o(fetched)
  );

  // observer segment of the job's program, addressed by the cycles since the launch
  always_comb begin
    unique case (law_q)
      LAW_PI: obs_prog = OBS_PROG_PI;
      LAW_DEADBEAT: obs_prog = OBS_PROG_DEADBEAT;
      default: obs_prog = OBS_PROG_HYST;
    endcase
  end

  sid_dp_obs_rom u_obs_rom (
      .prog_i(obs_prog),
      .reseed_i(reseed_job),
      .pc_i(obs_pc_q),
      .instr_o(obs_fetched)
  );

  // In an observer job the observer words take the slots that the program leaves empty and end
  // the job with their own report, so the program's report and the words past it are dropped.
  always_comb begin
    merged = fetched;
    if (observe_q) begin
      merged = main_end_q ? NOP : fetched;
      if (obs_fetched.op) begin
        merged = obs_fetched;
      end
      merged.ctl = main_end_q || fetched.ctl == CTL_REPORT ? obs_fetched.ctl : fetched.ctl;
    end
  end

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
        SEQ_LAUNCH: begin
          seq_q <= SEQ_RUN;
          pc_q  <= pc_q + 1'b1;
        end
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

  // fetched instruction, the launch cycle fetches the entry word
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      instr <= NOP;
      obs_pc_q <= '0;
      main_end_q <= 1'b0;
    end else begin
      instr <= merged;
      obs_pc_q <= accept ? '0 : obs_pc_q + 1'b1;
      if (accept) begin
        main_end_q <= 1'b0;
      end else if (observe_q && fetched.ctl == CTL_REPORT) begin
        main_end_q <= 1'b1;
      end
    end
  end

  assign job.busy   = seq_q != SEQ_IDLE || done_q;
  assign job.done   = done_q;
  assign pm.dp_busy = job.busy || entry_pending;

  // job fields, valid in the issue cycle only
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      axis_q <= '0;
      law_q <= LAW_PI;
      init_q <= 1'b0;
      hold_q <= 1'b0;
      restart_q <= 1'b0;
      prepare_q <= 1'b0;
      prep_active_q <= 1'b0;
      coef_bank_q <= 1'b0;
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
      for (int k = 0; k < NUM_LEGS; k++) begin
        ontime_q[k] <= '0;
      end
      observe_q <= 1'b0;
      reseed_q <= 1'b0;
      omega_obs_q <= '0;
      age_q <= '0;
      ontime_alpha_q <= '0;
      ontime_beta_q <= '0;
    end else if (accept) begin
      axis_q <= job.axis;
      law_q <= job.law;
      init_q <= job.init;
      hold_q <= job.hold;
      restart_q <= job.restart && job.kind == JOB_CONTROL;
      prepare_q <= job.kind == JOB_PREPARE;
      prep_active_q <= job.prep_active;
      coef_bank_q <= job.coef_bank;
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
      for (int k = 0; k < NUM_LEGS; k++) begin
        ontime_q[k] <= sw.ontime[job.axis][k];
      end
      observe_q <= job.observe && job.kind == JOB_CONTROL;
      reseed_q <= job.reseed;
      omega_obs_q <= job.omega_obs;
      age_q <= job.age;
      ontime_alpha_q <= ontime_alpha;
      ontime_beta_q <= ontime_beta;
    end
  end

  // on-time sums of the observer voltage, so that each component is one exact operand
  assign ontime_alpha = (ONTIME_SUM_W'(job.ontime_obs[0]) <<< 1) - ONTIME_SUM_W'(job.ontime_obs[1]) -
      ONTIME_SUM_W'(job.ontime_obs[2]);
  assign ontime_beta = ONTIME_SUM_W'(job.ontime_obs[1]) - ONTIME_SUM_W'(job.ontime_obs[2]);

  // a restart is a job from rest, never a preload
  assign preload = (init_q && !restart_q) || hold_q;
  assign restart_clear = seq_q == SEQ_LAUNCH && restart_q;
  assign obs_clear = restart_clear && observe_q;
  assign reseed_job = reseed_q && !restart_q;

  // operand sources, a preparation reads the committed shadow set unless told otherwise
  assign prm = (prepare_q && !prep_active_q) ? cfg.prm_shadow[axis_q] : cfg.prm[axis_q];
  assign mode = sid_prm_mode_t'(prm[PRM_MODE]);

  // sample events per carrier period as a factor of the once-per-period interval
  always_comb begin
    unique case (mode.sample_mode)
      SMP_BOTH: mode_factor = 2 << FRAC_W;
      SMP_QUAD: mode_factor = 4 << FRAC_W;
      default: mode_factor = 1 << FRAC_W;
    endcase
  end

  // coefficient banks, the job's bank read with the write of the cycle
  assign bank_write = wb_valid_q && prepare_q && wb_dst_q < SRC_W'(COEF_WORDS);

  sid_dp_bank u_bank (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .axis_i(axis_q),
      .bank_i(coef_bank_q),
      .write_i(bank_write),
      .word_i(wb_dst_q[BANK_INDEX_W-1:0]),
      .data_i(wb_result),
      .active_i(cfg.coef_active),
      .next_o(bank_next),
      .active_o(bank_active)
  );

  assign cfg.dp_coef = bank_active;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      source_value[s] = '0;
    end
    for (int r = 0; r < SCRATCH_REGS; r++) begin
      source_value[r] = scratch_next[r];
    end
    if (prepare_q) begin
      for (int w = 0; w < COEF_WORDS; w++) begin
        source_value[w] = bank_next[w];
      end
    end
    source_value[SRC_INT_D] = int_d_next;
    source_value[SRC_INT_Q] = int_q_next;
    source_value[SRC_VLAST_D] = vlast_d_next;
    source_value[SRC_VLAST_Q] = vlast_q_next;
    source_value[SRC_VPREV_D] = vprev_d_next;
    source_value[SRC_VPREV_Q] = vprev_q_next;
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
    source_value[SRC_PERIOD] = WIDE_W'(prm[PRM_PERIOD][PERIOD_W-1:0]) << PERIOD_SHIFT;
    source_value[SRC_MODE_FACTOR] = mode_factor;
    source_value[SRC_ONTIME0] = WIDE_W'(ontime_q[0]);
    source_value[SRC_ONTIME1] = WIDE_W'(ontime_q[1]);
    source_value[SRC_ONTIME2] = WIDE_W'(ontime_q[2]);
    source_value[SRC_SHARE] = WIDE_W'(prm[PRM_VLIMIT][SHARE_LSB+:SHARE_W]) << (FRAC_W - SHARE_W);
    for (int t = 0; t < OBS_TEMPS; t++) begin
      source_value[OBS_FIRST+SRC_W'(t)] = obs_temp_next[t];
    end
    for (int k = 0; k < OBS_STATES; k++) begin
      source_value[SRC_OBS_IA+SRC_W'(k)] = obs_state_next[k];
    end
    source_value[SRC_OMEGA_OBS] = omega_obs_q;
    source_value[SRC_OBS_TA] = WIDE_W'(ontime_alpha_q);
    source_value[SRC_OBS_TB] = WIDE_W'(ontime_beta_q);
    source_value[SRC_SIXTH] = SIXTH_VALUE;
    source_value[SRC_TWENTY_FOURTH] = TWENTY_FOURTH_VALUE;
    source_value[SRC_HUNDRED_TWENTIETH] = HUNDRED_TWENTIETH_VALUE;
    source_value[SRC_HALF] = HALF_VALUE;
  end

  // samples less their offsets, read as operand a only, so that the subtraction stays off the
  // normaliser path
  for (genvar c = 0; c < CH_PER_AXIS; c++) begin : g_sample
    sid_dp_adder #(
        .WIDTH(WIDE_W)
    ) u_offset (
        .a_i(WIDE_W'(sample_q[c])),
        .b_i(~WIDE_W'($signed(prm[PRM_OFFSET0+c][SAMPLE_W-1:0]))),
        .carry_i(1'b1),
        .sum_o(sample_value[c])
    );
  end

  // predicates
  always_comb begin
    kill_product = 1'b0;
    c_source = instr.c;
    neg_product = instr.neg_p;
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
      PRED_RESTART_KILL: kill_product = restart_q;
      PRED_RESTART_ALT: begin
        if (restart_q) begin
          kill_product = 1'b1;
          c_source = instr.alt;
        end
      end
      // a re-seed takes the sign of the observer speed, zero counting as positive
      PRED_OMEGA_SIGN: neg_product = instr.neg_p ^ omega_obs_q[OMEGA_W-1];
      default: ;
    endcase
  end

  // operand a, samples less their offsets
  always_comb begin
    a_value = source_value[instr.a];
    for (int c = 0; c < CH_PER_AXIS; c++) begin
      if (instr.a == SRC_SAMPLE0 + SRC_W'(c)) begin
        a_value = sample_value[c];
      end
    end
  end

  // operand b, a value to normalise passes raw with its count of sign bits, also decoded so
  // that the normaliser shifts without a wide select net
  assign b_value = source_value[instr.b_index];
  assign b_lead  = sign_bits(b_value);

  always_comb begin
    b_direct = '{mant: '0, exp: '0};
    unique case (instr.b_sel)
      B_PRM: begin
        b_direct.mant = coef(prm[instr.b_index[4:0]]).mant;
        b_direct.exp  = coef(prm[instr.b_index[4:0]]).exp;
      end
      B_CONST: b_direct = const_coef(instr.b_index);
      B_COEF: begin
        if (instr.b_index[BANK_INDEX_W-1:0] <= LAST_WORD) begin
          b_direct.mant = coef(bank_next[instr.b_index[BANK_INDEX_W-1:0]]).mant;
          b_direct.exp  = coef(bank_next[instr.b_index[BANK_INDEX_W-1:0]]).exp;
        end
      end
      B_TRIG_HI: begin
        b_direct.mant = b_value[WIDE_W-1-:OPERAND_W];
        b_direct.exp  = EXP_W'(TRIG_HIGH_EXP);
      end
      B_TRIG_LO: begin
        b_direct.mant = OPERAND_W'(b_value[LOW_W-1:0]);
        b_direct.exp  = EXP_W'(TRIG_LOW_EXP);
      end
      default: ;
    endcase
  end

  // operand select registers, cleared on a slot without an instruction
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sel_a_q <= '0;
      sel_b_q <= '0;
      sel_lead_q <= '0;
      sel_lead_onehot_q <= '0;
      sel_b_direct_q <= '{mant: '0, exp: '0};
      sel_b_sel_q <= B_ZERO;
      sel_kill_q <= 1'b0;
      sel_shift_q <= '0;
      sel_c_q <= '0;
      sel_d_q <= '0;
      sel_neg_p_q <= 1'b0;
      sel_neg_c_q <= 1'b0;
      sel_limit_q <= LIMIT_NONE;
      sel_dst_q <= SRC_ZERO;
      sel_flag_q <= FLAG_NONE;
      sel_pack_q <= 1'b0;
      sel_valid_q <= 1'b0;
    end else begin
      sel_a_q <= issue_op ? a_value : '0;
      sel_b_q <= issue_op ? b_value : '0;
      sel_lead_q <= b_lead;
      sel_lead_onehot_q <= {{(WIDE_W - 1) {1'b0}}, 1'b1} << b_lead;
      sel_b_direct_q <= b_direct;
      sel_b_sel_q <= instr.b_sel;
      sel_kill_q <= kill_product;
      sel_shift_q <= instr.shift;
      sel_c_q <= source_value[c_source];
      sel_d_q <= source_value[instr.d];
      sel_neg_p_q <= neg_product;
      sel_neg_c_q <= instr.neg_c;
      sel_limit_q <= instr.limit;
      sel_dst_q <= instr.dst;
      sel_flag_q <= instr.flag;
      sel_pack_q <= instr.pack;
      sel_valid_q <= issue_op;
    end
  end

  // normalised value and newton-raphson seeds
  sid_dp_norm u_norm (
      .value_i(sel_b_q),
      .lead_i(sel_lead_q),
      .lead_onehot_i(sel_lead_onehot_q),
      .norm_o(b_norm),
      .recip_o(b_recip),
      .rsqrt_o(b_rsqrt),
      .square_o(b_square)
  );

  always_comb begin
    unique case (sel_b_sel_q)
      B_NORM: b_operand = b_norm;
      B_RECIP: b_operand = b_recip;
      B_RSQRT: b_operand = b_rsqrt;
      B_RSQRT_SQ: b_operand = b_square;
      default: b_operand = sel_b_direct_q;
    endcase
  end

  assign isolate = pm.isolate_dp || !sel_valid_q;

  // addend in the adder window, a negated product owes the adder two ones
  assign op_shift = (SHIFT_W + 1)'(b_operand.exp) + (SHIFT_W + 1)'(sel_shift_q);

  always_comb begin
    addend = SUM_W'(sel_c_q) <<< GUARD_W;
    if (sel_neg_c_q) begin
      addend = -addend;
    end
    addend = addend + SUM_W'(sel_neg_p_q ? 2 * ROUND_VALUE : ROUND_VALUE);
  end

  // A packed coefficient word replaces the addend and passes the adder with no product. It is
  // placed with the rounding constant already in its guard bits, so that no adder follows the
  // normaliser on this path; zero is known from the registered sign count.
  assign pack_exp = (SHIFT_W + 1)'(b_norm.exp) + (SHIFT_W + 1)'(sel_shift_q);
  assign pack_zero = sel_lead_q == LEAD_W'(WIDE_W - 1) && !sel_b_q[WIDE_W-1];
  assign packed_word = pack_zero ? '0 : pack_coef(b_norm.mant, pack_exp);
  assign packed_addend = {{(SUM_W - WIDE_W - GUARD_W) {1'b0}}, packed_word, GUARD_W'(ROUND_VALUE)};

  // operand registers, multiplier inputs isolated
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      op_a_high_q <= '0;
      op_a_low_q <= '0;
      op_b_q <= '0;
      op_shift_q <= '0;
      op_addend_q <= '0;
      op_d_q <= '0;
      op_neg_p_q <= 1'b0;
      op_limit_q <= LIMIT_NONE;
      op_dst_q <= SRC_ZERO;
      op_flag_q <= FLAG_NONE;
      op_valid_q <= 1'b0;
    end else begin
      op_a_high_q <= isolate ? '0 : sel_a_q[WIDE_W-1:LOW_W];
      op_a_low_q <= isolate ? '0 : OPERAND_W'(sel_a_q[LOW_W-1:0]);
      op_b_q <= (isolate || sel_kill_q || sel_pack_q) ? '0 : b_operand.mant;
      op_shift_q <= op_shift;
      op_addend_q <= sel_pack_q ? packed_addend : addend;
      op_d_q <= sel_d_q;
      op_neg_p_q <= sel_neg_p_q;
      op_limit_q <= sel_limit_q;
      op_dst_q <= sel_dst_q;
      op_flag_q <= sel_flag_q;
      op_valid_q <= sel_valid_q;
    end
  end

  sid_dp_alu u_alu (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_high_i(op_a_high_q),
      .a_low_i(op_a_low_q),
      .b_i(op_b_q),
      .shift_i(op_shift_q),
      .addend_i(op_addend_q),
      .d_i(op_d_q),
      .neg_p_i(op_neg_p_q),
      .limit_i(op_limit_q),
      .dst_i(op_dst_q),
      .flag_i(op_flag_q),
      .valid_i(op_valid_q),
      .sum_o(sum),
      .overflow_o(overflow),
      .limited_o(limited),
      .d_o(limit_value),
      .dst_o(result_dst),
      .flag_o(result_flag),
      .valid_o(result_valid)
  );

  // write back, registered so that the result does not drive the files in its own cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_sum_q <= '0;
      wb_overflow_q <= 1'b0;
      wb_limit_q <= '0;
      wb_dst_q <= SRC_ZERO;
      wb_valid_q <= 1'b0;
      wb_limited_q <= 1'b0;
      wb_flag_q <= FLAG_NONE;
    end else begin
      wb_sum_q <= sum;
      wb_overflow_q <= overflow;
      wb_limit_q <= limit_value;
      wb_dst_q <= result_dst;
      wb_valid_q <= result_valid;
      wb_limited_q <= limited;
      wb_flag_q <= result_flag;
    end
  end

  // result saturated or replaced by the limit
  always_comb begin
    if (wb_limited_q) begin
      wb_result = wb_limit_q;
    end else if (wb_overflow_q) begin
      wb_result = {wb_sum_q[WIDE_W-1], {(WIDE_W - 1) {!wb_sum_q[WIDE_W-1]}}};
    end else begin
      wb_result = wb_sum_q;
    end
  end

  // the files are read as written at the end of the cycle, so a result is read in the
  // cycle of its write
  always_comb begin
    for (int r = 0; r < SCRATCH_REGS; r++) begin
      scratch_next[r] = scratch_q[r];
      if (wb_valid_q && wb_dst_q == SRC_W'(r) && !(bank_write && r < COEF_WORDS)) begin
        scratch_next[r] = wb_result;
      end
    end
    int_d_next   = wb_valid_q && wb_dst_q == SRC_INT_D ? wb_result : int_d_q[axis_q];
    int_q_next   = wb_valid_q && wb_dst_q == SRC_INT_Q ? wb_result : int_q_q[axis_q];
    vlast_d_next = wb_valid_q && wb_dst_q == SRC_VLAST_D ? wb_result : vlast_d_q[axis_q];
    vlast_q_next = wb_valid_q && wb_dst_q == SRC_VLAST_Q ? wb_result : vlast_q_q[axis_q];
    vprev_d_next = wb_valid_q && wb_dst_q == SRC_VPREV_D ? wb_result : vprev_d_q[axis_q];
    vprev_q_next = wb_valid_q && wb_dst_q == SRC_VPREV_Q ? wb_result : vprev_q_q[axis_q];
  end

  // observer temporaries and states, and the observer entry
  sid_dp_obs u_obs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .axis_i(axis_q),
      .write_i(wb_valid_q),
      .dst_i(wb_dst_q),
      .result_i(wb_result),
      .clear_i(obs_clear),
      .entry_i(done_q && observe_q),
      .disabled_i(disabled),
      .axis_enable_i(cfg.axis_enable),
      .age_i(age_q),
      .cycles_i(obs_pc_q),
      .temp_o(obs_temp_next),
      .state_o(obs_state_next),
      .pending_o(entry_pending),
      .obs(obs)
  );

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
        vprev_d_q[n] <= '0;
        vprev_q_q[n] <= '0;
      end
    end else begin
      for (int r = 0; r < SCRATCH_REGS; r++) begin
        scratch_q[r] <= scratch_next[r];
      end
      if (restart_clear) begin
        int_d_q[axis_q]   <= '0;
        int_q_q[axis_q]   <= '0;
        vlast_d_q[axis_q] <= '0;
        vlast_q_q[axis_q] <= '0;
        vprev_d_q[axis_q] <= '0;
        vprev_q_q[axis_q] <= '0;
      end else begin
        int_d_q[axis_q]   <= int_d_next;
        int_q_q[axis_q]   <= int_q_next;
        vlast_d_q[axis_q] <= vlast_d_next;
        vlast_q_q[axis_q] <= vlast_q_next;
        vprev_d_q[axis_q] <= vprev_d_next;
        vprev_q_q[axis_q] <= vprev_q_next;
      end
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
      flags_q[FLAG_BIT_RESTART] <= job.restart;
    end else if (wb_valid_q) begin
      // the circle limits when the minimum keeps the product, below one
      if (wb_flag_q == FLAG_LIMIT) begin
        flags_q[FLAG_BIT_LIMIT] <= !wb_limited_q;
      end
      if (wb_flag_q == FLAG_LIMIT_MORE && !wb_limited_q) begin
        flags_q[FLAG_BIT_LIMIT] <= 1'b1;
      end
      if (wb_flag_q == FLAG_VDC) begin
        flags_q[FLAG_BIT_VDC] <= wb_limited_q;
      end
    end
  end

  // A job whose axis is disabled in any cycle from its issue on gives no reference, because the
  // modulator of a re-enabled axis would otherwise load a voltage from before the disable.
  assign disabled = disabled_q || !cfg.axis_enable[axis_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      disabled_q <= 1'b0;
    end else if (accept) begin
      disabled_q <= !cfg.axis_enable[job.axis];
    end else begin
      disabled_q <= disabled;
    end
  end

  // voltage and current references
  assign hyst_law = law_q inside {LAW_HYST_VAR, LAW_HYST_LIM};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vref_valid_q <= '0;
      for (int n = 0; n < NUM_AXES; n++) begin
        vref_law_q[n] <= LAW_PI;
        v_alpha_q[n] <= '0;
        v_beta_q[n] <= '0;
        i_alpha_ref_q[n] <= '0;
        i_beta_ref_q[n] <= '0;
      end
    end else begin
      vref_valid_q <= '0;
      if (running && instr.ctl == CTL_EMIT && !hold_q && !disabled) begin
        vref_valid_q[axis_q] <= 1'b1;
        vref_law_q[axis_q] <= law_q;
        v_alpha_q[axis_q] <= round_q15(scratch_next[R_VA[REG_W-1:0]]);
        v_beta_q[axis_q] <= round_q15(scratch_next[R_VB[REG_W-1:0]]);
        if (hyst_law) begin
          i_alpha_ref_q[axis_q] <= round_counts(scratch_next[R_KA[REG_W-1:0]]);
          i_beta_ref_q[axis_q]  <= round_counts(scratch_next[R_KB[REG_W-1:0]]);
        end
      end
    end
  end

  assign vref.valid = vref_valid_q;

  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      vref.law[n] = vref_law_q[n];
      vref.v_alpha[n] = v_alpha_q[n];
      vref.v_beta[n] = v_beta_q[n];
      vref.i_alpha_ref[n] = i_alpha_ref_q[n];
      vref.i_beta_ref[n] = i_beta_ref_q[n];
    end
  end

  // status and record
  assign report_id = round_q15(scratch_next[R_ID[REG_W-1:0]]);
  assign report_iq = round_q15(scratch_next[R_IQ[REG_W-1:0]]);
  assign report_vd = round_q15(scratch_next[R_MLD[REG_W-1:0]]);
  assign report_vq = round_q15(scratch_next[R_MLQ[REG_W-1:0]]);
  assign report_alpha = round_q15(scratch_next[R_VA[REG_W-1:0]]);
  assign report_beta = round_q15(scratch_next[R_VB[REG_W-1:0]]);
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
          7'd0,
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
        status_q[axis_q][DP_ST_VDC] <= scratch_next[R_V[REG_W-1:0]];
        status_q[axis_q][DP_ST_FLAGS] <= WIDE_W'({
          report_flags[FLAG_BIT_RESTART], law_q, report_flags[FLAG_BIT_RESTART-1:0]
        });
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
