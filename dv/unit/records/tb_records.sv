module tb_records;
  import sid_pkg::*;
  import sid_record_board_pkg::*;

  localparam string BENCH_NAME = "records_wrap";
  localparam longint WATCHDOG_CYCLES = 1_000_000;
  localparam int POST = 64;
  localparam int SELECTED = 4'b0111;

  logic clk;
  longint cycle;
  int errors;
  int checks;

  sid_cfg_if cfg ();
  sid_pm_if pm ();
  sid_trip_if trip ();
  sid_record_if rec ();
  sid_cap_bus_if bus ();

  // stimulus, changed just after a falling edge
  logic tb_rst_n;
  logic tb_arm;
  logic tb_sw_trigger;
  logic tb_rec_valid;
  logic [CAP_RECORD_W-1:0] tb_rec_data;
  logic tb_read;
  logic [CAP_SLOT_W-1:0] tb_slot;
  logic [CAP_WORD_W-1:0] tb_word;

  // inputs held at one value
  logic clk_cap;
  logic tb_fault_enable;
  logic [CAP_POST_W-1:0] tb_post;
  logic [NUM_AXES-1:0] tb_select;
  logic [NUM_AXES-1:0] tb_tripped;
  logic tb_parked;

  assign tb_fault_enable = 1'b0;
  assign tb_post = CAP_POST_W'(POST);
  assign tb_select = NUM_AXES'(SELECTED);
  assign tb_tripped = '0;
  assign tb_parked = 1'b0;

  `include "sid_cap_bench_inst.svh"

  always @(posedge clk) cycle++;

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("cycle %0d: ERROR %s", cycle, message);
    end
  endfunction

  task automatic next_cycle();
    @(posedge clk);
    @(negedge clk);
  endtask

  // records as a datapath sends them, each axis with its own loop counter
  sid_record_board board = new();
  int counter[NUM_AXES];
  longint sent[NUM_AXES];

  // the ring as the specification fills it: selected records from the ARM to the freeze
  logic [CAP_RECORD_W-1:0] taken[$];
  bit running;
  bit triggered;
  int post_left;
  longint freeze_cycle;

  function automatic logic [CAP_RECORD_W-1:0] make_record(input int axis);
    logic [CAP_RECORD_W-1:0] data;
    data = {$urandom, $urandom, $urandom, $urandom};
    data[RECORD_AXIS_LSB+:2] = 2'(axis);
    data[111:105] = '0;
    counter[axis] = (counter[axis] + 1) % COUNTER_STATES;
    data[RECORD_COUNTER_LSB+:16] = 16'(counter[axis]);
    return data;
  endfunction

  // one record in this cycle and a free cycle after it, the datapath's closest spacing
  task automatic send(input int axis);
    tb_rec_valid = 1'b1;
    tb_rec_data = make_record(axis);
    board.add(tb_rec_data, cycle, 0);
    sent[axis]++;
    if (running && SELECTED[axis]) begin
      taken.push_back(tb_rec_data);
      if (triggered) begin
        post_left--;
        if (post_left == 0) begin
          running = 1'b0;
          freeze_cycle = cycle;
        end
      end
    end
    next_cycle();
    tb_rec_valid = 1'b0;
    next_cycle();
  endtask

  // nine records of axis 0 for each of axes 1, 2 and 3
  int mix_index = 0;

  task automatic send_next();
    case (mix_index % 12)
      3: send(1);
      7: send(2);
      11: send(3);
      default: send(0);
    endcase
    mix_index++;
  endtask

  task automatic window_read(input int slot, output logic [CAP_RECORD_W-1:0] data);
    for (int word = 0; word < 4; word++) begin
      int waited;
      while (bus.busy) next_cycle();
      tb_read = 1'b1;
      tb_slot = CAP_SLOT_W'(slot);
      tb_word = CAP_WORD_W'(word);
      next_cycle();
      tb_read = 1'b0;
      waited = 0;
      while (!bus.done && waited < 8) begin
        next_cycle();
        waited++;
      end
      check(bus.done && !bus.error, $sformatf("window read of slot %0d word %0d: done %b error %b",
                                              slot, word, bus.done, bus.error));
      data[32*word+:32] = bus.rdata;
      next_cycle();
    end
  endtask

  logic [CAP_RECORD_W-1:0] ring[CAP_DEPTH];
  int ring_count;

  // the ring through the board, in age order; returns the records that failed
  function automatic int board_read(input longint cutoff, input int skip_age, input int repeat_age,
                                    input int corrupt_age, output string first_message);
    int failures;
    first_message = "";
    failures = 0;
    board.ring_start(cutoff);
    for (int age = 0; age < ring_count; age++) begin
      logic [CAP_RECORD_W-1:0] data;
      bit found;
      sid_sent_record_t entry;
      if (age == skip_age) continue;
      data = ring[age];
      if (age == corrupt_age) data[5] = !data[5];
      if (!board.ring_match(data, found, entry)) begin
        failures++;
        if (first_message == "") first_message = board.message;
      end
      if (age == repeat_age && !board.ring_match(data, found, entry)) begin
        failures++;
        if (first_message == "") first_message = board.message;
      end
    end
    return failures;
  endfunction

  initial begin
    logic [31:0] status;
    int oldest;
    int wrap_at;
    int second_lap;
    int failures;
    string message;
    errors = 0;
    checks = 0;
    cycle = 0;
    void'($urandom(1));
    tb_rst_n = 1'b0;
    tb_arm = 1'b0;
    tb_sw_trigger = 1'b0;
    tb_rec_valid = 1'b0;
    tb_rec_data = '0;
    tb_read = 1'b0;
    tb_slot = '0;
    tb_word = '0;
    running = 1'b0;
    triggered = 1'b0;
    freeze_cycle = -1;
    foreach (counter[axis]) begin
      counter[axis] = 0;
      sent[axis] = 0;
    end
    // axis 1 starts near the wrap, so it wraps early and twice
    counter[1] = 65400;
    repeat (3) next_cycle();
    tb_rst_n = 1'b1;
    repeat (2) next_cycle();

    tb_arm = 1'b1;
    next_cycle();
    tb_arm = 1'b0;
    next_cycle();
    running = 1'b1;

    // axis 0 past its wrap, then the trigger; the ring freezes POST records later
    while (sent[0] < longint'(COUNTER_STATES + 100)) send_next();
    tb_sw_trigger = 1'b1;
    next_cycle();
    tb_sw_trigger = 1'b0;
    triggered = 1'b1;
    post_left = POST;
    while (running) send_next();
    next_cycle();
    status = cfg.cap_status;
    check(status[1:0] == 2'(CAP_FROZEN) && status[2], $sformatf("CAP_STATUS %08h, not frozen and wrapped",
                                                          status));

    // records go on after the freeze until every counter in the ring has been sent again
    while (sent[0] < longint'(2 * COUNTER_STATES + 400)) send_next();
    $display("records sent: %0d, %0d, %0d, %0d on axes 0 to 3; loop counters now %0d, %0d, %0d, %0d",
             sent[0], sent[1], sent[2], sent[3], counter[0], counter[1], counter[2], counter[3]);

    // read the ring in age order through the window
    status = cfg.cap_status;
    oldest = int'(status[15:8]);
    ring_count = CAP_DEPTH;
    for (int age = 0; age < ring_count; age++) window_read((oldest + age) % CAP_DEPTH, ring[age]);

    // the ring holds the last selected records before the freeze, whatever the board says
    check(taken.size() >= CAP_DEPTH, $sformatf("only %0d records taken", taken.size()));
    for (int age = 0; age < ring_count; age++) begin
      logic [CAP_RECORD_W-1:0] expected;
      expected = taken[taken.size() - CAP_DEPTH + age];
      check(ring[age] == expected, $sformatf("ring record of age %0d differs from the record taken",
                                             age));
    end

    // the ring straddles the wrap of axis 0, and its small counters were sent twice before
    wrap_at = -1;
    second_lap = 0;
    for (int age = 1; age < ring_count; age++) begin
      for (int earlier = age - 1; earlier >= 0; earlier--) begin
        if (ring[earlier][RECORD_AXIS_LSB+:2] != 2'd0) continue;
        if (ring[age][RECORD_AXIS_LSB+:2] == 2'd0 && ring[earlier][RECORD_COUNTER_LSB+:16] == 16'hffff
            && ring[age][RECORD_COUNTER_LSB+:16] == 16'h0) begin
          wrap_at = age;
        end
        break;
      end
    end
    for (int age = 0; age < ring_count; age++) begin
      if (ring[age][RECORD_AXIS_LSB+:2] == 2'd0 && ring[age][RECORD_COUNTER_LSB+:16] < 16'd200) begin
        second_lap++;
      end
    end
    $display("axis 0 wraps from 65535 to 0 at age %0d of the ring; %0d ring records carry a counter used before",
             wrap_at, second_lap);
    check(wrap_at > 0, "the ring does not hold the wrap of axis 0");
    check(second_lap >= 50, $sformatf("only %0d ring records after the wrap", second_lap));

    // the board matches every ring record, in order, across the wrap
    failures = board_read(freeze_cycle + 1, -1, -1, -1, message);
    check(failures == 0, $sformatf("board: %0d ring records not matched, first: %s", failures,
                                   message));
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      $display("board: axis %0d: jobs %0d to %0d, %0d records in the ring", axis,
               board.ring_first[axis], board.ring_last[axis], board.ring_records[axis]);
      check(board.ring_records[axis] > 0 == SELECTED[axis], $sformatf(
            "axis %0d: %0d records in the ring", axis, board.ring_records[axis]));
    end
    for (int age = 0; age < ring_count; age++) begin
      bit found;
      sid_sent_record_t entry;
      if (age == 0) board.ring_start(freeze_cycle + 1);
      void'(board.ring_match(ring[age], found, entry));
      check(found && entry.data == ring[age] && entry.cycle <= freeze_cycle, $sformatf(
            "board matched age %0d to a record sent at %0d", age, entry.cycle));
      // axis 0 started at counter 1, so job c of the first lap is its record c - 1
      if (ring[age][RECORD_AXIS_LSB+:2] == 2'd0) begin
        int job;
        longint order;
        job = int'(ring[age][RECORD_COUNTER_LSB+:16]);
        order = job > COUNTER_STATES / 2 ? longint'(job - 1) : longint'(job + COUNTER_STATES - 1);
        check(entry.order == order, $sformatf("axis 0 job %0d matched to record %0d, sent as %0d",
                                              job, entry.order, order));
      end
    end

    // the board must flag a missing, a repeated, a changed and a foreign record, and a
    // match made without the freeze cycle finds the later records of the same counters
    failures = board_read(freeze_cycle + 1, wrap_at, -1, -1, message);
    $display("one record left out: %0d failures, first: %s", failures, message);
    check(failures > 0, "a record missing from the ring was not flagged");
    failures = board_read(freeze_cycle + 1, -1, wrap_at, -1, message);
    $display("one record repeated: %0d failures, first: %s", failures, message);
    check(failures > 0, "a repeated record was not flagged");
    failures = board_read(freeze_cycle + 1, -1, -1, wrap_at + 3, message);
    $display("one bit changed: %0d failures, first: %s", failures, message);
    check(failures > 0, "a changed record was not flagged");
    failures = board_read(-1, -1, -1, -1, message);
    $display("no freeze cycle: %0d failures, first: %s", failures, message);
    check(failures > 0, "records sent after the freeze were taken for the ring's");
    begin
      logic [CAP_RECORD_W-1:0] foreign;
      bit found;
      sid_sent_record_t entry;
      foreign = ring[0];
      foreign[RECORD_AXIS_LSB+:2] = 2'd3;
      foreign[RECORD_COUNTER_LSB+:16] = 16'(counter[3] + 5);
      board.ring_start(freeze_cycle + 1);
      check(!board.ring_match(foreign, found, entry) && !found,
            "a record that was never sent was matched");
      $display("a record never sent: %s", board.message);
    end

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED records_wrap (%0d checks)", checks);
    end else begin
      $display("TEST FAILED records_wrap (%0d errors, %0d checks)", errors, checks);
      $error("records_wrap failed");
    end
    $finish;
  end

endmodule
