module sid_cap
  import sid_pkg::*;
#(
    parameter int DEPTH = CAP_DEPTH
) (
    input logic clk_i,
    input logic clk_cap_i,
    input logic rst_ni,
    sid_cfg_if.cap cfg,
    sid_pm_if.cap pm,
    sid_trip_if.unit trip,
    sid_record_if.cap rec,
    sid_cap_bus_if.cap bus
);

  localparam int SLOT_W = $clog2(DEPTH);
  localparam int REC_AXIS_LSB = 96;
  localparam int WORDS_PER_RECORD = CAP_RECORD_W / 32;

  // control fields
  logic arm;
  logic fault_enable;
  logic [CAP_POST_W-1:0] post_count;

  assign arm = cfg.cap_ctrl[CAP_CTRL_ARM];
  assign fault_enable = cfg.cap_ctrl[CAP_CTRL_FAULT_TRIGGER];
  assign post_count = cfg.cap_ctrl[CAP_CTRL_POST_LSB+:CAP_POST_W];

  // ring state
  sid_cap_state_e state_q;
  logic [SLOT_W-1:0] wptr_q;
  logic wrapped_q;
  logic [SLOT_W-1:0] trig_ptr_q;
  logic [CAP_POST_W-1:0] post_left_q;
  logic fault_q;
  logic [NUM_AXES-1:0] tripped_q;
  logic evt_q;

  logic [AXIS_W-1:0] rec_axis;
  logic recording;
  logic accept;
  logic [NUM_AXES-1:0] trip_start;
  logic fault_hit;
  logic trigger;
  logic freeze;
  logic [SLOT_W-1:0] wptr_next;
  logic wrapped_next;

  assign rec_axis = rec.data[REC_AXIS_LSB+:AXIS_W];
  assign recording = (state_q == CAP_RUN) || (state_q == CAP_POST);
  assign accept = rec.valid && cfg.capture_select[rec_axis] && recording && !pm.parked && !arm;

  assign trip_start = trip.tripped & ~tripped_q;
  assign fault_hit = fault_enable && |(trip_start & cfg.capture_select);
  assign trigger = (state_q == CAP_RUN) && !arm && (cfg.cap_trigger_sw || fault_hit);
  assign freeze = (trigger && post_count == '0)
               || (state_q == CAP_POST && !arm && accept && post_left_q == CAP_POST_W'(1));

  assign wptr_next = arm ? '0 : wptr_q + SLOT_W'(accept);
  assign wrapped_next = !arm && (wrapped_q || (accept && wptr_q == '1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tripped_q <= '0;
    end else begin
      tripped_q <= trip.tripped;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= CAP_IDLE;
      wptr_q <= '0;
      wrapped_q <= 1'b0;
      trig_ptr_q <= '0;
      post_left_q <= '0;
      fault_q <= 1'b0;
      evt_q <= 1'b0;
    end else begin
      wptr_q <= wptr_next;
      wrapped_q <= wrapped_next;
      evt_q <= freeze;
      if (arm) begin
        state_q <= CAP_RUN;
        trig_ptr_q <= '0;
        post_left_q <= '0;
        fault_q <= 1'b0;
      end else if (trigger) begin
        // a record taken in the trigger cycle is the last one before the trigger
        state_q <= freeze ? CAP_FROZEN : CAP_POST;
        trig_ptr_q <= wptr_next;
        post_left_q <= post_count;
        fault_q <= fault_hit;
      end else if (state_q == CAP_POST && accept) begin
        post_left_q <= post_left_q - 1'b1;
        if (freeze) begin
          state_q <= CAP_FROZEN;
        end
      end
    end
  end

  // record write, one cycle after the record
  logic write_q;
  logic [SLOT_W-1:0] write_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_slot_q <= '0;
    end else begin
      write_q <= accept;
      if (accept) begin
        write_slot_q <= wptr_q;
      end
    end
  end

  // window reads; a record write in the same cycle delays the read by one cycle
  logic take;
  logic read_next;
  logic [SLOT_W-1:0] slot_next;
  logic ok_next;
  logic read_q;
  logic ok_q;
  logic [SLOT_W-1:0] read_slot_q;
  logic [CAP_WORD_W-1:0] read_word_q;
  logic ram_read;
  logic done_q;
  logic error_q;

  assign take = bus.read && !bus.busy;
  assign read_next = take || (read_q && write_q);
  assign slot_next = take ? bus.slot : read_slot_q;
  assign ok_next = !pm.parked && (wrapped_next || slot_next < wptr_next);
  assign ram_read = read_q && !write_q && ok_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      ok_q <= 1'b0;
      read_slot_q <= '0;
      read_word_q <= '0;
      done_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      read_q <= read_next;
      ok_q   <= ok_next;
      if (take) begin
        read_slot_q <= bus.slot;
        read_word_q <= bus.word;
      end
      done_q  <= read_q && !write_q;
      error_q <= read_q && !write_q && !ok_q;
    end
  end

  // ring memory, the only logic on the gated clock
  logic ram_ce;
  logic [SLOT_W-1:0] ram_addr;
  logic [CAP_RECORD_W-1:0] ram_rdata;

  assign ram_ce   = write_q || ram_read;
  assign ram_addr = write_q ? write_slot_q : read_slot_q;

  sid_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(CAP_RECORD_W)
  ) u_ram (
      .clk_i(clk_cap_i),
      .ce_i(ram_ce),
      .we_i(write_q),
      .addr_i(ram_addr),
      .wdata_i(rec.data),
      .rdata_o(ram_rdata)
  );

  // host side
  logic [31:0] ram_words[WORDS_PER_RECORD];

  for (genvar index = 0; index < WORDS_PER_RECORD; index++) begin : g_word
    assign ram_words[index] = ram_rdata[32*index+:32];
  end

  assign bus.busy = read_q || done_q;
  assign bus.done = done_q;
  assign bus.error = error_q;
  assign bus.rdata = (done_q && !error_q) ? ram_words[read_word_q] : '0;

  // clock request for the next cycle, registered by the power manager
  assign pm.cap_busy = accept || (read_next && ok_next);

  // status and event
  always_comb begin
    cfg.cap_status = '0;
    cfg.cap_status[CAP_ST_STATE_LSB+:2] = state_q;
    cfg.cap_status[CAP_ST_WRAPPED] = wrapped_q;
    cfg.cap_status[CAP_ST_FAULT] = fault_q;
    cfg.cap_status[CAP_ST_WPTR_LSB+:CAP_SLOT_W] = wptr_q;
    cfg.cap_status[CAP_ST_TRIG_PTR_LSB+:CAP_SLOT_W] = trig_ptr_q;
    cfg.cap_status[CAP_ST_POST_LEFT_LSB+:CAP_POST_W] = post_left_q;
  end

  assign cfg.evt_cap_triggered = evt_q;

endmodule
