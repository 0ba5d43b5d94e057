package sid_obs_ref_pkg;
  import sid_pkg::*;
  import sid_ref_pkg::*;

  localparam real OBS_PI = 3.14159265358979323846;
  localparam real OBS_TURN = 4294967296.0;

  typedef struct {real i_hat_a, i_hat_b, e_hat_a, e_hat_b, i_prev_a, i_prev_b;} obs_state_t;

  typedef struct {real ts, r, ld, lq, w_scale, g1, g2, share, inv_n;} obs_param_t;

  typedef struct {
    real i_alpha, i_beta;
    real v_link;
    real ontime0, ontime1, ontime2;
    real omega_obs;
    real sin_park, cos_park;
    real u_d, u_q, p_d, p_q;
    bit restart, reseed, correct;
  } obs_input_t;

  // series of the rotation, as the datapath evaluates it
  function automatic real obs_series_sin(input real phi);
    real p2;
    p2 = phi * phi;
    return phi * (1.0 - p2 / 6.0 * (1.0 - p2 / 20.0 * (1.0 - p2 / 42.0)));
  endfunction

  function automatic real obs_series_cos(input real phi);
    real p2;
    p2 = phi * phi;
    return 1.0 - p2 / 2.0 * (1.0 - p2 / 12.0 * (1.0 - p2 / 30.0));
  endfunction

  // turn of the quarter in the positive direction, J(x, y) = (-y, x)
  function automatic void obs_quarter(input real x, input real y, output real jx, output real jy);
    jx = -y;
    jy = x;
  endfunction

  // observer arithmetic of one job in double precision
  function automatic obs_state_t obs_job(obs_state_t st, obs_param_t p, obs_input_t in);
    obs_state_t next;
    real ts_ld;
    real ts_lq;
    real rts_ld;
    real saliency;
    real u_d;
    real u_q;
    real p_d;
    real p_q;
    real step_d;
    real step_q;
    real i_a;
    real i_b;
    real d0;
    real d1;
    real d2;
    real v_a;
    real v_b;
    real phi;
    real magnitude;
    real sign;
    real j_a;
    real j_b;
    real pred_a;
    real pred_b;
    real innov_a;
    real innov_b;
    real rot_s;
    real rot_c;

    ts_ld = p.ts / p.ld;
    ts_lq = p.ts / p.lq;
    rts_ld = p.r * p.ts / p.ld;
    saliency = (p.ld - p.lq) / p.ld;

    // a restart job reads the voltages as zero
    u_d = in.restart ? 0.0 : in.u_d;
    u_q = in.restart ? 0.0 : in.u_q;
    p_d = in.restart ? 0.0 : in.p_d;
    p_q = in.restart ? 0.0 : in.p_q;

    // measured current
    i_a = in.i_alpha;
    i_b = in.i_beta;
    if (in.correct) begin
      step_d = p.share * ts_ld * (u_d - p_d);
      step_q = p.share * ts_lq * (u_q - p_q);
      i_a = i_a - (step_d * in.cos_park - step_q * in.sin_park);
      i_b = i_b - (step_d * in.sin_park + step_q * in.cos_park);
    end

    if (in.restart) begin
      next.i_hat_a  = i_a;
      next.i_hat_b  = i_b;
      next.i_prev_a = i_a;
      next.i_prev_b = i_b;
      next.e_hat_a  = 0.0;
      next.e_hat_b  = 0.0;
      return next;
    end

    next = st;
    if (in.reseed) begin
      magnitude = $sqrt(st.e_hat_a * st.e_hat_a + st.e_hat_b * st.e_hat_b);
      sign = (in.omega_obs < 0.0) ? -1.0 : 1.0;
      next.e_hat_a = -magnitude * sign * in.sin_park;
      next.e_hat_b = magnitude * sign * in.cos_park;
    end

    // voltage of the interval
    d0  = in.ontime0 * p.inv_n;
    d1  = in.ontime1 * p.inv_n;
    d2  = in.ontime2 * p.inv_n;
    v_a = in.v_link * (CLARKE_TWO_THIRDS * d0 - CLARKE_ONE_THIRD * (d1 + d2));
    v_b = in.v_link * CLARKE_INV_SQRT3 * (d1 - d2);

    // speed as an angle per interval
    phi = p.w_scale * p.ts * in.omega_obs;

    // prediction
    obs_quarter(next.i_prev_a, next.i_prev_b, j_a, j_b);
    pred_a = next.i_hat_a + ts_ld * (v_a - next.e_hat_a) - rts_ld * next.i_hat_a +
        phi * saliency * j_a;
    pred_b = next.i_hat_b + ts_ld * (v_b - next.e_hat_b) - rts_ld * next.i_hat_b +
        phi * saliency * j_b;

    // correction
    innov_a = i_a - pred_a;
    innov_b = i_b - pred_b;
    rot_s = obs_series_sin(phi);
    rot_c = obs_series_cos(phi);
    next.i_hat_a = pred_a + p.g1 * innov_a;
    next.i_hat_b = pred_b + p.g1 * innov_b;
    j_a = next.e_hat_a * rot_c - next.e_hat_b * rot_s;
    j_b = next.e_hat_a * rot_s + next.e_hat_b * rot_c;
    next.e_hat_a = j_a - p.g2 * innov_a;
    next.e_hat_b = j_b - p.g2 * innov_b;

    next.i_prev_a = i_a;
    next.i_prev_b = i_b;
    return next;
  endfunction

  // EMF of the job's entry: e_hat of the state after the job turned back by phi / 2, first order
  function automatic void obs_entry(input obs_state_t st, input obs_param_t p, input obs_input_t in,
                                    output real e_a, output real e_b);
    real half;
    half = p.w_scale * p.ts * in.omega_obs / 2.0;
    e_a  = st.e_hat_a + half * st.e_hat_b;
    e_b  = st.e_hat_b - half * st.e_hat_a;
  endfunction

  // parameters of a job from its active set, in the datapath's own formats
  function automatic obs_param_t obs_param_of(sid_prm_words_t prm);
    obs_param_t p;
    p.ts = coef_value(prm[PRM_TS]);
    p.r = coef_value(prm[PRM_R]);
    p.ld = coef_value(prm[PRM_LD]);
    p.lq = coef_value(prm[PRM_LQ]);
    p.w_scale = coef_value(prm[PRM_WSCALE]);
    p.g1 = coef_value(prm[PRM_OBS_G1]);
    p.g2 = coef_value(prm[PRM_OBS_G2]);
    p.share = filter_share(prm[PRM_VLIMIT]);
    p.inv_n = 1.0 / sid_ref_model::interval_cycles(prm);
    return p;
  endfunction

  // rotor angle in turns [0, 1) from the back EMF, which leads the d axis by a quarter turn in the
  // direction of rotation
  function automatic real obs_emf_angle(input real e_a, input real e_b, input bit negative);
    real turns;
    turns = $atan2(e_b, e_a) / (2.0 * OBS_PI) + (negative ? 0.25 : -0.25);
    return turns - $floor(turns);
  endfunction

  // G1 for a double error pole z: det = (1 - G1)(1 - R Ts/Ld) = z^2
  function automatic real obs_gain_g1(input real z, input real ts_ld, input real rts_ld);
    return 1.0 - z * z / (1.0 - rts_ld);
  endfunction

  // G2 for a double error pole z: trace = 2 z gives G2 = (1 - z)^2 / (Ts/Ld)
  function automatic real obs_gain_g2(input real z, input real ts_ld);
    return (1.0 - z) * (1.0 - z) / ts_ld;
  endfunction

  // KP word of the tracking loop with a double pole exp(-1/updates): KP = 1 - z^2
  function automatic sid_word_t obs_track_kp(input real updates);
    real z;
    z = $exp(-1.0 / updates);
    return obs_track_word(1.0 - z * z);
  endfunction

  // KI word for the same pole and an update every `cycles`: KI = (1 - z)^2 x 2^8 / cycles
  function automatic sid_word_t obs_track_ki(input real updates, input real cycles);
    real z;
    z = $exp(-1.0 / updates);
    return obs_track_word((1.0 - z) * (1.0 - z) * 256.0 / cycles);
  endfunction

  // gain as MANT / 2^(16 + SHIFT) with the largest shift that keeps MANT within 16 bits
  function automatic sid_word_t obs_track_word(input real gain);
    longint mant;
    for (int shift = 31; shift >= 0; shift--) begin
      mant = longint'($floor(gain * pow2(16 + shift) + 0.5));
      if (mant <= 65535) return sid_word_t'((longint'(shift) << 16) | mant);
    end
    return sid_word_t'(65535);
  endfunction

  function automatic real obs_track_gain(input sid_word_t word);
    return real'(word[15:0]) / pow2(16 + int'(word[20:16]));
  endfunction

endpackage
