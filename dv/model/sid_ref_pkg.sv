package sid_ref_pkg;
  import sid_pkg::*;

  // format constants
  localparam real Q15_SCALE = 32768.0;
  localparam real TRIG_SCALE = 1073741824.0;
  localparam real OMEGA_SCALE = 1099511627776.0;
  localparam real WIDE_SCALE = 67108864.0;
  localparam int COEF_FRAC = 17;
  localparam int COEF_EXP_MIN = -32;
  localparam int COEF_EXP_MAX = 31;
  localparam longint COEF_MANT_MAX = 2 ** (OPERAND_W - 1) - 1;
  localparam longint COEF_MANT_MIN = -(2 ** (OPERAND_W - 1));
  localparam real SQRT3 = 1.7320508075688772;

  // clarke constants of the datapath's table, 17 significant bits
  localparam real CLARKE_TWO_THIRDS = 87381.0 / 131072.0;
  localparam real CLARKE_ONE_THIRD = 87381.0 / 262144.0;
  localparam real CLARKE_INV_SQRT3 = 75675.0 / 131072.0;

  // number helpers

  // The bodies sit in a class: its methods are called, not copied into every caller, which keeps
  // the coverage simulator's build of large testbenches small.
  class sid_ref_number;
    static function real pow2(int n);
      real value;
      value = 1.0;
      if (n >= 0) begin
        repeat (n) value = value * 2.0;
      end else begin
        repeat (-n) value = value / 2.0;
      end
      return value;
    endfunction

    static function sid_word_t coef_encode(real value);
      int exp;
      longint mant;
      real magnitude;
      sid_coef_t coef_word;
      if (value == 0.0) return '0;
      magnitude = (value < 0.0) ? -value : value;
      exp = 0;
      while (magnitude >= pow2(exp) && exp < COEF_EXP_MAX) exp++;
      while (magnitude < pow2(exp - 1) && exp > COEF_EXP_MIN) exp--;
      mant = longint'($floor(value * pow2(COEF_FRAC - exp) + 0.5));
      if (mant > COEF_MANT_MAX || mant < COEF_MANT_MIN) begin
        if (exp < COEF_EXP_MAX) begin
          exp++;
          mant = longint'($floor(value * pow2(COEF_FRAC - exp) + 0.5));
        end
        if (mant > COEF_MANT_MAX) mant = COEF_MANT_MAX;
        if (mant < COEF_MANT_MIN) mant = COEF_MANT_MIN;
      end
      coef_word = '0;
      coef_word.mant = OPERAND_W'(mant);
      coef_word.exp = 6'(exp);
      return sid_word_t'(coef_word);
    endfunction
  endclass

  function automatic real pow2(input int n);
    return sid_ref_number::pow2(n);
  endfunction

  function automatic real clamp(input real value, input real low, input real high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic real abs_real(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // coefficient word, value = mant * 2^(exp - 17)
  function automatic real coef_value(input sid_word_t word);
    sid_coef_t coef_word;
    coef_word = sid_coef_t'(word);
    return real'(coef_word.mant) * pow2(int'(coef_word.exp) - COEF_FRAC);
  endfunction

  function automatic sid_word_t coef_pack(input int mant, input int exp);
    sid_coef_t coef_word;
    coef_word = '0;
    coef_word.mant = OPERAND_W'(mant);
    coef_word.exp = 6'(exp);
    return sid_word_t'(coef_word);
  endfunction

  // nearest coefficient with the widest mantissa
  function automatic sid_word_t coef_encode(input real value);
    return sid_ref_number::coef_encode(value);
  endfunction

  function automatic real q15_value(input sid_q15_t code);
    return real'(code) / Q15_SCALE;
  endfunction

  // round half up and saturate, as the datapath outputs
  function automatic sid_q15_t q15_encode(input real value);
    real scaled;
    scaled = $floor(value * Q15_SCALE + 0.5);
    if (scaled > 32767.0) scaled = 32767.0;
    if (scaled < -32768.0) scaled = -32768.0;
    return sid_q15_t'(int'(scaled));
  endfunction

  // distance in LSB from a real value to a Q1.15 code, the value taken to the code range
  function automatic real q15_error(input real expected, input sid_q15_t seen);
    return abs_real(real'(seen) - clamp(expected * Q15_SCALE, -32768.0, 32767.0));
  endfunction

  function automatic sid_word_t q15_word(input real value);
    return sid_word_t'(q15_encode(value)) & 32'h0000_FFFF;
  endfunction

  function automatic real trig_value(input sid_trig_t code);
    return real'(code) / TRIG_SCALE;
  endfunction

  function automatic sid_trig_t trig_encode(input real value);
    return sid_trig_t'(longint'($floor(value * TRIG_SCALE + 0.5)));
  endfunction

  // electrical speed, turns per cycle
  function automatic real omega_value(input sid_omega_t code);
    return real'(code) / OMEGA_SCALE;
  endfunction

  function automatic sid_omega_t omega_encode(input real turns_per_cycle);
    real scaled;
    scaled = clamp($floor(turns_per_cycle * OMEGA_SCALE + 0.5), -2147483648.0, 2147483647.0);
    return sid_omega_t'(longint'(scaled));
  endfunction

  // 32-bit value with 26 fraction bits
  function automatic real wide_value(input sid_word_t word);
    return real'($signed(word)) / WIDE_SCALE;
  endfunction

  // angle as a fraction of a turn
  function automatic real angle_turns(input sid_angle_t angle);
    return real'(angle) / 4294967296.0;
  endfunction

  // parameter words

  function automatic real prm_q15(input sid_word_t word);
    return q15_value(sid_q15_t'(word[15:0]));
  endfunction

  // filter share of the deadbeat law in PRM_VLIMIT [31:16]
  function automatic real filter_share(input sid_word_t word);
    return real'(word[31:16]) / 65536.0;
  endfunction

  function automatic longint prm_offset(input sid_word_t word);
    return longint'($signed(word[SAMPLE_W-1:0]));
  endfunction

  // job fields as seen at issue
  typedef struct {
    int unsigned axis;
    sid_job_kind_e kind;
    sid_law_e law;
    bit init;
    bit hold;
    sid_sample_t sample[CH_PER_AXIS];
    sid_trig_t sin_park;
    sid_trig_t cos_park;
    sid_trig_t sin_out;
    sid_trig_t cos_out;
    sid_omega_t omega;
    sid_q15_t id_ref;
    sid_q15_t iq_ref;
    bit restart;
    bit coef_bank;
    int unsigned chunk;
    bit prep_active;
    int unsigned ontime[NUM_LEGS];
  } sid_ref_job_t;

  // per-axis state
  typedef struct {
    real integ_d;
    real integ_q;
    real applied_d;
    real applied_q;
    real before_d;
    real before_q;
    longint unsigned jobs;
  } sid_ref_state_t;

  // expected outcome of one job
  typedef struct {
    bit modelled;
    bit vref_valid;
    bit record_valid;
    bit limited;
    bit guarded;
    bit preload;
    bit restarted;
    // channels
    real phase_a;
    real phase_b;
    real phase_c;
    real vdc;
    real vdc_guarded;
    // frames
    real i_alpha;
    real i_beta;
    real id;
    real iq;
    real speed;
    real error_d;
    real error_q;
    real prop_d;
    real prop_q;
    // hysteresis reference: comparator counts and the applied voltage of the last interval
    longint iref_alpha;
    longint iref_beta;
    real iref_alpha_exact;
    real iref_beta_exact;
    real duty[NUM_LEGS];
    // deadbeat sample correction and prediction, per unit
    real share;
    real sample_id;
    real sample_iq;
    real before_in_d;
    real before_in_q;
    real correction_d;
    real correction_q;
    real applied_in_d;
    real applied_in_q;
    real next_id;
    real next_iq;
    // voltages in per unit
    real volt_d;
    real volt_q;
    real volt_d_limited;
    real volt_q_limited;
    // voltages as fractions of the guarded dc link
    real norm_d;
    real norm_q;
    real scale;
    real vd;
    real vq;
    real v_alpha;
    real v_beta;
    // state after the job
    sid_ref_state_t next;
  } sid_ref_result_t;

  // machine parameters of the deadbeat law, per unit
  typedef struct {
    real resistance;
    real ind_d;
    real ind_q;
    real flux;
    real interval;
  } sid_ref_machine_t;

  function automatic sid_ref_machine_t machine_of(sid_prm_words_t prm);
    sid_ref_machine_t m;
    m.resistance = coef_value(prm[PRM_R]);
    m.ind_d = coef_value(prm[PRM_LD]);
    m.ind_q = coef_value(prm[PRM_LQ]);
    m.flux = coef_value(prm[PRM_PSI]);
    m.interval = coef_value(prm[PRM_TS]);
    return m;
  endfunction

  // derived coefficients of one bank, exact values
  typedef struct {
    bit used[COEF_WORDS];
    real value[COEF_WORDS];
    real tolerance[COEF_WORDS];
    real floor[COEF_WORDS];
    real extra[COEF_WORDS];
  } sid_ref_coef_t;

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

  localparam int PRM_HYST_SCALE_WORD = 24;
  localparam longint HYST_REF_MAX = 2 ** (HYST_REF_W - 1) - 1;
  localparam longint HYST_REF_MIN = -(2 ** (HYST_REF_W - 1));

  // reference model of the datapath, all axes
  class sid_ref_model;
    sid_ref_state_t state[NUM_AXES];

    // coefficient banks: the set each was prepared from, and whether it is cleared, ready or
    // part-written
    sid_prm_words_t bank_set[NUM_AXES][2];
    bit bank_valid[NUM_AXES][2];
    bit bank_clear[NUM_AXES][2];
    sid_prm_words_t chunk_set[NUM_AXES];
    int unsigned chunks_done[NUM_AXES];

    function new();
      reset();
    endfunction

    // core reset
    function void reset();
      foreach (state[a]) clear_axis(a);
      foreach (bank_valid[a, b]) begin
        bank_valid[a][b] = 1'b0;
        bank_clear[a][b] = 1'b1;
        bank_set[a][b] = '0;
      end
      foreach (chunks_done[a]) chunks_done[a] = 0;
    endfunction

    function void clear_axis(int unsigned axis);
      state[axis].integ_d = 0.0;
      state[axis].integ_q = 0.0;
      state[axis].applied_d = 0.0;
      state[axis].applied_q = 0.0;
      state[axis].before_d = 0.0;
      state[axis].before_q = 0.0;
      state[axis].jobs = 0;
    endfunction

    // expected outcome without a state change
    function sid_ref_result_t predict(sid_ref_job_t job, sid_prm_words_t prm);
      sid_ref_result_t result;
      result = '{default: 0};
      result.next = state[job.axis];
      if (job.kind == JOB_PREPARE) begin
        result.modelled = 1'b1;
      end else if (job.law == LAW_PI) begin
        result = pi_law(job, prm, state[job.axis]);
      end else if (job.law == LAW_DEADBEAT) begin
        result = deadbeat_law(job, prm, state[job.axis]);
      end else begin
        result = hyst_reference(job, prm, state[job.axis]);
      end
      return result;
    endfunction

    // expected outcome, state updated; prm is the active set, shadow the shadow set
    function sid_ref_result_t run(sid_ref_job_t job, sid_prm_words_t prm,
                                  sid_prm_words_t shadow = '0);
      sid_ref_result_t result;
      result = predict(job, prm);
      if (result.modelled) state[job.axis] = result.next;
      if (job.kind == JOB_PREPARE) prepare_chunk(job, job.prep_active ? prm : shadow);
      return result;
    endfunction

    // a bank is written by the chunks in order and holds its set after the last one
    function void prepare_chunk(sid_ref_job_t job, sid_prm_words_t source);
      if (job.chunk == 0) begin
        chunks_done[job.axis] = 0;
        chunk_set[job.axis] = source;
        bank_valid[job.axis][job.coef_bank] = 1'b0;
        bank_clear[job.axis][job.coef_bank] = 1'b0;
      end
      if (job.chunk == chunks_done[job.axis]) chunks_done[job.axis]++;
      if (job.chunk == PREP_CHUNKS - 1 && chunks_done[job.axis] == PREP_CHUNKS) begin
        bank_set[job.axis][job.coef_bank] = chunk_set[job.axis];
        bank_valid[job.axis][job.coef_bank] = 1'b1;
      end
    endfunction

    // derived coefficients of a parameter set; the remainders and the words built on them use
    // the rounded gains seen in words 2 and 3
    static function sid_ref_coef_t derive(sid_prm_words_t prm, real gain_d_word = 0.0,
                                          real gain_q_word = 0.0);
      sid_ref_coef_t coef;
      sid_ref_machine_t m;
      real gain_d;
      real gain_q;
      real rts_d;
      real rts_q;
      m = machine_of(prm);
      gain_d = m.ind_d / m.interval;
      gain_q = m.ind_q / m.interval;
      if (gain_d_word == 0.0) gain_d_word = coef_value(coef_encode(gain_d));
      if (gain_q_word == 0.0) gain_q_word = coef_value(coef_encode(gain_q));
      rts_d = m.resistance * m.interval / m.ind_d;
      rts_q = m.resistance * m.interval / m.ind_q;
      foreach (coef.used[w]) begin
        coef.used[w] = 1'b1;
        coef.value[w] = 0.0;
        coef.tolerance[w] = pow2(-16);
        coef.floor[w] = (w >= COEF_KA_D && w <= COEF_KPSI) ? pow2(-20) : pow2(-24);
        coef.extra[w] = 0.0;
      end
      coef.value[COEF_TS_LD] = m.interval / m.ind_d;
      coef.value[COEF_TS_LQ] = m.interval / m.ind_q;
      coef.value[COEF_GD_HI] = gain_d;
      coef.value[COEF_GQ_HI] = gain_q;
      coef.floor[COEF_GD_HI] = 0.0;
      coef.floor[COEF_GQ_HI] = 0.0;
      coef.value[COEF_GD_LO] = gain_d - gain_d_word;
      coef.value[COEF_GQ_LO] = gain_q - gain_q_word;
      coef.value[COEF_RTS_LD] = rts_d;
      coef.value[COEF_RTS_LQ] = rts_q;
      coef.value[COEF_KA_D] = m.resistance * (2.0 - rts_d) - (gain_d - gain_d_word);
      coef.value[COEF_KA_Q] = m.resistance * (2.0 - rts_q) - (gain_q - gain_q_word);
      coef.extra[COEF_KA_D] = pow2(-20) * gain_d;
      coef.extra[COEF_KA_Q] = pow2(-20) * gain_q;
      coef.value[COEF_KB_D] = -m.ind_q * (2.0 - rts_d - rts_q);
      coef.value[COEF_KB_Q] = m.ind_d * (2.0 - rts_d - rts_q);
      coef.value[COEF_KPSI] = m.flux * (2.0 - rts_q);
      coef.value[COEF_INV_INTERVAL] = 1.0 / interval_cycles(prm);
      coef.value[COEF_INV_TS] = 1.0 / m.interval;
      coef.value[COEF_PSI_RTS_LQ] = m.flux * rts_q;
      coef.floor[COEF_PSI_RTS_LQ] = pow2(-22);
      return coef;
    endfunction

    // sample interval in cycles from the carrier period and the sample mode
    static function real interval_cycles(sid_prm_words_t prm);
      sid_prm_mode_t mode;
      real period;
      mode = sid_prm_mode_t'(prm[PRM_MODE]);
      period = real'(prm[PRM_PERIOD][PERIOD_W-1:0]);
      case (mode.sample_mode)
        SMP_BOTH: return period;
        SMP_QUAD: return period / 2.0;
        default: return 2.0 * period;
      endcase
    endfunction

    // the ranges inside which the preparation program keeps its accuracy
    static function bit prepare_in_range(sid_prm_words_t prm);
      sid_ref_machine_t m;
      m = machine_of(prm);
      return m.interval >= pow2(-9) && m.interval < 2.0 && m.ind_d / m.interval >= 0.5 &&
          m.ind_d / m.interval < 512.0 && m.ind_q / m.interval >= 0.5 &&
          m.ind_q / m.interval < 512.0 && m.resistance >= 0.0 && m.resistance < 8.0 &&
          m.flux >= 0.0 && m.flux < 8.0 && prm[PRM_PERIOD][PERIOD_W-1:0] >= 64 &&
          m.ind_d < 16.0 && m.ind_q < 16.0 && m.resistance * m.interval / m.ind_d < 8.0 &&
          m.resistance * m.interval / m.ind_q < 8.0;
    endfunction

    // channel scaling and guard
    static function void channels(sid_ref_job_t job, sid_prm_words_t prm,
                                  ref sid_ref_result_t result);
      real x[CH_PER_AXIS];
      real vdc_min;
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        x[c] = coef_value(prm[PRM_GAIN0+c]) *
            real'(longint'(job.sample[c]) - prm_offset(prm[PRM_OFFSET0+c]));
      end
      result.phase_a = x[0];
      result.phase_b = x[1];
      result.phase_c = x[2];
      result.vdc = x[VDC_CH];
      vdc_min = prm_q15(prm[PRM_VDC_MIN]);
      result.guarded = result.vdc < vdc_min;
      result.vdc_guarded = result.guarded ? vdc_min : result.vdc;
    endfunction

    // clarke and park
    static function void currents(sid_ref_job_t job, ref sid_ref_result_t result);
      real sin_p;
      real cos_p;
      result.i_alpha = CLARKE_TWO_THIRDS * result.phase_a -
          CLARKE_ONE_THIRD * (result.phase_b + result.phase_c);
      result.i_beta = CLARKE_INV_SQRT3 * (result.phase_b - result.phase_c);
      sin_p = trig_value(job.sin_park);
      cos_p = trig_value(job.cos_park);
      result.id = result.i_alpha * cos_p + result.i_beta * sin_p;
      result.iq = result.i_beta * cos_p - result.i_alpha * sin_p;
    endfunction

    // circular limit and inverse park
    static function void limit_and_rotate(sid_ref_job_t job, sid_prm_words_t prm,
                                          ref sid_ref_result_t result);
      real radius;
      real magnitude;
      real sin_o;
      real cos_o;
      result.norm_d = result.volt_d / result.vdc_guarded;
      result.norm_q = result.volt_q / result.vdc_guarded;
      radius = prm_q15(prm[PRM_VLIMIT]);
      magnitude = $sqrt(result.norm_d * result.norm_d + result.norm_q * result.norm_q);
      result.scale = 1.0;
      if (magnitude > 0.0 && radius / magnitude < 1.0) result.scale = radius / magnitude;
      result.limited = result.scale < 1.0;
      result.vd = result.scale * result.norm_d;
      result.vq = result.scale * result.norm_q;
      result.volt_d_limited = result.scale * result.volt_d;
      result.volt_q_limited = result.scale * result.volt_q;
      sin_o = trig_value(job.sin_out);
      cos_o = trig_value(job.cos_out);
      result.v_alpha = result.vd * cos_o - result.vq * sin_o;
      result.v_beta = result.vd * sin_o + result.vq * cos_o;
    endfunction

    // a restart job starts from rest
    static function sid_ref_state_t restarted(sid_ref_job_t job, sid_ref_state_t current);
      sid_ref_state_t s;
      s = current;
      if (job.restart) begin
        s.integ_d = 0.0;
        s.integ_q = 0.0;
        s.applied_d = 0.0;
        s.applied_q = 0.0;
        s.before_d = 0.0;
        s.before_q = 0.0;
      end
      return s;
    endfunction

    // pi law with back-calculation
    static function sid_ref_result_t pi_law(sid_ref_job_t job, sid_prm_words_t prm,
                                            sid_ref_state_t previous);
      sid_ref_result_t result;
      sid_ref_state_t current;
      sid_prm_mode_t mode;
      real integ_d;
      real integ_q;
      real back_gain;
      result = '{default: 0};
      result.modelled = 1'b1;
      result.record_valid = 1'b1;
      result.vref_valid = !job.hold;
      result.restarted = job.restart;
      result.preload = job.hold || (job.init && !job.restart);
      current = restarted(job, previous);
      mode = sid_prm_mode_t'(prm[PRM_MODE]);

      channels(job, prm, result);
      currents(job, result);

      // proportional and feedforward
      result.speed = mode.ff_enable ? coef_value(prm[PRM_WSCALE]) * omega_value(job.omega) : 0.0;
      result.error_d = q15_value(job.id_ref) - result.id;
      result.error_q = q15_value(job.iq_ref) - result.iq;
      result.prop_d = coef_value(prm[PRM_KP_D]) * result.error_d -
          result.speed * coef_value(prm[PRM_LQ]) * result.iq;
      result.prop_q = coef_value(prm[PRM_KP_Q]) * result.error_q +
          result.speed * (coef_value(prm[PRM_LD]) * result.id + coef_value(prm[PRM_PSI]));

      // preload
      integ_d = current.integ_d;
      integ_q = current.integ_q;
      if (result.preload) begin
        integ_d = current.applied_d - result.prop_d;
        integ_q = current.applied_q - result.prop_q;
      end

      // unlimited voltage
      result.volt_d = result.prop_d + integ_d;
      result.volt_q = result.prop_q + integ_q;

      limit_and_rotate(job, prm, result);

      // integrators and last voltage
      result.next = current;
      result.next.integ_d = integ_d;
      result.next.integ_q = integ_q;
      if (!job.hold) begin
        back_gain = coef_value(prm[PRM_KB]);
        result.next.integ_d = integ_d + coef_value(prm[PRM_KI_D]) * result.error_d +
            back_gain * (result.volt_d_limited - result.volt_d);
        result.next.integ_q = integ_q + coef_value(prm[PRM_KI_Q]) * result.error_q +
            back_gain * (result.volt_q_limited - result.volt_q);
        result.next.before_d = current.applied_d;
        result.next.before_q = current.applied_q;
        result.next.applied_d = result.volt_d_limited;
        result.next.applied_q = result.volt_q_limited;
      end
      result.next.jobs = previous.jobs + 1;
      return result;
    endfunction

    // deadbeat law with one-step delay compensation
    static function sid_ref_result_t deadbeat_law(sid_ref_job_t job, sid_prm_words_t prm,
                                                  sid_ref_state_t previous);
      sid_ref_result_t result;
      sid_ref_state_t current;
      sid_ref_machine_t m;
      real w;
      result = '{default: 0};
      result.modelled = 1'b1;
      result.record_valid = 1'b1;
      result.vref_valid = !job.hold;
      result.restarted = job.restart;
      current = restarted(job, previous);
      m = machine_of(prm);

      channels(job, prm, result);
      currents(job, result);

      // speed is used whatever ff_enable says
      w = coef_value(prm[PRM_WSCALE]) * omega_value(job.omega);
      result.speed = w;

      // sample correction: the filter moves each sample by the share of the slope change at
      // its carrier point; the reported currents are the corrected ones
      result.share = filter_share(prm[PRM_VLIMIT]);
      result.sample_id = result.id;
      result.sample_iq = result.iq;
      result.before_in_d = current.before_d;
      result.before_in_q = current.before_q;
      result.correction_d = result.share * (m.interval / m.ind_d) *
          (current.applied_d - current.before_d);
      result.correction_q = result.share * (m.interval / m.ind_q) *
          (current.applied_q - current.before_q);
      result.id = result.sample_id - result.correction_d;
      result.iq = result.sample_iq - result.correction_q;
      result.error_d = q15_value(job.id_ref) - result.id;
      result.error_q = q15_value(job.iq_ref) - result.iq;

      // currents at the next sample under the voltage applied now
      result.applied_in_d = current.applied_d;
      result.applied_in_q = current.applied_q;
      result.next_id = result.id + (m.interval / m.ind_d) *
          (current.applied_d - m.resistance * result.id + w * m.ind_q * result.iq);
      result.next_iq = result.iq + (m.interval / m.ind_q) *
          (current.applied_q - m.resistance * result.iq - w * m.ind_d * result.id - w * m.flux);

      // voltage that reaches the reference one sample later
      result.volt_d = m.resistance * result.next_id - w * m.ind_q * result.next_iq +
          (m.ind_d / m.interval) * (q15_value(job.id_ref) - result.next_id);
      result.volt_q = m.resistance * result.next_iq + w * m.ind_d * result.next_id +
          w * m.flux + (m.ind_q / m.interval) * (q15_value(job.iq_ref) - result.next_iq);

      limit_and_rotate(job, prm, result);

      result.next = current;
      if (!job.hold) begin
        result.next.before_d = current.applied_d;
        result.next.before_q = current.applied_q;
        result.next.applied_d = result.volt_d_limited;
        result.next.applied_q = result.volt_q_limited;
      end
      result.next.jobs = previous.jobs + 1;
      return result;
    endfunction

    // references of the hysteresis path, measured voltage and hold voltage
    static function sid_ref_result_t hyst_reference(sid_ref_job_t job, sid_prm_words_t prm,
                                                    sid_ref_state_t previous);
      sid_ref_result_t result;
      sid_ref_state_t current;
      sid_ref_machine_t m;
      real ref_alpha;
      real ref_beta;
      real scale;
      real sin_o;
      real cos_o;
      real sin_p;
      real cos_p;
      real cycles;
      real measured_alpha;
      real measured_beta;
      real measured_d;
      real measured_q;
      real w;
      result = '{default: 0};
      result.modelled = 1'b1;
      result.record_valid = 1'b1;
      result.vref_valid = !job.hold;
      result.restarted = job.restart;
      current = restarted(job, previous);
      m = machine_of(prm);

      channels(job, prm, result);
      currents(job, result);

      // references in comparator counts
      sin_o = trig_value(job.sin_out);
      cos_o = trig_value(job.cos_out);
      ref_alpha = q15_value(job.id_ref) * cos_o - q15_value(job.iq_ref) * sin_o;
      ref_beta = q15_value(job.id_ref) * sin_o + q15_value(job.iq_ref) * cos_o;
      scale = coef_value(prm[PRM_HYST_SCALE_WORD]);
      result.iref_alpha_exact = scale * ref_alpha;
      result.iref_beta_exact = scale * ref_beta;
      result.iref_alpha = hyst_count(result.iref_alpha_exact);
      result.iref_beta = hyst_count(result.iref_beta_exact);

      // duties, clarke and park of the measured voltage
      cycles = interval_cycles(prm);
      for (int k = 0; k < NUM_LEGS; k++) result.duty[k] = real'(job.ontime[k]) / cycles;
      measured_alpha = CLARKE_TWO_THIRDS * result.duty[0] -
          CLARKE_ONE_THIRD * (result.duty[1] + result.duty[2]);
      measured_beta = CLARKE_INV_SQRT3 * (result.duty[1] - result.duty[2]);
      sin_p = trig_value(job.sin_park);
      cos_p = trig_value(job.cos_park);
      measured_d = measured_alpha * cos_p + measured_beta * sin_p;
      measured_q = measured_beta * cos_p - measured_alpha * sin_p;

      // hold voltage, the steady voltage at the present currents, limited like a PI voltage;
      // the reported voltage stays the measured one
      w = coef_value(prm[PRM_WSCALE]) * omega_value(job.omega);
      result.speed = w;
      result.volt_d = m.resistance * result.id - w * m.ind_q * result.iq;
      result.volt_q = m.resistance * result.iq + w * m.ind_d * result.id + w * m.flux;
      limit_and_rotate(job, prm, result);
      result.vd = measured_d;
      result.vq = measured_q;

      // the measured voltage in per unit is the slope before a changeover
      result.next = current;
      if (!job.hold) begin
        result.next.before_d = result.vdc_guarded * measured_d;
        result.next.before_q = result.vdc_guarded * measured_q;
        result.next.applied_d = result.volt_d_limited;
        result.next.applied_q = result.volt_q_limited;
      end
      result.next.jobs = previous.jobs + 1;
      return result;
    endfunction

    // round half up, saturated to the reference width
    static function longint hyst_count(real value);
      real rounded;
      rounded = $floor(value + 0.5);
      if (rounded > real'(HYST_REF_MAX)) return HYST_REF_MAX;
      if (rounded < real'(HYST_REF_MIN)) return HYST_REF_MIN;
      return longint'(rounded);
    endfunction

  endclass

endpackage
