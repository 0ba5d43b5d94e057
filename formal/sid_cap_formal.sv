module sid_cap_formal
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic arm,
    input logic fault_enable,
    input logic [CAP_POST_W-1:0] post_count,
    input logic sw_trigger,
    input logic [NUM_AXES-1:0] capture_select,
    input logic [NUM_AXES-1:0] tripped,
    input logic parked,
    input logic rec_valid,
    input logic [CAP_RECORD_W-1:0] rec_data,
    input logic bus_read,
    input logic [CAP_SLOT_W-1:0] bus_slot,
    input logic [CAP_WORD_W-1:0] bus_word
);

  localparam int DEPTH = 4;
  localparam int SLOT_W = $clog2(DEPTH);
  localparam int REC_AXIS_LSB = 96;
  localparam int AGE_W = 2;

  // unit under proof, with the memory on the ungated clock
  sid_cfg_if cfg ();
  sid_pm_if pm ();
  sid_trip_if trip ();
  sid_record_if rec ();
  sid_cap_bus_if bus ();

  always_comb begin
    cfg.cap_ctrl = '0;
    cfg.cap_ctrl[CAP_CTRL_ARM] = arm;
    cfg.cap_ctrl[CAP_CTRL_FAULT_TRIGGER] = fault_enable;
    cfg.cap_ctrl[CAP_CTRL_POST_LSB+:CAP_POST_W] = post_count;
    cfg.cap_trigger_sw = sw_trigger;
    cfg.capture_select = capture_select;
    trip.tripped = tripped;
    trip.override = tripped;
    trip.released = '0;
    pm.parked = parked;
    pm.en_cap = 1'b1;
    rec.valid = rec_valid;
    rec.data = rec_data;
    bus.read = bus_read;
    bus.slot = bus_slot;
    bus.word = bus_word;
  end

  sid_cap #(
      .DEPTH(DEPTH)
  ) u_cap (
      .clk_i(clk_i),
      .clk_cap_i(clk_i),
      .rst_ni(rst_ni),
      .cfg(cfg),
      .pm(pm),
      .trip(trip),
      .rec(rec),
      .bus(bus)
  );

  // reset in the first cycle, free afterwards
  logic initialized = 1'b0;
  logic rst_q;

  always_ff @(posedge clk_i) begin
    initialized <= 1'b1;
    rst_q <= rst_ni;
  end

  always_comb begin
    if (!initialized) begin
      assume (!rst_ni);
    end
  end

  logic checking;
  assign checking = initialized && rst_ni && rst_q;

  // datapath and host as the specification promises them
  logic rec_valid_q;
  logic [CAP_RECORD_W-1:0] rec_data_q;

  always_ff @(posedge clk_i) begin
    rec_valid_q <= rec_valid;
    rec_data_q  <= rec_data;
  end

  assume property (@(posedge clk_i) !initialized || !rec_valid_q || !rec_valid);
  assume property (@(posedge clk_i) !initialized || !rec_valid_q || (rec_data == rec_data_q));
  assume property (@(posedge clk_i) !bus_read || !bus.busy);
  assume property (@(posedge clk_i) 32'(bus_slot) < DEPTH);

  // reference ring from the specification
  sid_cap_state_e model_state_q;
  logic [SLOT_W-1:0] model_wptr_q;
  logic model_wrapped_q;
  logic [SLOT_W-1:0] model_trig_ptr_q;
  logic [CAP_POST_W-1:0] model_post_left_q;
  logic model_fault_q;
  logic [NUM_AXES-1:0] model_tripped_q;
  logic model_event_q;
  logic model_frozen_q;

  logic model_recording;
  logic taken;
  logic fault_start;
  logic model_trigger;

  assign model_recording = (model_state_q == CAP_RUN) || (model_state_q == CAP_POST);
  assign taken = rst_ni && rec_valid && capture_select[rec_data[REC_AXIS_LSB+:AXIS_W]]
              && model_recording && !parked && !arm;
  assign fault_start = fault_enable && |(tripped & ~model_tripped_q & capture_select);
  assign model_trigger = (model_state_q == CAP_RUN) && !arm && (sw_trigger || fault_start);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_state_q <= CAP_IDLE;
      model_wptr_q <= '0;
      model_wrapped_q <= 1'b0;
      model_trig_ptr_q <= '0;
      model_post_left_q <= '0;
      model_fault_q <= 1'b0;
      model_tripped_q <= '0;
      model_event_q <= 1'b0;
    end else begin
      model_tripped_q <= tripped;
      model_event_q   <= 1'b0;
      if (arm) begin
        model_state_q <= CAP_RUN;
        model_wptr_q <= '0;
        model_wrapped_q <= 1'b0;
        model_trig_ptr_q <= '0;
        model_post_left_q <= '0;
        model_fault_q <= 1'b0;
      end else begin
        if (taken) begin
          model_wptr_q <= model_wptr_q + 1'b1;
          if (32'(model_wptr_q) == DEPTH - 1) begin
            model_wrapped_q <= 1'b1;
          end
        end
        if (model_trigger) begin
          model_trig_ptr_q <= model_wptr_q + SLOT_W'(taken);
          model_post_left_q <= post_count;
          model_fault_q <= fault_start;
          model_state_q <= (post_count == '0) ? CAP_FROZEN : CAP_POST;
          model_event_q <= post_count == '0;
        end else if (model_state_q == CAP_POST && taken) begin
          model_post_left_q <= model_post_left_q - 1'b1;
          if (model_post_left_q == CAP_POST_W'(1)) begin
            model_state_q <= CAP_FROZEN;
            model_event_q <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    model_frozen_q <= model_state_q == CAP_FROZEN;
  end

  // expected memory: slots written since the last ARM and their records
  logic model_write_q;
  logic [SLOT_W-1:0] model_write_slot_q;
  logic model_write_wrapped_q;
  logic [DEPTH-1:0] written_q;
  logic [CAP_RECORD_W-1:0] shadow_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_write_q <= 1'b0;
      written_q <= '0;
    end else begin
      model_write_q <= taken;
      if (taken) begin
        model_write_slot_q <= model_wptr_q;
        model_write_wrapped_q <= model_wrapped_q;
      end
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (arm) begin
          written_q[slot] <= 1'b0;
        end else if (model_write_q && 32'(model_write_slot_q) == slot) begin
          written_q[slot] <= 1'b1;
        end
      end
    end
    if (model_write_q) begin
      shadow_q[model_write_slot_q] <= rec_data_q;
    end
  end

  // expected window reads: the memory is read in the first cycle after the request without a write
  logic read_wait_q;
  logic [SLOT_W-1:0] read_slot_q;
  logic [CAP_WORD_W-1:0] read_word_q;
  logic [AGE_W-1:0] read_age_q;
  logic parked_q;
  logic memory_read;
  logic read_allowed;
  logic answer_q;
  logic answer_error_q;
  logic [CAP_RECORD_W-1:0] answer_record_q;
  logic [CAP_WORD_W-1:0] answer_word_q;
  logic [31:0] answer_data;

  assign memory_read  = read_wait_q && !model_write_q;
  assign read_allowed = !parked_q && written_q[read_slot_q];
  assign answer_data  = answer_record_q[32*answer_word_q+:32];

  always_ff @(posedge clk_i) begin
    parked_q <= parked;
    if (!rst_ni) begin
      read_wait_q <= 1'b0;
      read_age_q <= '0;
      answer_q <= 1'b0;
      answer_error_q <= 1'b0;
    end else begin
      if (bus_read) begin
        read_wait_q <= 1'b1;
        read_slot_q <= SLOT_W'(bus_slot);
        read_word_q <= bus_word;
        read_age_q  <= AGE_W'(1);
      end else if (memory_read) begin
        read_wait_q <= 1'b0;
      end else if (read_wait_q && read_age_q != '1) begin
        read_age_q <= read_age_q + 1'b1;
      end
      answer_q <= memory_read;
      answer_error_q <= memory_read && !read_allowed;
      answer_record_q <= shadow_q[read_slot_q];
      answer_word_q <= read_word_q;
    end
  end

  // memory port as seen by the macro
  logic ram_write;
  logic ram_read;

  assign ram_write = u_cap.u_ram.ce_i && u_cap.u_ram.we_i;
  assign ram_read  = u_cap.u_ram.ce_i && !u_cap.u_ram.we_i;

  // every kept record is written once, in the next cycle, into the next slot, and nothing else
  assert property (@(posedge clk_i) !checking || (ram_write == model_write_q));
  assert property (@(posedge clk_i) !checking || !model_write_q ||
                   (u_cap.u_ram.addr_i == model_write_slot_q));
  assert property (@(posedge clk_i) !checking || !model_write_q || (u_cap.u_ram.wdata_i == rec_data_q));

  // a frozen ring is not written
  assert property (@(posedge clk_i) !checking || !model_frozen_q ||
                   (model_state_q != CAP_FROZEN) || !ram_write);

  // host reads yield to record writes and wait for at most one
  assert property (@(posedge clk_i) !checking || (ram_read == (memory_read && read_allowed)));
  assert property (@(posedge clk_i) !checking || !ram_read || (u_cap.u_ram.addr_i == read_slot_q));
  assert property (@(posedge clk_i) !checking || !read_wait_q || (read_age_q == AGE_W'(1)) ||
                   memory_read);

  // answers
  assert property (@(posedge clk_i) !checking || (bus.busy == (read_wait_q || answer_q)));
  assert property (@(posedge clk_i) !checking || (bus.done == answer_q));
  assert property (@(posedge clk_i) !checking || !answer_q || (bus.error == answer_error_q));
  assert property (@(posedge clk_i) !checking || !answer_q ||
                   (bus.rdata == (answer_error_q ? '0 : answer_data)));

  // the capture clock is requested for every memory access
  logic clock_q;

  always_ff @(posedge clk_i) begin
    clock_q <= pm.cap_busy && !parked;
  end

  assert property (@(posedge clk_i) !checking || !u_cap.u_ram.ce_i || clock_q);

  // status and event
  assert property (@(posedge clk_i) !checking ||
                   (cfg.cap_status[CAP_ST_STATE_LSB+:2] == model_state_q));
  assert property (@(posedge clk_i) !checking ||
                   (cfg.cap_status[CAP_ST_WPTR_LSB+:CAP_SLOT_W] == CAP_SLOT_W'(model_wptr_q)));
  assert property (@(posedge clk_i) !checking || (cfg.cap_status[CAP_ST_WRAPPED] == model_wrapped_q));
  assert property (@(posedge clk_i) !checking ||
                   (cfg.cap_status[CAP_ST_TRIG_PTR_LSB+:CAP_SLOT_W] == CAP_SLOT_W'(model_trig_ptr_q)));
  assert property (@(posedge clk_i) !checking ||
                   (cfg.cap_status[CAP_ST_POST_LEFT_LSB+:CAP_POST_W] == model_post_left_q));
  assert property (@(posedge clk_i) !checking || (cfg.cap_status[CAP_ST_FAULT] == model_fault_q));
  assert property (@(posedge clk_i) !checking || (cfg.evt_cap_triggered == model_event_q));

  // induction helpers: the memory and the read register hold what the model expects
  logic [DEPTH-1:0][CAP_RECORD_W-1:0] memory_words;
  logic [DEPTH-1:0][CAP_RECORD_W-1:0] shadow_words;

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    assign memory_words[slot] = u_cap.u_ram.g_flops.mem_q[slot];
    assign shadow_words[slot] = shadow_q[slot];

    assert property (@(posedge clk_i) !initialized || !rst_q || !written_q[slot] ||
                     (memory_words[slot] == shadow_words[slot]));

    // written slots against the ring pointer, the slot in its write cycle apart
    assert property (@(posedge clk_i) !checking || (written_q[slot] == (
        (model_write_q && model_write_slot_q == SLOT_W'(slot)) ? model_write_wrapped_q :
        (model_wrapped_q || SLOT_W'(slot) < model_wptr_q))));
  end

  assert property (@(posedge clk_i) !checking || !model_write_q || rec_valid_q);
  assert property (@(posedge clk_i) !checking || !model_write_q ||
                   (model_write_slot_q + 1'b1 == model_wptr_q));
  assert property (@(posedge clk_i) !checking || (u_cap.tripped_q == model_tripped_q));
  assert property (@(posedge clk_i) !checking || (u_cap.read_q == read_wait_q));
  assert property (@(posedge clk_i) !checking || !read_wait_q || (u_cap.read_slot_q == read_slot_q));
  assert property (@(posedge clk_i) !checking || !read_wait_q || (u_cap.read_word_q == read_word_q));
  assert property (@(posedge clk_i) !checking || !answer_q || (u_cap.read_word_q == answer_word_q));
  assert property (@(posedge clk_i) !checking || !read_wait_q || model_write_q ||
                   (u_cap.ok_q == read_allowed));
  assert property (@(posedge clk_i) !checking || !answer_q || answer_error_q ||
                   (u_cap.u_ram.rdata_o == answer_record_q));

endmodule
