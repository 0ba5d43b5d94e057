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

  function automatic real pow2(input int n);
    real value;
    value = 1.0;
    if (n >= 0) begin
      repeat (n) value = value * 2.0;
    end else begin
      repeat (-n) value = value / 2.0;
    end
    return value;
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
    int exp;
    longint mant;
    real magnitude;
    if (value == 0.0) return coef_pack(0, 0);
    magnitude = abs_real(value);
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
    return coef_pack(int'(mant), exp);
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
  } sid_ref_job_t;

  // per-axis state
  typedef struct {
    real integ_d;
    real integ_q;
    real applied_d;
    real applied_q;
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

  // reference model of the datapath, all axes
  class sid_ref_model;
    sid_ref_state_t state[NUM_AXES];

    function new();
      reset();
    endfunction

    // core reset
    function void reset();
      foreach (state[a]) clear_axis(a);
    endfunction

    function void clear_axis(int unsigned axis);
      state[axis].integ_d = 0.0;
      state[axis].integ_q = 0.0;
      state[axis].applied_d = 0.0;
      state[axis].applied_q = 0.0;
      state[axis].jobs = 0;
    endfunction

    // expected outcome without a state change; other laws than PI leave modelled low
    function sid_ref_result_t predict(sid_ref_job_t job, sid_prm_words_t prm);
      sid_ref_result_t result;
      result = '{default: 0};
      result.next = state[job.axis];
      if (job.kind == JOB_PREPARE) begin
        result.modelled = 1'b1;
      end else if (job.law == LAW_PI) begin
        result = pi_law(job, prm, state[job.axis]);
      end
      return result;
    endfunction

    // expected outcome, state updated
    function sid_ref_result_t run(sid_ref_job_t job, sid_prm_words_t prm);
      sid_ref_result_t result;
      result = predict(job, prm);
      if (result.modelled) state[job.axis] = result.next;
      return result;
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

    // pi law with back-calculation
    static function sid_ref_result_t pi_law(sid_ref_job_t job, sid_prm_words_t prm,
                                            sid_ref_state_t current);
      sid_ref_result_t result;
      sid_prm_mode_t mode;
      real integ_d;
      real integ_q;
      real back_gain;
      result = '{default: 0};
      result.modelled = 1'b1;
      result.record_valid = 1'b1;
      result.vref_valid = !job.hold;
      result.preload = job.init || job.hold;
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
        result.next.applied_d = result.volt_d_limited;
        result.next.applied_q = result.volt_q_limited;
      end
      result.next.jobs = current.jobs + 1;
      return result;
    endfunction

  endclass

endpackage
