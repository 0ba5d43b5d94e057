// encoder pins and angle status of axis 0, sampled at the falling edge: the first cycle
// after a mark in which each one changed
localparam int INDEX_CPR = 400;
localparam int INDEX_POLES = 2;
localparam int INDEX_TOLERANCE = 1;

// cycles from Z rising at the pin to the capture and to the completed check, GLITCH 0
localparam int INDEX_CAPTURE = 4;
localparam int INDEX_CHECKED = 7;

bit index_on = 1'b0;
logic index_z_q;
logic [1:0] index_ab_q;
logic [31:0] index_pos_q;
logic [31:0] index_flags_q;
logic [31:0] index_dev_q;
logic index_live_q;
logic index_latched_q;
longint index_z_rise;
longint index_ab_both;
longint index_ab_one;
longint index_event;
longint index_pos_change;
longint index_dev_change;
longint index_illegal_rise;
longint index_illegal_fall;
longint index_count_rise;
longint index_count_fall;
longint index_live_rise;
longint index_live_fall;
longint index_latched_rise;

function automatic void index_first(inout longint at);
  if (at < 0) at = cycle;
endfunction

always @(negedge clk) begin
  if (index_on) begin
    logic [1:0] ab;
    logic [31:0] flags;
    logic live;
    logic latched;
    ab = {enc_a[0], enc_b[0]};
    flags = u_dut.cfg.enc_status[0][4];
    live = u_dut.cfg.prot_status[0][1][CAUSE_ENCODER];
    latched = u_dut.cfg.prot_status[0][0][CAUSE_ENCODER];
    if (enc_z[0] === 1'b1 && index_z_q !== 1'b1) index_first(index_z_rise);
    if (ab[0] !== index_ab_q[0] && ab[1] !== index_ab_q[1]) index_first(index_ab_both);
    else if (ab !== index_ab_q) index_first(index_ab_one);
    if (u_dut.cfg.evt_index[0] === 1'b1) index_first(index_event);
    if (u_dut.cfg.enc_status[0][1] !== index_pos_q) index_first(index_pos_change);
    if (u_dut.cfg.enc_status[0][6] !== index_dev_q) index_first(index_dev_change);
    if (flags[5] === 1'b1 && index_flags_q[5] !== 1'b1) index_first(index_illegal_rise);
    if (flags[5] !== 1'b1 && index_flags_q[5] === 1'b1) index_first(index_illegal_fall);
    if (flags[6] === 1'b1 && index_flags_q[6] !== 1'b1) index_first(index_count_rise);
    if (flags[6] !== 1'b1 && index_flags_q[6] === 1'b1) index_first(index_count_fall);
    if (live === 1'b1 && index_live_q !== 1'b1) index_first(index_live_rise);
    if (live !== 1'b1 && index_live_q === 1'b1) index_first(index_live_fall);
    if (latched === 1'b1 && index_latched_q !== 1'b1) index_first(index_latched_rise);
    index_z_q = enc_z[0];
    index_ab_q = ab;
    index_pos_q = u_dut.cfg.enc_status[0][1];
    index_flags_q = flags;
    index_dev_q = u_dut.cfg.enc_status[0][6];
    index_live_q = live;
    index_latched_q = latched;
  end
end

// the changes are looked for from the next falling edge on
task automatic index_mark();
  @(posedge clk);
  index_z_q = enc_z[0];
  index_ab_q = {enc_a[0], enc_b[0]};
  index_pos_q = u_dut.cfg.enc_status[0][1];
  index_flags_q = u_dut.cfg.enc_status[0][4];
  index_dev_q = u_dut.cfg.enc_status[0][6];
  index_live_q = u_dut.cfg.prot_status[0][1][CAUSE_ENCODER];
  index_latched_q = u_dut.cfg.prot_status[0][0][CAUSE_ENCODER];
  index_z_rise = -1;
  index_ab_both = -1;
  index_ab_one = -1;
  index_event = -1;
  index_pos_change = -1;
  index_dev_change = -1;
  index_illegal_rise = -1;
  index_illegal_fall = -1;
  index_count_rise = -1;
  index_count_fall = -1;
  index_live_rise = -1;
  index_live_fall = -1;
  index_latched_rise = -1;
  index_on = 1'b1;
endtask

// cycle of a change counted from the rise of Z at the pin, for the messages
function automatic string index_at(input longint at);
  if (at < 0) return "none";
  if (at < index_z_rise) return $sformatf("t1-%0d", index_z_rise - at);
  return $sformatf("t1+%0d", at - index_z_rise);
endfunction

// A Z pulse of eight cycles at the pin and, when illegal_delay is not negative, a change of A
// and B together that many cycles after Z rises. Every change goes 1 ps past a rising edge and
// reaches the pin at the next one.
task automatic index_pulse(input int illegal_delay);
  index_mark();
  g_axis[0].u_enc.settle();
  g_axis[0].u_enc.glitch_mask[2] = 1'b1;
  for (int step = 0; step < 8; step++) begin
    if (step == illegal_delay) g_axis[0].u_enc.jump(2);
    @(posedge clk);
  end
  g_axis[0].u_enc.settle();
  g_axis[0].u_enc.glitch_mask[2] = 1'b0;
  wait_cycles(40);
endtask

// legal counts, one every four cycles
task automatic index_move(input int counts);
  for (int step = 0; step < (counts < 0 ? -counts : counts); step++) begin
    g_axis[0].u_enc.jump(counts < 0 ? -1 : 1);
    wait_cycles(4);
  end
  wait_cycles(20);
endtask

task automatic index_read(input int word, output logic [31:0] data);
  bus_read(status_addr(0, ST_ENC_FIRST + word), data);
endtask

task automatic index_expect_position(input int expected, input string label);
  logic [31:0] data;
  index_read(0, data);
  check(data[23:0] == 24'(expected), $sformatf(
        "%s: POSITION %0d, expected %0d", label, data[23:0], expected));
endtask

// an index at the reference position, nothing else: its check passes and clears both flags
task automatic index_clean(input string label);
  logic [31:0] data;
  index_pulse(-1);
  index_read(4, data);
  check(data[4] && !data[5] && !data[6], $sformatf(
        "%s: ENC_FLAGS %08h after an index at the reference (INDEX_SEEN, no ILLEGAL, no COUNT_ERROR)",
        label,
        data
        ));
  index_read(1, data);
  check(data[23:0] == 10, $sformatf("%s: INDEX_POS %0d, expected 10", label, data[23:0]));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(4);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("%s: latched causes %05h after the re-arm", label, data));
  index_on = 1'b0;
endtask

// Z at the reference position rises at the pin in t1, and A and B change together in t1 + delay.
// The illegal transition comes after the index, so its check must not clear the flag.
task automatic index_illegal_after(input int delay);
  logic [31:0] previous;
  logic [31:0] data;
  string label;
  label = $sformatf("illegal at t1+%0d", delay);
  index_read(5, previous);
  index_pulse(delay);
  check(index_ab_both - index_z_rise == delay && index_ab_one < 0, $sformatf(
        "%s: A and B changed together at the pin in %s (one alone in %s)",
        label,
        index_at(index_ab_both),
        index_at(index_ab_one)
        ));
  note($sformatf(
       "%s: index event %s, INDEX_POS %s, ILLEGAL up %s down %s, live cause up %s down %s, latched %s",
       label,
       index_at(index_event),
       index_at(index_pos_change),
       index_at(index_illegal_rise),
       index_at(index_illegal_fall),
       index_at(index_live_rise),
       index_at(index_live_fall),
       index_at(index_latched_rise)
       ));
  index_read(5, data);
  check(data[15:0] == previous[15:0] + 1, $sformatf(
        "%s: ILLEGAL_COUNT went from %0d to %0d", label, previous[15:0], data[15:0]));
  index_expect_position(10, label);
  index_read(1, data);
  check(data[23:0] == 10, $sformatf("%s: INDEX_POS %0d, expected 10", label, data[23:0]));
  index_read(4, data);
  check(!data[6], $sformatf("%s: COUNT_ERROR set by an index at the reference", label));

  // the flag rises four cycles after the pins; only a transition after the index outlives
  // its check, and the fault latches in either case
  check(index_illegal_rise - index_ab_both == 4, $sformatf(
        "%s: ILLEGAL rose %s, A and B changed at the pin in %s, expected four cycles later",
        label,
        index_at(index_illegal_rise),
        index_at(index_ab_both)
        ));
  if (delay == 0) begin
    check(!data[5] && index_illegal_fall - index_z_rise == INDEX_CHECKED, $sformatf(
          "%s: ENC_FLAGS %08h, ILLEGAL fell %s, expected cleared by the check in t1+%0d",
          label,
          data,
          index_at(index_illegal_fall),
          INDEX_CHECKED
          ));
  end else begin
    check(data[5] && index_illegal_fall < 0, $sformatf(
          "%s: ENC_FLAGS.ILLEGAL reads %0d (ENC_FLAGS %08h, rose %s, fell %s)",
          label,
          data[5],
          data,
          index_at(index_illegal_rise),
          index_at(index_illegal_fall)
          ));
    bus_read(status_addr(0, ST_PROT_FIRST + 1), data);
    check(data[CAUSE_ENCODER], $sformatf("%s: encoder cause not live (PROT_LIVE %05h)", label,
                                         data));
  end
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data[CAUSE_ENCODER], $sformatf("%s: encoder cause not latched (PROT_LATCHED %05h)",
                                       label, data));
  index_on = 1'b0;
endtask

// an index five counts from the reference: captured with the index event, then the check
// gives the deviation, the count flag and the live cause together, latched a cycle later
task automatic index_deviation();
  logic [31:0] previous;
  logic [31:0] data;
  string label;
  label = "index 5 counts from the reference";
  index_move(5);
  index_expect_position(15, label);
  index_read(5, previous);
  index_pulse(-1);
  note($sformatf(
       "%s: index event %s, INDEX_POS %s, INDEX_DEV %s, COUNT_ERROR %s, live cause %s, latched %s",
       label,
       index_at(index_event),
       index_at(index_pos_change),
       index_at(index_dev_change),
       index_at(index_count_rise),
       index_at(index_live_rise),
       index_at(index_latched_rise)
       ));
  check(index_event - index_z_rise == INDEX_CAPTURE, $sformatf(
        "%s: index event %s, expected t1+%0d", label, index_at(index_event), INDEX_CAPTURE));
  check(index_pos_change - index_z_rise == INDEX_CAPTURE, $sformatf(
        "%s: INDEX_POS changed %s, expected t1+%0d", label, index_at(index_pos_change),
        INDEX_CAPTURE));
  check(index_count_rise - index_z_rise == INDEX_CHECKED, $sformatf(
        "%s: COUNT_ERROR rose %s, expected t1+%0d", label, index_at(index_count_rise),
        INDEX_CHECKED));
  check(index_dev_change - index_z_rise == INDEX_CHECKED, $sformatf(
        "%s: INDEX_DEV changed %s, expected t1+%0d", label, index_at(index_dev_change),
        INDEX_CHECKED));
  check(index_live_rise - index_z_rise == INDEX_CHECKED, $sformatf(
        "%s: live encoder cause rose %s, expected t1+%0d", label, index_at(index_live_rise),
        INDEX_CHECKED));
  check(index_latched_rise - index_z_rise == INDEX_CHECKED + 1, $sformatf(
        "%s: encoder cause latched %s, expected t1+%0d", label, index_at(index_latched_rise),
        INDEX_CHECKED + 1));
  index_read(1, data);
  check(data[23:0] == 15, $sformatf("%s: INDEX_POS %0d, expected 15", label, data[23:0]));
  index_read(6, data);
  check($signed(data) == 5, $sformatf("%s: INDEX_DEV %0d, expected 5", label, $signed(data)));
  index_read(4, data);
  check(data[6] && !data[5], $sformatf("%s: ENC_FLAGS %08h, expected COUNT_ERROR alone", label,
                                       data));
  index_read(5, data);
  check(data[31:16] == previous[31:16] + 1, $sformatf(
        "%s: INDEX_ERRORS went from %0d to %0d", label, previous[31:16], data[31:16]));
  bus_read(status_addr(0, ST_PROT_FIRST + 1), data);
  check(data[CAUSE_ENCODER], $sformatf("%s: PROT_LIVE %05h without the encoder cause", label, data));
  index_on = 1'b0;

  // back at the reference, a passing check clears the count flag
  index_move(-5);
  index_expect_position(10, "back at the reference");
  index_pulse(-1);
  index_read(4, data);
  check(!data[6], $sformatf("back at the reference: ENC_FLAGS %08h, COUNT_ERROR not cleared",
                            data));
  index_read(6, data);
  check(data == 0, $sformatf("back at the reference: INDEX_DEV %0d, expected 0", $signed(data)));
  index_on = 1'b0;
endtask

// CPR 400, two pole pairs, no glitch filter, index and illegal checks with a tolerance of 1
task automatic test_index_illegal();
  logic [31:0] data;

  // encoder model: still rotor, Z driven by the test alone
  plant_set_speed(0, 0.0);
  g_axis[0].u_enc.counts_per_rev = INDEX_CPR;
  g_axis[0].u_enc.pole_pairs = INDEX_POLES;
  g_axis[0].u_enc.index_enable = 1'b0;
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 0), 32'(INDEX_CPR));
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 1), 32'(INDEX_POLES));
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 3), 32'd0);
  bus_write(cfg_addr(0, CFG_ENC_FIRST + 4),
            32'(INDEX_TOLERANCE) | (32'h1 << 24) | (32'h1 << 26));
  bus_write(cfg_addr(0, CFG_PROT_FIRST + 0), 32'h1 << CAUSE_ENCODER);
  wait_cycles(400);
  index_read(4, data);
  check(data[0] && !data[1] && !data[4], $sformatf(
        "ENC_FLAGS %08h after the setup (READY, no CFG_ERROR, no index yet)", data));
  bus_write(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_REARM);
  wait_cycles(4);
  bus_read(status_addr(0, ST_PROT_FIRST + 0), data);
  check(data == 0, $sformatf("latched causes %05h after the first re-arm", data));

  // first index at position 10 sets the reference
  index_expect_position(0, "after the setup");
  index_move(10);
  index_expect_position(10, "ten counts up");
  index_clean("first index");

  for (int delay = 1; delay <= 4; delay++) begin
    index_illegal_after(delay);
    index_clean($sformatf("clean index after the illegal at t1+%0d", delay));
  end
  index_illegal_after(0);
  index_clean("clean index after the illegal at t1+0");
  index_deviation();
endtask

`SID_TEST("index_illegal", test_index_illegal())
