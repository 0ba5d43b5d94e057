module sid_sdm_checker
  import sid_pkg::*;
  import sid_sdm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // divider
    input logic tick_i,
    input logic [DIV_W-1:0] count_i,
    input logic [DIV_W-1:0] div_i,

    // channels
    input logic run_i,
    input logic lend_i,
    input logic [CH_PER_AXIS-1:0] enable_i,
    input logic [CH_PER_AXIS-1:0] active_i,
    input logic [CH_PER_AXIS-1:0] sd_clk_i,

    // decimation
    input logic sample_event_i,
    input logic sample_valid_i,
    input logic [CH_PER_AXIS-1:0] settled_i,
    input logic [PAIRS_PER_AXIS-1:0] locked_i,
    input logic lock_lost_i,

    // lent pairs
    input logic [PAIRS_PER_AXIS-1:0] mark_i,
    input logic [PAIRS_PER_AXIS-1:0] res_valid_i,
    input logic [PAIRS_PER_AXIS-1:0] res_settled_i,
    input logic [1:0] res_rail_i[PAIRS_PER_AXIS],
    input logic [PAIRS_PER_AXIS-1:0] res_fault_i,

    // comparator
    input logic comp_valid_i,
    input sid_comp_t comp_value_i[CH_PER_AXIS],
    input logic [CH_PER_AXIS-1:0] ready_i,
    input logic [CH_PER_AXIS-1:0] over_high_i,
    input logic [CH_PER_AXIS-1:0] under_low_i,
    input logic [NUM_LEGS-1:0] current_pos_i,
    input logic [NUM_LEGS-1:0] current_neg_i,

    // faults
    input logic stuck_i,
    input logic clk_missing_i,
    input logic lock_fault_i
);

  localparam logic [DIV_W-1:0] RISE_COUNT = DIV_W'(1);
  localparam sid_comp_t COMP_SPAN = sid_comp_t'((COMP_OSR_MAX ** 3) / 2);

  logic [PAIRS_PER_AXIS-1:0] group_event;
  logic [PAIRS_PER_AXIS-1:0] group_valid;
  logic [1:0] events_open_q[PAIRS_PER_AXIS];

  // group 0 is the axis, or pair 0 of a lending axis; group 1 is pair 1
  always_comb begin
    for (int p = 0; p < PAIRS_PER_AXIS; p++) begin
      group_event[p] = lend_i ? mark_i[p] : p == 0 && sample_event_i;
      group_valid[p] = lend_i ? res_valid_i[p] : p == 0 && sample_valid_i;
    end
  end

  // events still waiting for their valid; a later event can arrive before the
  // valid of an earlier one, so one flag is not enough
  for (genvar p = 0; p < PAIRS_PER_AXIS; p++) begin : g_open
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !run_i) begin
        events_open_q[p] <= '0;
      end else if (group_event[p] && !group_valid[p]) begin
        if (events_open_q[p] != '1) begin
          events_open_q[p] <= events_open_q[p] + 1'b1;
        end
      end else if (!group_event[p] && group_valid[p] && events_open_q[p] != '0) begin
        events_open_q[p] <= events_open_q[p] - 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // modulator period
  a_tick_spacing :
  assert property ($past(rst_ni) && tick_i |=> !tick_i [* DIV_MIN - 1]);
  a_div_range :
  assert property (div_i >= DIV_LOW && div_i <= DIV_HIGH);

  for (genvar c = 0; c < CH_PER_AXIS; c++) begin : g_channel
    // full pulses only
    a_pin_rise :
    assert property ($rose(sd_clk_i[c]) |-> count_i == RISE_COUNT);
    // a reset of one cycle ends a pulse early, and the fall shows in the cycle after it
    a_pin_fall :
    assert property ($past(rst_ni) && $fell(sd_clk_i[c]) |-> count_i == (div_i >> 1) + 1'b1);

    // disabled pin stays low
    a_pin_disabled :
    assert property (tick_i && $past(!enable_i[c]) |=> !sd_clk_i[c]);
    a_active_enabled :
    assert property (active_i[c] |-> enable_i[c]);

    // settled only when locked and active
    a_settled_locked :
    assert property (sample_valid_i && settled_i[c] |-> locked_i[0]);
    a_settled_active :
    assert property (!active_i[c] |=> !settled_i[c]);

    // comparator flags
    a_flags_ready :
    assert property (over_high_i[c] || under_low_i[c] |-> ready_i[c]);
    a_flags_inactive :
    assert property (!active_i[c] |=> !over_high_i[c] && !under_low_i[c] && !ready_i[c]);
    a_value_range :
    assert property (comp_valid_i |->
        comp_value_i[c] >= -COMP_SPAN && comp_value_i[c] <= COMP_SPAN);
  end

  for (genvar k = 0; k < NUM_LEGS; k++) begin : g_leg
    a_sign_exclusive :
    assert property (!(current_pos_i[k] && current_neg_i[k]));
    a_sign_ready :
    assert property (current_pos_i[k] || current_neg_i[k] |-> ready_i[k]);
  end

  // valid only after an event or a mark of its group
  for (genvar p = 0; p < PAIRS_PER_AXIS; p++) begin : g_group
    a_valid_after_event :
    assert property (group_valid[p] |-> events_open_q[p] != '0);
    a_locked_after_event :
    assert property ($rose(locked_i[p]) |-> events_open_q[p] != '0);
  end
  a_valid_pulse :
  assert property (sample_valid_i |=> !sample_valid_i);
  a_comp_valid_pulse :
  assert property (comp_valid_i |=> !comp_valid_i);
  a_lost_pulse :
  assert property (lock_lost_i |=> !lock_lost_i);
  a_lost_unlocked :
  assert property (lock_lost_i |-> !locked_i[0] || !locked_i[1]);
  a_stopped_quiet :
  assert property (!run_i |=> !sample_valid_i && res_valid_i == '0 && !comp_valid_i &&
      locked_i == '0);

  // reset state, before any strobe
  a_reset_status :
  assert property ($past(!rst_ni) |-> locked_i == '0 && settled_i == '0 && ready_i == '0);
  a_reset_quiet :
  assert property ($past(!rst_ni) |-> !sample_valid_i && res_valid_i == '0 && !comp_valid_i);

  // a lending axis: no sample valid, no threshold flag and no fault towards protection
  a_lend_no_sample :
  assert property (lend_i |=> !sample_valid_i);
  a_lend_flags_low :
  assert property (lend_i |=> over_high_i == '0 && under_low_i == '0 && current_pos_i == '0 &&
      current_neg_i == '0);
  a_lend_faults_routed :
  assert property (lend_i |=> !stuck_i && !clk_missing_i && !lock_fault_i);

  // a motor axis: its pair outputs stay quiet and its second group idle
  a_motor_no_res :
  assert property (!lend_i |=> res_valid_i == '0 && res_fault_i == '0 && !locked_i[1]);

  for (genvar p = 0; p < PAIRS_PER_AXIS; p++) begin : g_pair
    a_res_valid_pulse :
    assert property (res_valid_i[p] |=> !res_valid_i[p]);
    a_res_settled_locked :
    assert property (res_valid_i[p] && res_settled_i[p] |-> locked_i[p]);
    a_res_settled_active :
    assert property (!active_i[2*p] || !active_i[2*p+1] |=> !res_settled_i[p]);
    a_res_rail_active :
    assert property (!active_i[2*p] |-> !res_rail_i[p][0]);

    cover_res_bank_settled :
    cover property (res_valid_i[p] && res_settled_i[p]);
    cover_res_bank_rail :
    cover property (res_valid_i[p] && res_rail_i[p] != '0);
    cover_res_bank_fault :
    cover property (res_fault_i[p]);
  end

  // faults need an active channel
  a_stuck_active :
  assert property (stuck_i |-> $past(active_i) != '0);
  a_missing_active :
  assert property (clk_missing_i |-> $past(active_i) != '0);

  c_locked_valid :
  cover property (sample_valid_i && settled_i == '1);
  c_lock_lost :
  cover property (lock_lost_i);
  c_over_high :
  cover property (over_high_i != '0);

endmodule
