module sid_angle_axis
  import sid_pkg::*;
#(
    parameter int CPR_W = 24,
    parameter int POLE_W = 8,
    parameter int GLITCH_W = 8,
    parameter int WINDOW_W = 3,
    parameter int TIMER_W = 24,
    parameter int EINC_W = 56,
    parameter int QUOTIENT_W = 56
) (
    input logic clk_i,
    input logic rst_ni,

    // sensor pins
    input logic enc_a_i,
    input logic enc_b_i,
    input logic enc_z_i,
    input logic [2:0] hall_i,

    // configuration
    input logic [CPR_W-1:0] cpr_i,
    input logic [POLE_W-1:0] pole_pairs_i,
    input sid_angle_t offset_i,
    input logic [GLITCH_W-1:0] glitch_i,
    input logic [CPR_W-1:0] index_tol_i,
    input logic index_check_i,
    input logic index_reset_i,
    input logic illegal_check_i,
    input logic hall_check_i,
    input logic hall_source_i,
    input logic [WINDOW_W-1:0] window_i,
    input logic [TIMER_W-1:0] timeout_i,

    // shared divider
    output logic einc_request_o,
    input logic einc_grant_i,
    input logic einc_done_i,
    output logic [CPR_W-1:0] cpr_o,
    output logic [POLE_W-1:0] pole_pairs_o,
    output logic speed_request_o,
    input logic speed_grant_i,
    input logic speed_done_i,
    output logic [TIMER_W-1:0] speed_divisor_o,
    output logic [WINDOW_W-1:0] speed_shift_o,
    output logic [EINC_W-1:0] einc_o,
    input logic result_overflow_i,
    input logic [QUOTIENT_W-1:0] result_i,

    // angle, speed and status
    output sid_angle_t theta_o,
    output sid_omega_t omega_o,
    output logic index_o,
    output logic fault_o,
    output sid_word_t status_o[ST_ENC_WORDS]
);

  localparam int EXTRA_W = EINC_W - 16;
  localparam int MAG_W = OMEGA_W - 1;
  localparam int EDGES_W = 6;
  localparam int MAX_WINDOW = 5;
  localparam int COUNTER_W = 16;
  localparam logic [2:0] STARTUP_LOAD = 3'd2;
  localparam logic [2:0] STARTUP_DONE = 3'd4;
  localparam logic [2:0] SECTOR_INVALID = 3'd7;

  // one sector, a sixth of an electrical turn in 2^-56 turn
  localparam logic [EINC_W-1:0] HALL_EINC = 56'h2A_AAAA_AAAA_AAAA;

  function automatic logic [1:0] phase(input logic a, input logic b);
    case ({
      a, b
    })
      2'b00:   return 2'd0;
      2'b10:   return 2'd1;
      2'b11:   return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // 1 up, 3 down, 2 a jump over a sector, 0 no change
  function automatic logic [1:0] hall_step(input logic [2:0] previous, input logic [2:0] current);
    if (previous == SECTOR_INVALID || current == SECTOR_INVALID || previous == current) begin
      return 2'd0;
    end
    if (current == ((previous == 3'd5) ? 3'd0 : previous + 3'd1)) begin
      return 2'd1;
    end
    if (previous == ((current == 3'd5) ? 3'd0 : current + 3'd1)) begin
      return 2'd3;
    end
    return 2'd2;
  endfunction

  function automatic logic [EINC_W-1:0] hall_angle(input logic [2:0] value);
    case (value)
      3'd1: return HALL_EINC;
      3'd2: return 2 * HALL_EINC;
      3'd3: return 3 * HALL_EINC;
      3'd4: return 4 * HALL_EINC;
      3'd5: return 5 * HALL_EINC;
      default: return '0;
    endcase
  endfunction

  function automatic logic [2:0] hall_sector(input logic [2:0] code);
    case (code)
      3'b001:  return 3'd0;
      3'b011:  return 3'd1;
      3'b010:  return 3'd2;
      3'b110:  return 3'd3;
      3'b100:  return 3'd4;
      3'b101:  return 3'd5;
      default: return SECTOR_INVALID;
    endcase
  endfunction

  // synchronizers, start-up and filters
  logic [2:0] abz_sync;
  logic [2:0] hall_sync;
  logic [2:0] startup_q;
  logic filter_load;
  logic tracking;
  logic [2:0] abz;
  logic [2:0] abz_prev_q;
  logic [2:0] hall;
  logic [2:0] sector;

  sid_sync #(
      .WIDTH(3)
  ) u_sync_abz (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i({enc_z_i, enc_b_i, enc_a_i}),
      .q_o(abz_sync)
  );

  sid_sync #(
      .WIDTH(3)
  ) u_sync_hall (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(hall_i),
      .q_o(hall_sync)
  );

  // the filters load the first synchronized levels, so a pin that is high out of reset is no edge
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      startup_q <= '0;
    end else if (startup_q != STARTUP_DONE) begin
      startup_q <= startup_q + 1'b1;
    end
  end

  assign filter_load = (startup_q == STARTUP_LOAD);
  assign tracking = (startup_q == STARTUP_DONE);

  sid_angle_filter #(
      .WIDTH(3),
      .LENGTH_W(GLITCH_W)
  ) u_filter_abz (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .load_i(filter_load),
      .length_i(glitch_i),
      .level_i(abz_sync),
      .level_o(abz)
  );

  sid_angle_filter #(
      .WIDTH(3),
      .LENGTH_W(GLITCH_W)
  ) u_filter_hall (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .load_i(filter_load),
      .length_i(glitch_i),
      .level_i(hall_sync),
      .level_o(hall)
  );

  assign sector = hall_sector(hall);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      abz_prev_q <= '0;
    end else begin
      abz_prev_q <= abz;
    end
  end

  // increment per count
  logic [CPR_W-1:0] cpr_used_q;
  logic [CPR_W-1:0] cpr_last_q;
  logic [POLE_W-1:0] pole_used_q;
  logic cfg_change;
  logic cfg_error_q;
  logic einc_pending_q;
  logic einc_stale_q;
  logic ready_q;
  logic einc_accept;
  logic [EINC_W-1:0] einc_q;
  logic [EINC_W-1:0] einc_next;
  logic [EXTRA_W-1:0] einc_extra_q;

  assign cfg_change  = (cpr_i != cpr_used_q) || (pole_pairs_i != pole_used_q);
  assign einc_accept = einc_done_i && !einc_stale_q && !cfg_change;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cpr_used_q <= '0;
      cpr_last_q <= '1;
      pole_used_q <= '0;
      cfg_error_q <= 1'b1;
      einc_pending_q <= 1'b1;
      einc_stale_q <= 1'b0;
      ready_q <= 1'b0;
    end else if (cfg_change) begin
      cpr_used_q <= cpr_i;
      cpr_last_q <= cpr_i - 1'b1;
      pole_used_q <= pole_pairs_i;
      cfg_error_q <= (pole_pairs_i == '0) || (CPR_W'({pole_pairs_i, 2'b00}) > cpr_i);
      einc_pending_q <= 1'b1;
      einc_stale_q <= 1'b1;
      ready_q <= 1'b0;
    end else begin
      if (einc_grant_i) begin
        einc_pending_q <= 1'b0;
        einc_stale_q   <= 1'b0;
      end
      if (einc_accept) begin
        ready_q <= 1'b1;
      end
    end
  end

  // angle source, encoder or hall sectors
  logic hall_mode_q;
  logic mode_change;
  logic restart;
  logic tracking_ready;
  logic [2:0] sector_prev_q;
  logic [EINC_W-1:0] einc_used;

  assign mode_change = (hall_source_i != hall_mode_q);
  assign restart = cfg_change || mode_change;
  assign tracking_ready = hall_mode_q || ready_q;
  assign einc_used = hall_mode_q ? HALL_EINC : einc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hall_mode_q   <= 1'b0;
      sector_prev_q <= SECTOR_INVALID;
    end else begin
      hall_mode_q   <= hall_source_i;
      sector_prev_q <= tracking ? sector : SECTOR_INVALID;
    end
  end

  // the increment in use, kept in its own register to spare the speed path the source select
  always_comb begin
    einc_next = einc_q;
    if (cfg_change) begin
      einc_next = '0;
    end else if (einc_accept) begin
      einc_next = cfg_error_q ? '0 : result_i[EINC_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      einc_q <= '0;
      einc_extra_q <= '0;
    end else begin
      einc_q <= einc_next;
      einc_extra_q <= hall_source_i ? HALL_EINC[EINC_W-1-:EXTRA_W] : einc_next[EINC_W-1-:EXTRA_W];
    end
  end

  // x4 decoding
  logic [1:0] encoder_step;
  logic [1:0] step;
  logic active;
  logic count_up;
  logic count_down;
  logic counted;
  logic illegal;
  logic index_edge;
  logic index_zero;

  assign encoder_step = phase(abz[0], abz[1]) - phase(abz_prev_q[0], abz_prev_q[1]);
  assign step = hall_mode_q ? hall_step(sector_prev_q, sector) : encoder_step;
  assign active = tracking && tracking_ready && !restart;
  assign count_up = active && (step == 2'd1);
  assign count_down = active && (step == 2'd3);
  assign counted = count_up || count_down;
  assign illegal = active && (step == 2'd2);
  assign index_edge = active && !hall_mode_q && abz[2] && !abz_prev_q[2];
  assign index_zero = index_edge && index_reset_i;

  // position and angle of the counter
  logic [CPR_W-1:0] position_q;
  logic [EINC_W-1:0] angle_q;
  logic reverse_q;
  logic [CPR_W-1:0] position_count;
  logic [EINC_W-1:0] angle_up;
  logic [EINC_W-1:0] angle_down;
  logic [EINC_W-1:0] angle_wrap;
  logic [CPR_W-1:0] position_up;
  logic [CPR_W-1:0] position_down;

  // the candidates do not wait for the decoder
  sid_prefix_adder #(
      .WIDTH(CPR_W)
  ) u_position_up (
      .a_i(position_q),
      .b_i('0),
      .carry_i(1'b1),
      .sum_o(position_up)
  );

  sid_prefix_adder #(
      .WIDTH(CPR_W)
  ) u_position_down (
      .a_i(position_q),
      .b_i('1),
      .carry_i(1'b0),
      .sum_o(position_down)
  );

  sid_prefix_adder #(
      .WIDTH(EINC_W)
  ) u_angle_up (
      .a_i(angle_q),
      .b_i(einc_q),
      .carry_i(1'b0),
      .sum_o(angle_up)
  );

  sid_prefix_adder #(
      .WIDTH(EINC_W)
  ) u_angle_down (
      .a_i(angle_q),
      .b_i(~einc_q),
      .carry_i(1'b1),
      .sum_o(angle_down)
  );

  sid_prefix_adder #(
      .WIDTH(EINC_W)
  ) u_angle_wrap (
      .a_i('0),
      .b_i(~einc_q),
      .carry_i(1'b1),
      .sum_o(angle_wrap)
  );

  // position and angle after a count, one-hot selects formed ahead of the adders
  logic wrap_up;
  logic wrap_down;
  logic take_up;
  logic take_down;
  logic take_wrap;
  logic take_hall;
  logic take_hold;
  logic [CPR_W-1:0] encoder_position;
  logic [EINC_W-1:0] sector_angle;
  logic [EINC_W-1:0] angle_next;

  assign wrap_up   = (position_q == cpr_last_q);
  assign wrap_down = (position_q == '0);

  // Decoded from the encoder step alone, without the tracking and restart terms. The position
  // register loads only while tracking, and the index unit only on an encoder index edge.
  always_comb begin
    encoder_position = position_q;
    if (encoder_step == 2'd1) begin
      encoder_position = wrap_up ? '0 : position_up;
    end else if (encoder_step == 2'd3) begin
      encoder_position = wrap_down ? cpr_last_q : position_down;
    end
  end

  always_comb begin
    position_count = encoder_position;
    if (hall_mode_q) begin
      position_count = (sector != SECTOR_INVALID) ? CPR_W'(sector) : position_q;
    end
  end

  assign sector_angle = hall_angle(sector);
  assign take_up = active && !index_zero && !hall_mode_q && count_up && !wrap_up;
  assign take_down = active && !index_zero && !hall_mode_q && count_down && !wrap_down;
  assign take_wrap = active && !index_zero && !hall_mode_q && count_down && wrap_down;
  assign take_hall = active && hall_mode_q && (sector != SECTOR_INVALID);
  assign take_hold = !active || (!index_zero && (hall_mode_q ? (sector == SECTOR_INVALID) :
      !counted));
  assign angle_next = ({EINC_W{take_up}} & angle_up) | ({EINC_W{take_down}} & angle_down) |
      ({EINC_W{take_wrap}} & angle_wrap) | ({EINC_W{take_hall}} & sector_angle) |
      ({EINC_W{take_hold}} & angle_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      angle_q <= '0;
    end else begin
      angle_q <= angle_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      position_q <= '0;
      reverse_q  <= 1'b0;
    end else if (active) begin
      position_q <= index_zero ? '0 : position_count;
      if (counted) begin
        reverse_q <= count_down;
      end
    end
  end

  // speed by period
  logic [MAG_W-1:0] magnitude_q;
  logic [MAG_W-1:0] magnitude_new;
  logic [EXTRA_W-1:0] remaining_q;
  logic [TIMER_W-1:0] since_q;
  logic [TIMER_W-1:0] window_time_q;
  logic [EDGES_W-1:0] window_edges_q;
  logic [EDGES_W-1:0] window_target;
  logic [WINDOW_W-1:0] window_log;
  logic window_active_q;
  logic stopped_q;
  logic direction_change;
  logic window_done;
  logic timeout_hit;
  logic cap_needed;
  logic speed_pending_q;
  logic speed_cap_q;
  logic [TIMER_W-1:0] speed_divisor_q;
  logic [WINDOW_W-1:0] speed_shift_q;
  logic inflight_q;
  logic inflight_cap_q;
  logic flush_q;
  logic speed_accept;
  logic [EXTRA_W:0] remaining_less;

  assign window_log = (window_i > WINDOW_W'(unsigned'(MAX_WINDOW))) ?
      WINDOW_W'(unsigned'(MAX_WINDOW)) : window_i;
  assign window_target = EDGES_W'(1'b1) << window_log;
  assign direction_change = counted && (count_down != reverse_q);
  assign window_done = counted && window_active_q && !direction_change &&
      (window_edges_q + 1'b1 == window_target);
  assign timeout_hit = active && !counted && !stopped_q && (since_q >= timeout_i);
  assign cap_needed = active && !counted && (remaining_q == '0) && (magnitude_q != '0) &&
      !speed_pending_q && !inflight_q && !stopped_q;
  assign speed_accept = speed_done_i && !flush_q && !stopped_q && active;

  // remaining minus the speed, negative when the top bit is set
  sid_prefix_adder #(
      .WIDTH(EXTRA_W + 1)
  ) u_remaining (
      .a_i({1'b0, remaining_q}),
      .b_i(~(EXTRA_W + 1)'(magnitude_q)),
      .carry_i(1'b1),
      .sum_o(remaining_less)
  );

  // quotient in 2^-56 turn per cycle, omega in 2^-40
  assign magnitude_new = (result_overflow_i || result_i[47]) ? '1 : result_i[46:16];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      since_q <= '0;
      window_time_q <= '0;
      window_edges_q <= '0;
      window_active_q <= 1'b0;
      stopped_q <= 1'b1;
      magnitude_q <= '0;
      remaining_q <= '0;
    end else if (einc_accept && !hall_mode_q) begin
      remaining_q <= cfg_error_q ? '0 : EXTRA_W'(result_i >> 16);
    end else if (active) begin
      if (counted) begin
        since_q <= TIMER_W'(1);
        stopped_q <= 1'b0;
        remaining_q <= einc_extra_q;
        if (!window_active_q || direction_change || window_done) begin
          window_active_q <= 1'b1;
          window_time_q   <= TIMER_W'(1);
          window_edges_q  <= '0;
        end else begin
          window_edges_q <= window_edges_q + 1'b1;
          if (window_time_q != '1) begin
            window_time_q <= window_time_q + 1'b1;
          end
        end
      end else begin
        if (since_q != '1) begin
          since_q <= since_q + 1'b1;
        end
        if (window_active_q && (window_time_q != '1)) begin
          window_time_q <= window_time_q + 1'b1;
        end
        remaining_q <= remaining_less[EXTRA_W] ? '0 : remaining_less[EXTRA_W-1:0];
      end

      if (speed_accept) begin
        if (!inflight_cap_q) begin
          magnitude_q <= magnitude_new;
        end else if (magnitude_new < magnitude_q) begin
          magnitude_q <= magnitude_new;
        end
      end

      if (direction_change) begin
        magnitude_q <= '0;
      end

      if (timeout_hit) begin
        magnitude_q <= '0;
        stopped_q <= 1'b1;
        window_active_q <= 1'b0;
      end
    end
  end

  // divider requests, later assignments take priority
  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      speed_pending_q <= 1'b0;
      speed_cap_q <= 1'b0;
      speed_divisor_q <= '0;
      speed_shift_q <= '0;
      inflight_q <= 1'b0;
      inflight_cap_q <= 1'b0;
      flush_q <= 1'b1;
    end else begin
      if (speed_done_i) begin
        inflight_q <= 1'b0;
      end
      if (speed_grant_i) begin
        speed_pending_q <= 1'b0;
        inflight_q <= 1'b1;
        inflight_cap_q <= speed_cap_q;
        flush_q <= 1'b0;
      end
      if (counted && speed_pending_q && speed_cap_q) begin
        speed_pending_q <= 1'b0;
      end
      if (cap_needed) begin
        speed_pending_q <= 1'b1;
        speed_cap_q <= 1'b1;
        speed_divisor_q <= since_q;
        speed_shift_q <= '0;
      end
      if (window_done && (window_time_q != '1)) begin
        speed_pending_q <= 1'b1;
        speed_cap_q <= 1'b0;
        speed_divisor_q <= window_time_q;
        speed_shift_q <= window_log;
      end
      if (direction_change || timeout_hit || !tracking_ready) begin
        speed_pending_q <= 1'b0;
        flush_q <= 1'b1;
      end
    end
  end

  // index capture and count check
  logic index_event;
  logic index_seen;
  logic [CPR_W-1:0] index_pos;
  logic signed [CPR_W:0] deviation;
  logic check_pass;
  logic check_fail;

  sid_angle_index #(
      .CPR_W(CPR_W)
  ) u_index (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .restart_i(restart),
      .index_edge_i(index_edge),
      .index_reset_i(index_reset_i),
      .position_i(encoder_position),
      .cpr_i(cpr_used_q),
      .index_tol_i(index_tol_i),
      .index_o(index_event),
      .index_seen_o(index_seen),
      .index_pos_o(index_pos),
      .deviation_o(deviation),
      .check_pass_o(check_pass),
      .check_fail_o(check_fail)
  );

  // flags and counters
  logic illegal_flag_q;
  logic [1:0] illegal_late_q;
  logic count_flag_q;
  logic hall_flag_q;
  logic [COUNTER_W-1:0] illegal_count_q;
  logic [COUNTER_W-1:0] index_errors_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      illegal_flag_q <= 1'b0;
      illegal_late_q <= '0;
      count_flag_q <= 1'b0;
      hall_flag_q <= 1'b0;
      illegal_count_q <= '0;
      index_errors_q <= '0;
    end else begin
      // A check completes three cycles after its index and covers only the transitions up to the
      // index, so a pass keeps the raises of its own cycle and of the two cycles before.
      illegal_late_q <= illegal_check_i ? {illegal_late_q[0], illegal} : 2'b00;
      if (!illegal_check_i) begin
        illegal_flag_q <= 1'b0;
      end else if (check_pass) begin
        illegal_flag_q <= illegal || (|illegal_late_q);
      end else if (illegal) begin
        illegal_flag_q <= 1'b1;
      end

      if (!index_check_i || check_pass) begin
        count_flag_q <= 1'b0;
      end else if (check_fail) begin
        count_flag_q <= 1'b1;
      end

      hall_flag_q <= hall_check_i && tracking && (sector == SECTOR_INVALID);

      if (illegal && (illegal_count_q != '1)) begin
        illegal_count_q <= illegal_count_q + 1'b1;
      end
      if (index_check_i && check_fail && (index_errors_q != '1)) begin
        index_errors_q <= index_errors_q + 1'b1;
      end
    end
  end

  // electrical angle, three stages
  logic [EXTRA_W-1:0] term_q;
  logic [EXTRA_W-1:0] base_q;
  sid_angle_t sum_q;
  sid_angle_t theta_q;
  sid_omega_t omega_q;
  logic [EXTRA_W-1:0] term_forward;
  logic [EXTRA_W-1:0] angle_sum;

  sid_prefix_adder #(
      .WIDTH(EXTRA_W)
  ) u_term (
      .a_i(einc_extra_q),
      .b_i(~remaining_q),
      .carry_i(1'b1),
      .sum_o(term_forward)
  );

  sid_prefix_adder #(
      .WIDTH(EXTRA_W)
  ) u_angle_sum (
      .a_i(base_q),
      .b_i(term_q),
      .carry_i(1'b0),
      .sum_o(angle_sum)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      term_q  <= '0;
      base_q  <= '0;
      sum_q   <= '0;
      theta_q <= '0;
      omega_q <= '0;
    end else begin
      term_q  <= reverse_q ? remaining_q : term_forward;
      base_q  <= angle_q[EINC_W-1-:EXTRA_W];
      sum_q   <= ANGLE_W'(angle_sum >> 8);
      theta_q <= sum_q + offset_i;
      omega_q <= reverse_q ? -$signed(OMEGA_W'(magnitude_q)) : $signed(OMEGA_W'(magnitude_q));
    end
  end

  // outputs
  assign einc_request_o = einc_pending_q;
  assign cpr_o = cpr_used_q;
  assign pole_pairs_o = pole_used_q;
  assign speed_request_o = speed_pending_q;
  assign speed_divisor_o = speed_divisor_q;
  assign speed_shift_o = speed_shift_q;
  assign einc_o = einc_used;

  assign theta_o = theta_q;
  assign omega_o = omega_q;
  assign index_o = index_event;
  assign fault_o = illegal_flag_q || count_flag_q || hall_flag_q;

  assign status_o[0] = 32'(position_q);
  assign status_o[1] = 32'(index_pos);
  assign status_o[2] = theta_q;
  assign status_o[3] = $unsigned(omega_q);
  assign status_o[4] = {
    13'd0,
    abz,
    1'b0,
    sector,
    1'b0,
    hall,
    hall_flag_q,
    count_flag_q,
    illegal_flag_q,
    index_seen,
    stopped_q,
    reverse_q,
    cfg_error_q,
    tracking_ready
  };
  assign status_o[5] = {index_errors_q, illegal_count_q};
  assign status_o[6] = $unsigned(32'(deviation));
  assign status_o[7] = einc_q[EINC_W-1-:32];

endmodule
