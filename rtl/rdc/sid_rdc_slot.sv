module sid_rdc_slot
  import sid_pkg::*;
#(
    parameter bit OBSERVER = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic on_i,
    input logic channel_fault_i,
    input logic [7:0] valid_count_i,
    input logic [15:0] acq_limit_i,

    // served sample of this resolver, in the cycle of its update
    input logic serve_i,
    input logic update_i,
    input logic positive_i,
    input logic [31:0] stamp_i,
    input sid_angle_t theta_i,
    input sid_omega_t omega_i,
    input sid_angle_t psi_i,
    input logic [SAMPLE_W-1:0] mag_i,
    input sid_wide_t error_i,
    input logic [RES_FAULT_W-1:0] fail_i,
    input logic track_over_i,
    input logic dc_check_i,
    input sid_word_t dc_i,
    input sid_sample_t sin_i,
    input sid_sample_t cos_i,
    input logic stale_set_i,

    // tracking state
    output sid_angle_t theta_o,
    output sid_omega_t omega_o,
    output logic [31:0] last_stamp_o,
    output logic stale_o,
    output logic first_o,
    output logic restart_o,
    output logic pair_open_o,
    output sid_sample_t pair_sin_o,
    output sid_sample_t pair_cos_o,

    // flags, status and events
    output logic valid_o,
    output logic fault_o,
    output sid_word_t status_o[RES_STATUS_WORDS],
    output logic [RES_FAULT_W-1:0] evt_fault_o,
    output logic evt_valid_o,
    output logic busy_o
);

  localparam int RUN_W = 8;
  localparam int UPDATES_W = 16;
  localparam int EMF_W = 16;
  localparam int EMF_SHIFT = 4;

  // an observer slot has no windings: no rail, DC or channel check and no fault level
  localparam logic [RES_FAULT_W-1:0] CHECKS = OBSERVER ?
      RES_FAULT_W'((1 << RES_FAULT_MAG_LOW) | (1 << RES_FAULT_MAG_HIGH) | (1 << RES_FAULT_TRACK) |
                   (1 << RES_FAULT_SPEED) | (1 << RES_FAULT_ACQ)) : '1;

  logic channel;
  logic restart;

  assign channel = !OBSERVER && on_i && channel_fault_i;
  assign restart = !on_i || channel;

  // acquisition and checks of an update
  logic valid_q;
  logic started_q;
  logic [RUN_W-1:0] run_q;
  logic [UPDATES_W-1:0] updates_q;
  logic level_q;
  logic dc_hold_q;
  logic channel_q;

  logic [RUN_W-1:0] valid_count;
  logic good;
  logic [RUN_W-1:0] run_next;
  logic [UPDATES_W-1:0] updates_next;
  logic valid_next;
  logic [RES_FAULT_W-1:0] bits;
  logic failed;

  always_comb begin
    valid_count = (valid_count_i == '0) ? RUN_W'(1) : valid_count_i;
    good = !fail_i[RES_FAULT_MAG_LOW] && !fail_i[RES_FAULT_MAG_HIGH] && !track_over_i;
    run_next = !good ? '0 : (run_q == '1) ? run_q : run_q + 1'b1;
    updates_next = (updates_q == '1) ? updates_q : updates_q + 1'b1;
    valid_next = valid_q || (good && (run_next >= valid_count));
    bits = fail_i;
    bits[RES_FAULT_TRACK] = valid_q && track_over_i;
    bits[RES_FAULT_ACQ] = (acq_limit_i != '0) && (updates_next >= acq_limit_i) && !valid_next;
    bits[RES_FAULT_CHANNEL] = channel;
    bits = bits & CHECKS;
    failed = bits != '0;
  end

  logic update;
  logic dc_hold_next;

  // A DC fault keeps the level up to the first update whose DC check is made and nothing fails, so
  // that the positive-peak update after it does not release the axis for half a period.
  assign update = serve_i && update_i && on_i;
  assign dc_hold_next = bits[RES_FAULT_DC] || (dc_hold_q && (failed || !dc_check_i));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      started_q <= 1'b0;
      run_q <= '0;
      updates_q <= '0;
      level_q <= 1'b0;
      dc_hold_q <= 1'b0;
      channel_q <= 1'b0;
    end else begin
      channel_q <= channel;
      if (!on_i) begin
        valid_q <= 1'b0;
        started_q <= 1'b0;
        run_q <= '0;
        updates_q <= '0;
        level_q <= 1'b0;
        dc_hold_q <= 1'b0;
      end else if (update) begin
        level_q   <= !OBSERVER && (failed || dc_hold_next);
        dc_hold_q <= !OBSERVER && dc_hold_next;
        if (failed) begin
          valid_q <= 1'b0;
          started_q <= 1'b0;
          run_q <= '0;
          updates_q <= '0;
        end else begin
          valid_q <= valid_next;
          started_q <= 1'b1;
          run_q <= run_next;
          updates_q <= updates_next;
        end
      end else if (channel) begin
        valid_q <= 1'b0;
        started_q <= 1'b0;
        run_q <= '0;
        updates_q <= '0;
      end
    end
  end

  // events, one cycle after their cause
  logic [RES_FAULT_W-1:0] evt_fault_q;
  logic evt_valid_q;
  logic valid_d;

  always_comb begin
    if (!on_i) begin
      valid_d = 1'b0;
    end else if (update) begin
      valid_d = !failed && valid_next;
    end else if (channel) begin
      valid_d = 1'b0;
    end else begin
      valid_d = valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_fault_q <= '0;
      evt_valid_q <= 1'b0;
    end else begin
      evt_fault_q <= '0;
      if (update && !OBSERVER) begin
        evt_fault_q <= bits;
      end
      if (channel && !channel_q) begin
        evt_fault_q[RES_FAULT_CHANNEL] <= 1'b1;
      end
      evt_valid_q <= !OBSERVER && (valid_d != valid_q);
    end
  end

  // tracking state and the pair for the DC check
  sid_angle_t theta_q;
  sid_omega_t omega_q;
  logic [31:0] last_q;
  logic stale_q;
  logic pair_open_q;
  sid_sample_t pair_sin_q;
  sid_sample_t pair_cos_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      theta_q <= '0;
      omega_q <= '0;
      last_q <= '0;
      stale_q <= 1'b0;
      pair_open_q <= 1'b0;
      pair_sin_q <= '0;
      pair_cos_q <= '0;
    end else begin
      if (update) begin
        theta_q <= theta_i;
        omega_q <= omega_i;
        last_q  <= stamp_i;
        stale_q <= 1'b0;
      end else if (stale_set_i) begin
        stale_q <= 1'b1;
      end
      if (!on_i) begin
        pair_open_q <= 1'b0;
      end else if (serve_i) begin
        pair_open_q <= !OBSERVER && update && positive_i;
        if (update && positive_i) begin
          pair_sin_q <= sin_i;
          pair_cos_q <= cos_i;
        end
      end
    end
  end

  // status of the last update
  sid_angle_t psi_q;
  logic [SAMPLE_W-1:0] mag_q;
  sid_wide_t error_q;
  logic [RES_FAULT_W-1:0] bits_q;
  logic settled_q;
  sid_word_t dc_q;

  // e as Q1.15 from the sample's 19 fraction bits, saturated
  localparam int SCALED_W = SAMPLE_W - EMF_SHIFT;
  localparam logic signed [SCALED_W-1:0] EMF_MAX = (1 <<< (EMF_W - 1)) - 1;
  localparam logic signed [SCALED_W-1:0] EMF_MIN = -(1 <<< (EMF_W - 1));

  function automatic logic [EMF_W-1:0] emf_q15(input sid_sample_t value);
    logic signed [SCALED_W-1:0] scaled;
    scaled = SCALED_W'(value >>> EMF_SHIFT);
    if (scaled > EMF_MAX) return EMF_MAX[EMF_W-1:0];
    if (scaled < EMF_MIN) return EMF_MIN[EMF_W-1:0];
    return scaled[EMF_W-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      psi_q <= '0;
      mag_q <= '0;
      error_q <= '0;
      bits_q <= '0;
      settled_q <= 1'b0;
      dc_q <= '0;
    end else begin
      if (serve_i && on_i) begin
        settled_q <= update_i;
      end
      if (update) begin
        psi_q   <= psi_i;
        mag_q   <= mag_i;
        error_q <= error_i;
        bits_q  <= bits;
        if (OBSERVER) begin
          dc_q <= {emf_q15(sin_i), emf_q15(cos_i)};
        end else if (dc_check_i) begin
          dc_q <= dc_i;
        end
      end
    end
  end

  logic [RES_FAULT_W-1:0] flags_now;
  sid_word_t flags;

  always_comb begin
    flags_now = bits_q;
    flags_now[RES_FAULT_CHANNEL] = bits_q[RES_FAULT_CHANNEL] || channel;
    flags = '0;
    flags[RES_FLAG_ON] = on_i;
    flags[RES_FLAG_VALID] = valid_o;
    flags[RES_FLAG_SETTLED] = settled_q;
    flags[RES_FLAG_ACQUIRING] = on_i && !valid_q;
    flags[RES_FLAG_FAULT] = fault_o;
    flags[RES_FLAG_NOW_LSB+:RES_FAULT_W] = flags_now;
    flags[RES_FLAG_UPDATES_LSB+:UPDATES_W] = updates_q;
  end

  always_comb begin
    status_o[RES_ST_ANGLE] = theta_q;
    status_o[RES_ST_SPEED] = omega_q;
    status_o[RES_ST_PSI] = psi_q;
    status_o[RES_ST_MAG] = 32'(mag_q);
    status_o[RES_ST_ERROR] = error_q;
    status_o[RES_ST_FLAGS] = flags;
    status_o[RES_ST_DC] = dc_q;
  end

  assign theta_o = theta_q;
  assign omega_o = omega_q;
  assign last_stamp_o = last_q;
  assign stale_o = stale_q;
  assign first_o = !started_q;
  assign restart_o = restart;
  assign pair_open_o = pair_open_q;
  assign pair_sin_o = pair_sin_q;
  assign pair_cos_o = pair_cos_q;
  assign valid_o = valid_q;
  assign fault_o = on_i && (level_q || channel_fault_i);
  assign evt_fault_o = evt_fault_q;
  assign evt_valid_o = evt_valid_q;
  assign busy_o = evt_valid_q || (evt_fault_q != '0) || (!on_i && valid_q);

endmodule
