package sid_dp_pkg;

  import sid_pkg::*;

  // pipeline widths
  localparam int PC_W = 9;
  localparam int SRC_W = 7;
  localparam int EXP_W = 6;
  localparam int SHIFT_W = 8;
  localparam int FRAC_W = 26;
  localparam int PRODUCT_W = 2 * OPERAND_W;
  localparam int LOW_W = 14;
  localparam int WINDOW_W = 44;
  localparam int GUARD_W = 2;
  localparam int SUM_W = WINDOW_W + 2;
  localparam int SPLIT_W = 15;
  localparam int UPPER_W = SUM_W - SPLIT_W;
  localparam int LEAD_W = 5;
  localparam int SEED_W = 17;
  localparam int RECIP_INDEX_W = 8;
  localparam int RSQRT_INDEX_W = 9;
  localparam int SCRATCH_REGS = 27;
  localparam int REG_W = 5;
  localparam int OBS_TEMPS = 16;
  // observer states by their codes from SRC_OBS_IA: i_hat, e_hat and i_prev, alpha then beta
  localparam int OBS_STATES = 6;
  localparam int OBS_PC_W = 8;
  // obs.valid follows done by this many cycles, the latency of an entry word issued with the report
  localparam int OBS_ENTRY_DELAY = 6;
  localparam int OBS_WAIT_W = 3;
  localparam int FLAG_W = 5;
  localparam int COUNT_W = 32;

  typedef logic [SRC_W-1:0] sid_dp_src_t;
  typedef logic [PC_W-1:0] sid_dp_pc_t;
  typedef logic signed [EXP_W-1:0] sid_dp_exp_t;
  typedef logic signed [SHIFT_W-1:0] sid_dp_shift_t;
  typedef logic signed [OPERAND_W-1:0] sid_dp_mant_t;
  typedef logic signed [PRODUCT_W-1:0] sid_dp_product_t;
  typedef logic signed [WINDOW_W-1:0] sid_dp_window_t;
  typedef logic signed [SUM_W-1:0] sid_dp_sum_t;
  typedef logic signed [UPPER_W-1:0] sid_dp_upper_t;

  // operand B: mantissa and exponent, value = mant * 2^(exp - 17)
  typedef struct packed {
    sid_dp_mant_t mant;
    sid_dp_exp_t  exp;
  } sid_dp_operand_t;

  // program entry points, one slot of CHUNK_WORDS per preparation chunk
  localparam int CHUNK_WORDS = 16;
  localparam sid_dp_pc_t PC_PI = 9'd0;
  localparam sid_dp_pc_t PC_DEADBEAT = 9'd92;
  localparam sid_dp_pc_t PC_PREPARE = 9'd256;
  localparam sid_dp_pc_t PC_PREPARE_SPARE = PC_PREPARE + PC_W'(PREP_CHUNKS * CHUNK_WORDS);
  localparam sid_dp_pc_t PC_HYST = PC_PREPARE_SPARE + PC_W'(CHUNK_WORDS);

  // sources, codes below SCRATCH_REGS are scratch registers
  localparam sid_dp_src_t SRC_ZERO = 7'd32;
  localparam sid_dp_src_t SRC_INT_D = 7'd33;
  localparam sid_dp_src_t SRC_INT_Q = 7'd34;
  localparam sid_dp_src_t SRC_VLAST_D = 7'd35;
  localparam sid_dp_src_t SRC_VLAST_Q = 7'd36;
  localparam sid_dp_src_t SRC_SAMPLE0 = 7'd37;
  localparam sid_dp_src_t SRC_SAMPLE1 = 7'd38;
  localparam sid_dp_src_t SRC_SAMPLE2 = 7'd39;
  localparam sid_dp_src_t SRC_SAMPLE3 = 7'd40;
  localparam sid_dp_src_t SRC_SIN_PARK = 7'd41;
  localparam sid_dp_src_t SRC_COS_PARK = 7'd42;
  localparam sid_dp_src_t SRC_SIN_OUT = 7'd43;
  localparam sid_dp_src_t SRC_COS_OUT = 7'd44;
  localparam sid_dp_src_t SRC_OMEGA = 7'd45;
  localparam sid_dp_src_t SRC_ID_REF = 7'd46;
  localparam sid_dp_src_t SRC_IQ_REF = 7'd47;
  localparam sid_dp_src_t SRC_VLIMIT = 7'd48;
  localparam sid_dp_src_t SRC_VDC_MIN = 7'd49;
  localparam sid_dp_src_t SRC_ONE = 7'd50;
  localparam sid_dp_src_t SRC_THREE_HALVES = 7'd51;
  localparam sid_dp_src_t SRC_TWO = 7'd52;
  localparam sid_dp_src_t SRC_SQ_MIN = 7'd53;
  localparam sid_dp_src_t SRC_PERIOD = 7'd54;
  localparam sid_dp_src_t SRC_MODE_FACTOR = 7'd55;
  localparam sid_dp_src_t SRC_ONTIME0 = 7'd56;
  localparam sid_dp_src_t SRC_ONTIME1 = 7'd57;
  localparam sid_dp_src_t SRC_ONTIME2 = 7'd58;
  localparam sid_dp_src_t SRC_VPREV_D = 7'd59;
  localparam sid_dp_src_t SRC_VPREV_Q = 7'd60;
  localparam sid_dp_src_t SRC_SHARE = 7'd61;

  // observer: temporaries from OBS_FIRST, states, job fields and constant addends
  localparam sid_dp_src_t OBS_FIRST = 7'd64;
  localparam sid_dp_src_t SRC_OBS_IA = 7'd96;
  localparam sid_dp_src_t SRC_OBS_IB = 7'd97;
  localparam sid_dp_src_t SRC_OBS_EA = 7'd98;
  localparam sid_dp_src_t SRC_OBS_EB = 7'd99;
  localparam sid_dp_src_t SRC_OBS_PA = 7'd100;
  localparam sid_dp_src_t SRC_OBS_PB = 7'd101;
  // written only: the emf of the observer entry
  localparam sid_dp_src_t SRC_OBS_OUT_A = 7'd102;
  localparam sid_dp_src_t SRC_OBS_OUT_B = 7'd103;
  localparam sid_dp_src_t SRC_OMEGA_OBS = 7'd104;
  localparam sid_dp_src_t SRC_OBS_TA = 7'd105;
  localparam sid_dp_src_t SRC_OBS_TB = 7'd106;
  localparam sid_dp_src_t SRC_SIXTH = 7'd107;
  localparam sid_dp_src_t SRC_TWENTY_FOURTH = 7'd108;
  localparam sid_dp_src_t SRC_HUNDRED_TWENTIETH = 7'd109;
  localparam sid_dp_src_t SRC_HALF = 7'd110;

  // codes below COEF_WORDS name the words of the bank being prepared in a preparation job
  localparam int BANK_INDEX_W = $clog2(COEF_WORDS);

  // scratch registers, names on one line share a register
  localparam sid_dp_src_t R_IA = 7'd0, R_AD = 7'd0, R_DD = 7'd0;
  localparam sid_dp_src_t R_IB = 7'd1, R_ED = 7'd1;
  localparam sid_dp_src_t R_IC = 7'd2, R_AQ = 7'd2;
  localparam sid_dp_src_t R_V = 7'd3;
  localparam sid_dp_src_t R_W = 7'd4, R_VA = 7'd4;
  localparam sid_dp_src_t R_TA = 7'd5, R_EQ = 7'd5, R_DQ = 7'd5;
  localparam sid_dp_src_t R_TB = 7'd6, R_QD = 7'd6;
  localparam sid_dp_src_t R_SBC = 7'd7, R_QQ = 7'd7;
  localparam sid_dp_src_t R_RT = 7'd8, R_SQ = 7'd8;
  localparam sid_dp_src_t R_WLQ = 7'd9, R_VB = 7'd9;
  localparam sid_dp_src_t R_WLD = 7'd10, R_MLD = 7'd10;
  localparam sid_dp_src_t R_IBETA = 7'd11, R_LV = 7'd11;
  localparam sid_dp_src_t R_IALPHA = 7'd12, R_C2V = 7'd12;
  localparam sid_dp_src_t R_R = 7'd13;
  localparam sid_dp_src_t R_KREF_D = 7'd14, R_K = 7'd14;
  localparam sid_dp_src_t R_KREF_Q = 7'd15, R_MLQ = 7'd15;
  localparam sid_dp_src_t R_LD = 7'd16, R_YA = 7'd16;
  localparam sid_dp_src_t R_HD = 7'd17, R_YB = 7'd17;
  localparam sid_dp_src_t R_LQ = 7'd18, R_W15 = 7'd18;
  localparam sid_dp_src_t R_HQ = 7'd19, R_C2 = 7'd19;
  localparam sid_dp_src_t R_KR = 7'd20;
  localparam sid_dp_src_t R_ID = 7'd21;
  localparam sid_dp_src_t R_IQ = 7'd22;
  localparam sid_dp_src_t R_VD = 7'd23;
  localparam sid_dp_src_t R_VQ = 7'd24;
  localparam sid_dp_src_t R_ITD = 7'd25;
  localparam sid_dp_src_t R_ITQ = 7'd26;
  // comparator-count references of the hysteresis-reference program, read at its emit
  localparam sid_dp_src_t R_KA = 7'd23;
  localparam sid_dp_src_t R_KB = 7'd24;

  // constant table, B operands
  localparam sid_dp_src_t K_ONE = 7'd0;
  localparam sid_dp_src_t K_TWO_THIRDS = 7'd1;
  localparam sid_dp_src_t K_ONE_THIRD = 7'd2;
  localparam sid_dp_src_t K_INV_SQRT3 = 7'd3;
  localparam sid_dp_src_t K_INV_720 = 7'd4;
  localparam sid_dp_src_t K_INV_5040 = 7'd5;

  // result shifts by the format of operand A, B being a coefficient
  localparam sid_dp_shift_t SH_WIDE = -8'sd17;
  localparam sid_dp_shift_t SH_HALF = -8'sd18;
  localparam sid_dp_shift_t SH_SAMPLE = 8'sd9;
  localparam sid_dp_shift_t SH_OMEGA = -8'sd31;
  // internal A against a normalized sine or cosine
  localparam sid_dp_shift_t SH_TRIG = -8'sd21;
  // squared magnitude kept as |v|^2 / 16, its inverse root quartered to match
  localparam sid_dp_shift_t SH_SQUARE = -8'sd21;
  localparam sid_dp_shift_t SH_ROOT = -8'sd19;
  // deadbeat voltage kept at 1/8 of its value, so that a voltage far outside the circle keeps its
  // direction; its squared magnitude is formed twice, for a small and for a large voltage
  localparam int DB_SCALE_W = 3;
  localparam sid_dp_shift_t SH_DB = SH_WIDE - 8'(DB_SCALE_W);
  localparam sid_dp_shift_t SH_DB_UP = SH_WIDE + 8'(DB_SCALE_W);
  localparam sid_dp_shift_t SH_DB_SQUARE = SH_SQUARE + 8'(2 * DB_SCALE_W);
  localparam sid_dp_shift_t SH_DB_SQUARE_LARGE = SH_WIDE - 8'(2 * DB_SCALE_W);
  localparam sid_dp_shift_t SH_DB_ROOT_LARGE = SH_ROOT - 8'(DB_SCALE_W + 1);
  // a 32-bit internal value split into upper and lower parts like a sine, with the sine's exponents
  localparam sid_dp_shift_t SH_SPLIT = SH_WIDE + 8'(TRIG_W - 2 - FRAC_W);
  localparam sid_dp_shift_t SH_SPLIT_UP = SH_SPLIT + 8'(DB_SCALE_W);
  // deadbeat cross-coupling gain w (2 - R Ts/Ld - R Ts/Lq) held at 1/16, inside the range at every
  // speed below 32, and its products with Ld, Lq and psi at the 1/8 scale of the voltage
  localparam int GAIN_SCALE_W = 4;
  localparam sid_dp_shift_t SH_GAIN = SH_WIDE - 8'(GAIN_SCALE_W);
  localparam sid_dp_shift_t SH_GAIN_DB = SH_WIDE + 8'(GAIN_SCALE_W - DB_SCALE_W);

  // products of the parameters held at 1/8 before they become coefficient words
  localparam sid_dp_shift_t SH_WORD = 8'sd3;

  // per-unit current against counts per unit, counts kept with 13 fraction bits
  localparam int COUNT_FRAC_W = 13;
  localparam sid_dp_shift_t SH_COUNTS = SH_WIDE - 8'(FRAC_W - COUNT_FRAC_W);

  typedef enum logic [3:0] {
    B_ZERO,
    B_PRM,
    B_CONST,
    B_TRIG_HI,
    B_TRIG_LO,
    B_NORM,
    B_RECIP,
    B_RSQRT,
    B_RSQRT_SQ,
    B_COEF
  } sid_dp_bsel_e;

  typedef enum logic [1:0] {
    LIMIT_NONE,
    LIMIT_MIN,
    LIMIT_MAX
  } sid_dp_limit_e;

  // preload = init or hold; the restart and speed-sign predicates serve the observer words
  typedef enum logic [3:0] {
    PRED_NONE,
    PRED_PRELOAD_ALT,
    PRED_PRELOAD_CZERO,
    PRED_IBASE,
    PRED_HOLD_KILL,
    PRED_HOLD_ALT,
    PRED_FF,
    PRED_RESTART_KILL,
    PRED_RESTART_ALT,
    PRED_OMEGA_SIGN
  } sid_dp_pred_e;

  typedef enum logic [1:0] {
    FLAG_NONE,
    FLAG_VDC,
    FLAG_LIMIT,
    FLAG_LIMIT_MORE
  } sid_dp_flag_e;

  typedef enum logic [1:0] {
    CTL_NONE,
    CTL_EMIT,
    CTL_FINISH,
    CTL_REPORT
  } sid_dp_ctl_e;

  typedef struct packed {
    logic op;
    sid_dp_src_t a;
    sid_dp_bsel_e b_sel;
    sid_dp_src_t b_index;
    sid_dp_src_t c;
    logic neg_p;
    logic neg_c;
    sid_dp_shift_t shift;
    sid_dp_limit_e limit;
    sid_dp_src_t d;
    sid_dp_pred_e pred;
    sid_dp_src_t alt;
    sid_dp_src_t dst;
    sid_dp_flag_e flag;
    logic pack;
    sid_dp_ctl_e ctl;
  } sid_dp_instr_t;

  // flag bits of the job
  localparam int FLAG_BIT_LIMIT = 0;
  localparam int FLAG_BIT_VDC = 1;
  localparam int FLAG_BIT_INIT = 2;
  localparam int FLAG_BIT_HOLD = 3;
  localparam int FLAG_BIT_RESTART = 4;

  // derived coefficient words of a bank
  localparam int COEF_TS_LD = 0;
  localparam int COEF_TS_LQ = 1;
  localparam int COEF_GD_HI = 2;
  localparam int COEF_GQ_HI = 3;
  localparam int COEF_GD_LO = 4;
  localparam int COEF_GQ_LO = 5;
  localparam int COEF_RTS_LD = 6;
  localparam int COEF_RTS_LQ = 7;
  localparam int COEF_KA_D = 8;
  localparam int COEF_KA_Q = 9;
  localparam int COEF_KB_D = 10;
  localparam int COEF_KB_Q = 11;
  localparam int COEF_KPSI = 12;
  localparam int COEF_INV_INTERVAL = 13;
  localparam int COEF_INV_TS = 14;
  localparam int COEF_PSI_RTS_LQ = 15;

  // observer programs of the observer ROM
  typedef enum logic [1:0] {
    OBS_PROG_PI,
    OBS_PROG_DEADBEAT,
    OBS_PROG_HYST
  } sid_dp_obs_prog_e;

  // status words, offset from ST_DP_FIRST
  localparam int DP_ST_ID = 0;
  localparam int DP_ST_IQ = 1;
  localparam int DP_ST_VD = 2;
  localparam int DP_ST_VQ = 3;
  localparam int DP_ST_VALPHA_BETA = 4;
  localparam int DP_ST_VDC = 5;
  localparam int DP_ST_FLAGS = 6;
  localparam int DP_ST_COUNT = 7;

  localparam sid_dp_instr_t NOP = '{
      op: 1'b0,
      a: SRC_ZERO,
      b_sel: B_ZERO,
      b_index: '0,
      c: SRC_ZERO,
      neg_p: 1'b0,
      neg_c: 1'b0,
      shift: '0,
      limit: LIMIT_NONE,
      d: SRC_ZERO,
      pred: PRED_NONE,
      alt: SRC_ZERO,
      dst: SRC_ZERO,
      flag: FLAG_NONE,
      pack: 1'b0,
      ctl: CTL_NONE
  };

  // dst = c + a * b
  function automatic sid_dp_instr_t mac(input sid_dp_src_t dst, input sid_dp_src_t a,
                                        input sid_dp_bsel_e b_sel, input sid_dp_src_t b_index,
                                        input sid_dp_src_t c, input sid_dp_shift_t shift);
    sid_dp_instr_t instr;
    instr = NOP;
    instr.op = 1'b1;
    instr.dst = dst;
    instr.a = a;
    instr.b_sel = b_sel;
    instr.b_index = b_index;
    instr.c = c;
    instr.shift = shift;
    return instr;
  endfunction

  // dst = c - a * b
  function automatic sid_dp_instr_t msub(input sid_dp_src_t dst, input sid_dp_src_t a,
                                         input sid_dp_bsel_e b_sel, input sid_dp_src_t b_index,
                                         input sid_dp_src_t c, input sid_dp_shift_t shift);
    sid_dp_instr_t instr;
    instr = mac(dst, a, b_sel, b_index, c, shift);
    instr.neg_p = 1'b1;
    return instr;
  endfunction

  // dst = b as a coefficient word, b normalised and scaled by 2^shift
  function automatic sid_dp_instr_t make_coef(input sid_dp_src_t dst, input sid_dp_src_t b_source,
                                              input sid_dp_shift_t shift);
    sid_dp_instr_t instr;
    instr = mac(dst, SRC_ZERO, B_NORM, b_source, SRC_ZERO, shift);
    instr.pack = 1'b1;
    return instr;
  endfunction

  function automatic sid_dp_instr_t control(input sid_dp_ctl_e ctl);
    sid_dp_instr_t instr;
    instr = NOP;
    instr.ctl = ctl;
    return instr;
  endfunction

  function automatic sid_dp_operand_t const_coef(input sid_dp_src_t index);
    sid_dp_operand_t operand;
    unique case (index)
      K_ONE: operand = '{mant: 18'sd65536, exp: 6'sd1};
      K_TWO_THIRDS: operand = '{mant: 18'sd87381, exp: 6'sd0};
      K_ONE_THIRD: operand = '{mant: 18'sd87381, exp: -6'sd1};
      K_INV_SQRT3: operand = '{mant: 18'sd75675, exp: 6'sd0};
      K_INV_720: operand = '{mant: 18'sd93207, exp: -6'sd9};
      K_INV_5040: operand = '{mant: 18'sd106522, exp: -6'sd12};
      default: operand = '{mant: '0, exp: '0};
    endcase
    return operand;
  endfunction

  // coefficient word of a normalised operand, the exponent clamped to its field
  function automatic sid_word_t pack_coef(input sid_dp_mant_t mant,
                                          input logic signed [SHIFT_W:0] exp);
    sid_coef_t word;
    word = '0;
    if (exp < -(SHIFT_W + 1)'(1 << (EXP_W - 1))) begin
      return '0;
    end
    if (exp >= (SHIFT_W + 1)'(1 << (EXP_W - 1))) begin
      word.mant = mant[OPERAND_W-1] ? {1'b1, {(OPERAND_W - 1) {1'b0}}} : {1'b0, {(OPERAND_W - 1) {1'b1}}};
      word.exp  = {1'b0, {(EXP_W - 1) {1'b1}}};
    end else begin
      word.mant = mant;
      word.exp  = exp[EXP_W-1:0];
    end
    return sid_word_t'(word);
  endfunction

  // round an internal value to Q1.15, saturating
  function automatic sid_q15_t round_q15(input sid_wide_t value);
    logic signed [WIDE_W:0] rounded;
    rounded = ($signed({value[WIDE_W-1], value}) + (WIDE_W + 1)'(1 << (FRAC_W - Q15_W))) >>>
        (FRAC_W - Q15_W + 1);
    if (rounded > (WIDE_W + 1)'(32767)) begin
      return 16'sh7fff;
    end else if (rounded < -(WIDE_W + 1)'(32768)) begin
      return -16'sh8000;
    end
    return rounded[Q15_W-1:0];
  endfunction

  // round counts held with COUNT_FRAC_W fraction bits to a signed reference, saturating
  function automatic sid_hyst_ref_t round_counts(input sid_wide_t value);
    logic signed [WIDE_W:0] rounded;
    rounded = ($signed({value[WIDE_W-1], value}) + (WIDE_W + 1)'(1 << (COUNT_FRAC_W - 1))) >>>
        COUNT_FRAC_W;
    if (rounded > (WIDE_W + 1)'((1 << (HYST_REF_W - 1)) - 1)) begin
      return {1'b0, {(HYST_REF_W - 1) {1'b1}}};
    end else if (rounded < -(WIDE_W + 1)'(1 << (HYST_REF_W - 1))) begin
      return {1'b1, {(HYST_REF_W - 1) {1'b0}}};
    end
    return rounded[HYST_REF_W-1:0];
  endfunction

  // round Q2.30 to Q1.15, saturating
  function automatic sid_q15_t round_trig_q15(input sid_trig_t value);
    logic signed [TRIG_W:0] rounded;
    rounded = ($signed({value[TRIG_W-1], value}) + (TRIG_W + 1)'(1 << 14)) >>> 15;
    if (rounded > (TRIG_W + 1)'(32767)) begin
      return 16'sh7fff;
    end else if (rounded < -(TRIG_W + 1)'(32768)) begin
      return -16'sh8000;
    end
    return rounded[Q15_W-1:0];
  endfunction

  // redundant sign bits, from the highest pair of neighbouring bits that differ
  function automatic logic [LEAD_W-1:0] sign_bits(input sid_wide_t value);
    logic [LEAD_W-1:0] count;
    count = LEAD_W'(WIDE_W - 1);
    for (int i = 0; i < WIDE_W - 1; i++) begin
      if (value[i] != value[i+1]) begin
        count = LEAD_W'(WIDE_W - 2 - i);
      end
    end
    return count;
  endfunction

  // placement of a product in the adder window, decoded a stage ahead of the product: a product
  // p lands as {p, 44 zeros} shifted right by right, and it saturates when beyond is set or when
  // one of its neighbouring bit pairs under mask differs
  localparam int RIGHT_W = 7;
  localparam int PAIRS_W = PRODUCT_W - 1;

  typedef struct packed {
    logic beyond;
    logic [RIGHT_W-1:0] right;
    logic [PAIRS_W-1:0] mask;
  } sid_dp_place_t;

  function automatic sid_dp_place_t place_control(input logic signed [SHIFT_W:0] amount);
    sid_dp_place_t placement;
    placement.beyond = amount >= (SHIFT_W + 1)'(WINDOW_W);
    if (amount >= -(SHIFT_W + 1)'(PRODUCT_W)) begin
      placement.right = RIGHT_W'((SHIFT_W + 1)'(WINDOW_W) - amount);
    end else begin
      placement.right = RIGHT_W'(WINDOW_W + PRODUCT_W);
    end
    for (int i = 0; i < PAIRS_W; i++) begin
      placement.mask[i] = amount > (SHIFT_W + 1)'(WINDOW_W - 2 - i) && !placement.beyond;
    end
    return placement;
  endfunction

  function automatic sid_dp_window_t place(input sid_dp_product_t product,
                                           input sid_dp_place_t placement);
    sid_dp_window_t shifted;
    logic [PAIRS_W-1:0] pairs;
    sid_dp_window_t limit;
    shifted = WINDOW_W'($signed({product, {WINDOW_W{1'b0}}}) >>> placement.right);
    pairs = product[PRODUCT_W-1:1] ^ product[PRODUCT_W-2:0];
    limit = product[PRODUCT_W-1] ? {1'b1, {(WINDOW_W - 1) {1'b0}}}
                                 : {1'b0, {(WINDOW_W - 1) {1'b1}}};
    if (placement.beyond) begin
      return product == '0 ? '0 : limit;
    end
    if ((pairs & placement.mask) != '0) begin
      return limit;
    end
    return shifted;
  endfunction

endpackage
