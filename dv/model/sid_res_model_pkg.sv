package sid_res_model_pkg;
  import sid_pkg::*;

  localparam real RES_TURN = 4294967296.0;
  localparam real RES_PI = 3.14159265358979323846;
  localparam longint RES_DT_MAX = (longint'(1) << 24) - 1;
  localparam longint RES_OMEGA_MAX = (longint'(1) << 31) - 1;
  localparam longint RES_UPDATES_MAX = 65535;
  localparam int RES_AGE_MAX = 65535;

  // agreement with the double-precision evaluation: 2 LSB of 2^-16 turn and of 2^-32 turn per cycle
  localparam real RES_ANGLE_TOL = 2.0 * 65536.0;
  localparam real RES_SPEED_TOL = 2.0 * 256.0;

  // per-resolver words
  typedef struct {
    longint kp_mant;
    int kp_shift;
    longint ki_mant;
    int ki_shift;
    longint mag_min;
    longint mag_max;
    longint dc_limit;
    bit rail_check;
    longint err_limit;
    int valid_count;
    longint acq_limit;
    longint speed_max;
  } res_cfg_t;

  // tracking and acquisition state of one resolver
  typedef struct {
    bit init;
    bit valid;
    int run;
    longint updates;
    longint theta;
    longint omega;
    bit has_stamp;
    longint last_stamp;
    bit pos_ready;
    longint pos_sin;
    longint pos_cos;
  } res_state_t;

  // one demodulated sample as the bank hands it over
  typedef struct {
    longint data_sin;
    longint data_cos;
    bit negative;
    bit settled;
    bit [1:0] rail;
    longint stamp;
  } res_sample_t;

  typedef struct {
    bit update;
    bit init;
    real psi;
    real mag;
    longint dt;
    longint theta_p;
    real error;
    real theta;
    real omega;
    bit [RES_FAULT_W-1:0] bits;
    bit dc_checked;
    longint dc_sin;
    longint dc_cos;
    bit valid_before;
    bit valid;
    longint updates;
    bit uncertain;
    string reason;
  } res_result_t;

  function automatic res_cfg_t res_cfg_unpack(
      input sid_word_t kp, input sid_word_t ki, input sid_word_t mag, input sid_word_t dc,
      input sid_word_t track, input sid_word_t acq, input sid_word_t speed);
    res_cfg_t cfg;
    cfg.kp_mant = longint'(kp[15:0]);
    cfg.kp_shift = int'(kp[20:16]);
    cfg.ki_mant = longint'(ki[15:0]);
    cfg.ki_shift = int'(ki[20:16]);
    cfg.mag_min = longint'(mag[15:0]);
    cfg.mag_max = longint'(mag[31:16]);
    cfg.dc_limit = longint'(dc[15:0]);
    cfg.rail_check = dc[RES_DC_RAIL_CHECK];
    cfg.err_limit = longint'(track[15:0]);
    cfg.valid_count = int'(track[23:16]);
    cfg.acq_limit = longint'(acq[15:0]);
    cfg.speed_max = longint'(speed);
    return cfg;
  endfunction

  // angle arithmetic on reals holding 2^-32 turn units
  function automatic real res_wrap(input real value);
    return value - RES_TURN * $floor(value / RES_TURN);
  endfunction

  function automatic real res_signed(input real value);
    real wrapped;
    wrapped = res_wrap(value);
    return (wrapped >= RES_TURN / 2.0) ? wrapped - RES_TURN : wrapped;
  endfunction

  function automatic real res_abs(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic longint res_floor_shift(input longint value, input int shift);
    return value >>> shift;
  endfunction

  function automatic real res_psi(input longint s, input longint c);
    real turns;
    turns = $atan2(real'(s), real'(c)) / (2.0 * RES_PI);
    return res_wrap(turns * RES_TURN);
  endfunction

  function automatic real res_mag(input longint s, input longint c);
    return $sqrt(real'(s) * real'(s) + real'(c) * real'(c));
  endfunction

  // a decision against a threshold that the tolerance of the value can turn
  function automatic bit res_below(input real value, input real tolerance, input real threshold,
                                   inout bit uncertain);
    if ((value - tolerance < threshold) != (value + tolerance < threshold)) uncertain = 1'b1;
    return value < threshold;
  endfunction

  // restart of the acquisition after a fault
  function automatic void res_restart(inout res_state_t state);
    state.init = 1'b1;
    state.valid = 1'b0;
    state.run = 0;
    state.updates = 0;
  endfunction

  // turn-on and core reset: no update yet, no positive peak to pair
  function automatic void res_turn_on(inout res_state_t state);
    res_restart(state);
    state.theta = 0;
    state.omega = 0;
    state.has_stamp = 1'b0;
    state.last_stamp = 0;
    state.pos_ready = 1'b0;
    state.pos_sin = 0;
    state.pos_cos = 0;
  endfunction

  // take the tracking state the unit handed over, so that each update is judged on its own
  function automatic void res_take_state(inout res_state_t state, input sid_angle_t theta,
                                         input sid_omega_t omega);
    state.theta = longint'(theta);
    state.omega = longint'(omega);
  endfunction

  function automatic res_result_t res_step(inout res_state_t state, input res_sample_t sample,
                                           input res_cfg_t cfg);
    res_result_t result;
    longint s;
    longint c;
    longint vc;
    real abs_error;
    real mag_tolerance;
    bit good;
    bit mag_ok;
    bit error_ok;
    bit valid_next;

    result.update = 1'b0;
    result.init = 1'b0;
    result.psi = 0.0;
    result.mag = 0.0;
    result.dt = 0;
    result.theta_p = 0;
    result.error = 0.0;
    result.theta = 0.0;
    result.omega = 0.0;
    result.bits = '0;
    result.dc_checked = 1'b0;
    result.dc_sin = 0;
    result.dc_cos = 0;
    result.uncertain = 1'b0;
    result.reason = "";
    result.update = sample.settled;
    result.valid_before = state.valid;
    result.valid = state.valid;
    result.updates = state.updates;

    // skip: nothing moves, the last used stamp stays
    if (!sample.settled) begin
      state.pos_ready = 1'b0;
      return result;
    end

    // demodulation sign
    s = sample.negative ? -sample.data_sin : sample.data_sin;
    c = sample.negative ? -sample.data_cos : sample.data_cos;

    // vectoring
    result.psi = res_psi(s, c);
    result.mag = res_mag(s, c);
    if (result.mag < 16.0) begin
      result.uncertain = 1'b1;
      result.reason = "magnitude below 16, angle undefined";
    end

    // prediction, error and correction
    result.dt = state.has_stamp ? sample.stamp - state.last_stamp : 0;
    if (result.dt > RES_DT_MAX) result.dt = RES_DT_MAX;
    result.init = state.init;
    if (state.init) begin
      result.theta_p = 0;
      result.error   = 0.0;
      result.theta   = result.psi;
      result.omega   = 0.0;
    end else begin
      result.theta_p = (state.theta + res_floor_shift(state.omega * result.dt, 8)) & 64'hFFFF_FFFF;
      result.error   = res_signed(result.psi - real'(result.theta_p));
      if (res_abs(result.error) > RES_TURN / 2.0 - RES_ANGLE_TOL) begin
        result.uncertain = 1'b1;
        result.reason = "error at half a turn";
      end
      result.theta = res_wrap(
          real'(result.theta_p) + result.error * real'(cfg.kp_mant) / (2.0 ** (16 + cfg.kp_shift)));
      result.omega = real'(state.omega) +
          result.error * real'(cfg.ki_mant) / (2.0 ** (16 + cfg.ki_shift));
      if (result.omega > real'(RES_OMEGA_MAX)) result.omega = real'(RES_OMEGA_MAX);
      if (result.omega < -real'(RES_OMEGA_MAX)) result.omega = -real'(RES_OMEGA_MAX);
    end
    abs_error = res_abs(result.error);

    // magnitude window, floor(M / 2^8) against MAG_MIN and MAG_MAX
    mag_tolerance = result.mag / 4096.0 + 4.0;
    mag_ok = 1'b1;
    if (cfg.mag_min != 0 && res_below(
            result.mag, mag_tolerance, 256.0 * real'(cfg.mag_min), result.uncertain
        )) begin
      result.bits[RES_FAULT_MAG_LOW] = 1'b1;
      mag_ok = 1'b0;
    end
    if (cfg.mag_max != 0 && !res_below(
            result.mag, mag_tolerance, 256.0 * real'(cfg.mag_max + 1), result.uncertain
        )) begin
      result.bits[RES_FAULT_MAG_HIGH] = 1'b1;
      mag_ok = 1'b0;
    end

    // tracking error; a limit of 0 takes the error out of a good update
    if (cfg.err_limit == 0) begin
      error_ok = 1'b1;
    end else begin
      error_ok = res_below(
          abs_error,
          state.init ? 0.0 : RES_ANGLE_TOL,
          real'(cfg.err_limit) * 65536.0,
          result.uncertain
      );
    end
    if (state.valid && cfg.err_limit != 0 && !error_ok) result.bits[RES_FAULT_TRACK] = 1'b1;

    // rail
    if (cfg.rail_check && sample.rail != 2'b00) result.bits[RES_FAULT_RAIL] = 1'b1;

    // DC level of a positive and negative peak pair
    if (sample.negative) begin
      if (state.pos_ready) begin
        result.dc_checked = 1'b1;
        result.dc_sin = res_floor_shift(state.pos_sin + sample.data_sin, 1);
        result.dc_cos = res_floor_shift(state.pos_cos + sample.data_cos, 1);
        if (cfg.dc_limit != 0 &&
            ((result.dc_sin < 0 ? -result.dc_sin : result.dc_sin) > cfg.dc_limit * 256 ||
             (result.dc_cos < 0 ? -result.dc_cos : result.dc_cos) > cfg.dc_limit * 256)) begin
          result.bits[RES_FAULT_DC] = 1'b1;
        end
      end
      state.pos_ready = 1'b0;
    end else begin
      state.pos_ready = 1'b1;
      state.pos_sin   = sample.data_sin;
      state.pos_cos   = sample.data_cos;
    end

    // speed
    if (cfg.speed_max != 0 && !res_below(
            res_abs(
                result.omega
            ),
            state.init ? 0.0 : RES_SPEED_TOL,
            real'(cfg.speed_max) + 0.5,
            result.uncertain
        )) begin
      result.bits[RES_FAULT_SPEED] = 1'b1;
    end

    // run of good updates and acquisition time-out
    good = mag_ok && error_ok;
    state.run = good ? state.run + 1 : 0;
    if (state.updates < RES_UPDATES_MAX) state.updates++;
    vc = (cfg.valid_count == 0) ? 1 : cfg.valid_count;
    valid_next = state.valid || (state.run >= vc);
    if (cfg.acq_limit != 0 && state.updates >= cfg.acq_limit && !valid_next) begin
      result.bits[RES_FAULT_ACQ] = 1'b1;
    end

    // new state; a failing check wins over a change of VALID
    state.theta = longint'(result.theta) & 64'hFFFF_FFFF;
    state.omega = longint'(result.omega);
    state.has_stamp = 1'b1;
    state.last_stamp = sample.stamp;
    if (result.bits != '0) begin
      res_restart(state);
    end else begin
      state.init  = 1'b0;
      state.valid = valid_next;
    end
    result.valid   = state.valid;
    result.updates = state.updates;
    return result;
  endfunction

endpackage
