package tb_dp_pkg;
  import sid_pkg::*;
  import sid_ref_pkg::*;

  localparam real TWO_PI = 6.283185307179586;

  // per-axis settings behind the parameter words
  typedef struct {
    sid_prm_words_t prm;
    real gain[CH_PER_AXIS];
    longint offset[CH_PER_AXIS];
    longint full_scale;
  } axis_setup_t;

  // observer fields of a job, apart from the fields that the reference model reads
  typedef struct {
    bit observe;
    bit reseed;
    sid_omega_t omega_obs;
    logic [OBS_AGE_W-1:0] age;
    sid_period_t ontime_obs[NUM_LEGS];
  } obs_fields_t;

  // Stimulus helpers are class methods, so that the coverage simulator calls them instead of
  // copying them into every test.
  class tb_dp_stimulus;

    static function real uniform(real low, real high);
      return low + (high - low) * (real'($urandom) / 4294967296.0);
    endfunction

    static function real log_uniform(real low, real high);
      return low * $exp($ln(high / low) * uniform(0.0, 1.0));
    endfunction

    static function bit chance(real probability);
      return uniform(0.0, 1.0) < probability;
    endfunction

    static function sid_word_t random_word();
      return sid_word_t'($urandom);
    endfunction

    // coefficient with random bits outside its fields
    static function sid_word_t coef_noisy(real value);
      sid_word_t word;
      word = coef_encode(value);
      return word | (random_word() & 32'hC0FC_0000);
    endfunction

    static function sid_word_t q15_noisy(real value);
      return q15_word(value) | (random_word() & 32'hFFFF_0000);
    endfunction

    static function sid_ref_job_t empty_job(int unsigned axis);
      sid_ref_job_t job;
      job = '{default: 0, kind: JOB_CONTROL, law: LAW_PI};
      job.axis = axis;
      return job;
    endfunction

    // channel scaling, mode and PI words of a realistic set
    static function axis_setup_t draw_setup();
      axis_setup_t s;
      int osr;
      real scale;
      sid_prm_mode_t mode;
      real frequency;

      osr = 16 << $urandom_range(4);
      s.full_scale = longint'(osr) * osr * osr / 2;
      for (int c = 0; c < CH_PER_AXIS; c++) begin
        scale = (c == VDC_CH) ? uniform(1.5, 2.5) : uniform(1.25, 2.5);
        s.prm[PRM_GAIN0+c] = coef_noisy(scale / real'(s.full_scale));
        s.gain[c] = coef_value(s.prm[PRM_GAIN0+c]);
        s.offset[c] = longint'($floor(uniform(-0.02, 0.02) * real'(s.full_scale)));
        s.prm[PRM_OFFSET0+c] = (sid_word_t'(s.offset[c]) & 32'h01FF_FFFF) |
            (random_word() & 32'hFE00_0000);
      end

      mode = sid_prm_mode_t'(random_word());
      mode.law = LAW_PI;
      mode.ff_enable = chance(0.75);
      s.prm[PRM_MODE] = sid_word_t'(mode);
      s.prm[PRM_PERIOD] = (random_word() & 32'hFFFF_0000) | 32'($urandom_range(64, 65535));
      s.prm[PRM_TIMER] = random_word();
      s.prm[PRM_VLIMIT] = q15_noisy(uniform(0.45, 0.98));
      s.prm[PRM_KP_D] = coef_noisy(uniform(0.3, 2.5));
      s.prm[PRM_KI_D] = coef_noisy(uniform(0.002, 0.3));
      s.prm[PRM_KP_Q] = coef_noisy(uniform(0.3, 2.5));
      s.prm[PRM_KI_Q] = coef_noisy(uniform(0.002, 0.3));
      s.prm[PRM_KB] = coef_noisy(uniform(0.05, 1.0));
      s.prm[PRM_R] = coef_noisy(uniform(0.005, 0.1));
      s.prm[PRM_LD] = coef_noisy(uniform(0.05, 0.8));
      s.prm[PRM_LQ] = coef_noisy(uniform(0.05, 0.8));
      s.prm[PRM_PSI] = coef_noisy(uniform(0.4, 1.0));
      s.prm[PRM_TS] = coef_noisy(uniform(0.005, 0.1));
      frequency = uniform(100.0, 3000.0);
      s.prm[PRM_WSCALE] = coef_noisy(400.0e6 / frequency);
      s.prm[PRM_VDC_MIN] = q15_noisy(uniform(0.3, 0.45));
      s.prm[PRM_HYST_SCALE_WORD] = coef_noisy(log_uniform(100.0, 60000.0));
      for (int w = PRM_HYST_SCALE_WORD + 1; w < PRM_WORDS; w++) s.prm[w] = random_word();
      return s;
    endfunction

    // machine of a GaN drive: Ld/Ts and Lq/Ts from 17 to 170, Ts of the 5 us class in per unit
    static function axis_setup_t draw_machine(axis_setup_t s);
      real interval;
      real ind_d;
      real ind_q;
      do begin
        interval = log_uniform(0.004, 0.03);
        ind_d = interval * log_uniform(17.0, 170.0);
        ind_q = interval * log_uniform(17.0, 170.0);
      end while (ind_d > 1.5 || ind_q > 1.5 || ind_d < 0.08 || ind_q < 0.08);
      s.prm[PRM_TS] = coef_noisy(interval);
      s.prm[PRM_LD] = coef_noisy(ind_d);
      s.prm[PRM_LQ] = coef_noisy(ind_q);
      s.prm[PRM_R] = coef_noisy(log_uniform(0.004, 0.12));
      s.prm[PRM_PSI] = coef_noisy(uniform(0.3, 1.0));
      return s;
    endfunction

    static function sid_sample_t to_sample(axis_setup_t s, int c, real value);
      real raw;
      raw = $floor(value / s.gain[c] + 0.5) + real'(s.offset[c]);
      raw = clamp(raw, -real'(s.full_scale), real'(s.full_scale) - 1.0);
      return sid_sample_t'(longint'(raw));
    endfunction

    // samples, pairs and speed of one operating point
    static function sid_ref_job_t operating_point(sid_ref_job_t job, axis_setup_t s, real id,
                                                  real iq, real turns, real vdc, real speed_pu);
      real park;
      real out;
      real i_alpha;
      real i_beta;
      real zero;
      park = TWO_PI * turns;
      out = park + TWO_PI * uniform(-0.05, 0.05);
      i_alpha = id * $cos(park) - iq * $sin(park);
      i_beta = id * $sin(park) + iq * $cos(park);
      zero = uniform(-0.05, 0.05);
      job.sample[0] = to_sample(s, 0, i_alpha + zero);
      job.sample[1] = to_sample(s, 1, -0.5 * i_alpha + 0.5 * SQRT3 * i_beta + zero);
      job.sample[2] = to_sample(s, 2, -0.5 * i_alpha - 0.5 * SQRT3 * i_beta + zero);
      job.sample[VDC_CH] = to_sample(s, VDC_CH, vdc);
      job.sin_park = trig_encode($sin(park));
      job.cos_park = trig_encode($cos(park));
      job.sin_out = trig_encode($sin(out));
      job.cos_out = trig_encode($cos(out));
      job.omega = omega_encode(speed_pu / coef_value(s.prm[PRM_WSCALE]));
      return job;
    endfunction

  endclass

endpackage
