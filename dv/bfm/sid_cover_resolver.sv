module sid_cover_resolver
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // host settings
    input logic [NUM_AXES-1:0] axis_enable_i,
    input logic [NUM_AXES-1:0] lend_i,
    input logic [NUM_AXES-1:0] res_source_i,
    input logic [RES_W-1:0] res_select_i[NUM_AXES],
    input logic [NUM_RES-1:0] res_on_i,
    input logic res_apply_i,
    input sid_word_t res_state_i,
    input logic [RES_FAULT_W-1:0] evt_res_fault_i[NUM_RES],

    // resolver interface
    input logic [NUM_RES-1:0] valid_i,
    input logic [NUM_RES-1:0] settled_i,
    input logic update_valid_i,
    input logic [RES_W-1:0] update_res_i,
    input sid_angle_t update_angle_i,
    input sid_omega_t update_speed_i,
    input logic [NUM_RES-1:0] angle_valid_i,
    input logic [NUM_RES-1:0] fault_i,
    input logic res_exc_en_i,

    // protection and power
    input sid_word_t prot_status_i[NUM_AXES][ST_PROT_WORDS],
    input logic parked_i,
    input logic [NUM_AXES-1:0] en_filter_i
);

  localparam int PROT_LATCHED = 0;

  // a speed of at least 100 turns/s, in 2^-40 turn per cycle
  localparam sid_omega_t HIGH_SPEED = 32'd274878;

  int unsigned hits[string];

  final begin
    foreach (hits[label]) $display("cover hit %s %0d", label, hits[label]);
  end

  // resolver of each motor axis and its latched position-sensor cause
  logic [NUM_AXES-1:0] axis_invalid;
  logic [NUM_AXES-1:0] encoder_latched;
  logic [NUM_AXES-1:0] encoder_latched_q;
  logic [NUM_AXES-1:0] axis_enable_q;
  logic [NUM_AXES-1:0] lender_parked;
  logic [RES_FAULT_W-1:0] fault_events;
  logic running;
  logic exc_en_q;
  int valid_count;

  always_comb begin
    fault_events = '0;
    for (int r = 0; r < NUM_RES; r++) fault_events |= evt_res_fault_i[r];
    valid_count = 0;
    for (int r = 0; r < NUM_RES; r++) valid_count += int'(valid_i[r]);
    for (int n = 0; n < NUM_AXES; n++) begin
      axis_invalid[n] = res_source_i[n] && !angle_valid_i[res_select_i[n]];
      encoder_latched[n] = res_source_i[n] && prot_status_i[n][PROT_LATCHED][CAUSE_ENCODER];
      lender_parked[n] = parked_i && lend_i[n] && en_filter_i[n];
    end
    running = res_state_i[RES_STATE_RUNNING];
  end

  always_ff @(posedge clk_i) begin
    encoder_latched_q <= rst_ni ? encoder_latched : '1;
    axis_enable_q <= rst_ni ? axis_enable_i : '0;
    exc_en_q <= res_exc_en_i;
  end

  // an update whose angle wrapped since the resolver's update before, at speed
  logic [1:0] last_quadrant[NUM_RES];
  logic wrapped;

  always_comb begin
    wrapped = 1'b0;
    if (update_valid_i && (update_speed_i >= HIGH_SPEED || -update_speed_i >= HIGH_SPEED)) begin
      wrapped = (last_quadrant[update_res_i] == 2'b11 && update_angle_i[31:30] == 2'b00)
          || (last_quadrant[update_res_i] == 2'b00 && update_angle_i[31:30] == 2'b11);
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_valid_i) last_quadrant[update_res_i] <= update_angle_i[31:30];
  end

  cover_res_update :
  cover property (@(posedge clk_i) disable iff (!rst_ni) update_valid_i) hits["cover_res_update"]++;

  cover_res_skip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (valid_i & ~settled_i & res_on_i) != '0) hits["cover_res_skip"]++;

  cover_res_coincident :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid_count == 4) hits["cover_res_coincident"]++;

  cover_res_wrap_fast :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wrapped) hits["cover_res_wrap_fast"]++;

  cover_res_valid_rise :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(angle_valid_i != '0)) hits["cover_res_valid_rise"]++;

  cover_res_apply_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) res_apply_i && running) hits["cover_res_apply_running"]++;

  cover_res_enable_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (axis_enable_i & ~axis_enable_q & axis_invalid) != '0) hits["cover_res_enable_invalid"]++;

  cover_res_trip_position :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (encoder_latched & ~encoder_latched_q) != '0) hits["cover_res_trip_position"]++;

  cover_res_fault_level :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_i != '0) hits["cover_res_fault_level"]++;

  cover_res_fault_mag_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_events[RES_FAULT_MAG_LOW]) hits["cover_res_fault_mag_low"]++;

  cover_res_fault_mag_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_events[RES_FAULT_MAG_HIGH]) hits["cover_res_fault_mag_high"]++;

  cover_res_fault_rail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_events[RES_FAULT_RAIL]) hits["cover_res_fault_rail"]++;

  cover_res_fault_dc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_events[RES_FAULT_DC]) hits["cover_res_fault_dc"]++;

  cover_res_fault_track :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_events[RES_FAULT_TRACK]) hits["cover_res_fault_track"]++;

  cover_res_fault_speed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_events[RES_FAULT_SPEED]) hits["cover_res_fault_speed"]++;

  cover_res_fault_acq :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_events[RES_FAULT_ACQ]) hits["cover_res_fault_acq"]++;

  cover_res_fault_channel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_events[RES_FAULT_CHANNEL]) hits["cover_res_fault_channel"]++;

  cover_res_park_lender :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lender_parked != '0) hits["cover_res_park_lender"]++;

  cover_res_exc_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) res_exc_en_i && !exc_en_q) hits["cover_res_exc_start"]++;

  cover_res_exc_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !res_exc_en_i && exc_en_q) hits["cover_res_exc_stop"]++;

  cover_res_reset_running :
  cover property (@(posedge clk_i) !rst_ni && exc_en_q) hits["cover_res_reset_running"]++;

endmodule
