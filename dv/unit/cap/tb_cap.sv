module tb_cap;
  import sid_pkg::*;

  localparam string BENCH_NAME = "tb_cap";
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int RING = 256;

  typedef enum int {
    M_IDLE = 0,
    M_RUN = 1,
    M_POST = 2,
    M_FROZEN = 3
  } model_state_e;

  logic clk;
  logic clk_cap;
  longint cycle;
  int errors;

  sid_cfg_if cfg ();
  sid_pm_if pm ();
  sid_trip_if trip ();
  sid_record_if rec ();
  sid_cap_bus_if bus ();

  task automatic fail(input string text);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", cycle, text);
  endtask

  // stimulus, changed just after a falling edge
  logic tb_rst_n;
  logic tb_arm;
  logic tb_fault_enable;
  logic [7:0] tb_post;
  logic tb_sw_trigger;
  logic [NUM_AXES-1:0] tb_select;
  logic [NUM_AXES-1:0] tb_tripped;
  logic tb_parked;
  logic tb_rec_valid;
  logic [CAP_RECORD_W-1:0] tb_rec_data;
  logic tb_read;
  logic [7:0] tb_slot;
  logic [1:0] tb_word;

  `include "sid_cap_bench_inst.svh"

  // independent model: records counted from the last arm, slot = count modulo the ring size
  model_state_e m_state;
  int m_count;
  int m_trig_index;
  int m_post_left;
  bit m_fault;
  bit m_evt;
  logic [CAP_RECORD_W-1:0] m_mem[RING];
  bit m_mem_known[RING];
  logic [NUM_AXES-1:0] m_tripped_prev;
  bit m_parked_prev;

  bit m_write;
  int m_write_slot;
  logic [CAP_RECORD_W-1:0] m_write_data;

  bit m_read_wait;
  int m_read_slot;
  int m_read_word;
  bit m_done;
  bit m_done_error;
  bit m_done_known;
  bit m_after_reset;
  logic [31:0] m_done_data;
  longint m_read_start;

  // figures of the run
  longint n_records;
  longint n_dropped;
  longint n_reads;
  longint n_read_errors;
  longint n_delayed;
  longint n_freezes;
  longint n_fault_freezes;
  longint n_wraps;
  longint n_clock_cycles;
  longint cap_edges;

  always @(posedge clk_cap) cap_edges++;

  task automatic model_reset();
    m_state = M_IDLE;
    m_count = 0;
    m_trig_index = 0;
    m_post_left = 0;
    m_fault = 0;
    m_evt = 0;
    m_tripped_prev = '0;
    m_write = 0;
    m_read_wait = 0;
    m_done = 0;
  endtask

  function automatic logic [31:0] expected_status();
    logic [31:0] value;
    value = '0;
    value[1:0] = 2'(m_state);
    value[2] = m_count >= RING;
    value[3] = m_fault;
    value[15:8] = 8'(m_count % RING);
    value[23:16] = 8'(m_trig_index % RING);
    value[31:24] = 8'(m_post_left);
    return value;
  endfunction

  task automatic compare_outputs();
    bit access;
    bit read_ok;
    if (cfg.cap_status !== expected_status()) begin
      fail($sformatf("status %08h, model %08h", cfg.cap_status, expected_status()));
    end
    if (cfg.evt_cap_triggered !== m_evt) fail("capture event");
    if (bus.done !== m_done) fail($sformatf("done %b, model %b", bus.done, m_done));
    if (m_done) begin
      if (bus.error !== m_done_error) fail($sformatf("read error %b, model %b", bus.error, m_done_error));
      if (!m_done_error && m_done_known && bus.rdata !== m_done_data) begin
        fail($sformatf("read data %08h, model %08h", bus.rdata, m_done_data));
      end
    end
    if (bus.busy !== (m_read_wait || m_done)) fail("busy");

    // the memory is clocked exactly in its access cycles
    read_ok = m_read_wait && !m_write && !m_parked_prev
            && (m_count >= RING || m_read_slot < m_count);
    access = m_write || read_ok;
    // the enable register leaves reset set, so the first cycle after a reset is clocked too
    if (m_after_reset) access = 1;
    m_after_reset = 0;
    if (pm.en_cap !== access) fail($sformatf("capture clock enable %b, model %b", pm.en_cap, access));
    if (access) n_clock_cycles++;
  endtask

  task automatic model_step();
    int axis;
    bit accept;
    bit trigger;
    bit fault_hit;
    bit freeze;
    logic [NUM_AXES-1:0] rise;

    // done and the memory access of this cycle
    m_done = 0;
    if (m_write) begin
      m_mem[m_write_slot] = m_write_data;
      m_mem_known[m_write_slot] = 1;
      if (m_read_wait) n_delayed++;
    end else if (m_read_wait) begin
      m_done = 1;
      m_done_error = m_parked_prev || !(m_count >= RING || m_read_slot < m_count);
      m_done_known = m_mem_known[m_read_slot];
      m_done_data = m_mem[m_read_slot][32*m_read_word+:32];
      if (m_done_error) n_read_errors++;
      m_read_wait = 0;
      if (cycle - m_read_start > 2) fail("read waited more than one record write");
    end
    m_write = 0;

    // record and triggers of this cycle
    axis = int'(rec.data[97:96]);
    accept = rec.valid && cfg.capture_select[axis] && (m_state == M_RUN || m_state == M_POST)
           && !pm.parked && !cfg.cap_ctrl[CAP_CTRL_ARM];
    if (rec.valid && !accept) n_dropped++;
    rise = trip.tripped & ~m_tripped_prev;
    fault_hit = cfg.cap_ctrl[CAP_CTRL_FAULT_TRIGGER] && ((rise & cfg.capture_select) != 0);
    trigger = m_state == M_RUN && !cfg.cap_ctrl[CAP_CTRL_ARM] && (cfg.cap_trigger_sw || fault_hit);
    freeze = 0;

    if (accept) begin
      m_write = 1;
      m_write_slot = m_count % RING;
      m_write_data = rec.data;
      m_count++;
      n_records++;
      if (m_count % RING == 0) n_wraps++;
    end

    if (cfg.cap_ctrl[CAP_CTRL_ARM]) begin
      m_state = M_RUN;
      m_count = 0;
      m_trig_index = 0;
      m_post_left = 0;
      m_fault = 0;
    end else if (trigger) begin
      m_trig_index = m_count;
      m_fault = fault_hit;
      m_post_left = int'(cfg.cap_ctrl[CAP_CTRL_POST_LSB+:8]);
      if (m_post_left == 0) begin
        m_state = M_FROZEN;
        freeze = 1;
      end else begin
        m_state = M_POST;
      end
    end else if (m_state == M_POST && accept) begin
      m_post_left--;
      if (m_post_left == 0) begin
        m_state = M_FROZEN;
        freeze = 1;
      end
    end
    if (freeze) begin
      n_freezes++;
      if (m_fault) n_fault_freezes++;
    end
    m_evt = freeze;

    // host request
    if (bus.read) begin
      if (m_read_wait || m_done) fail("testbench requested while busy");
      m_read_wait = 1;
      m_read_slot = int'(bus.slot);
      m_read_word = int'(bus.word);
      m_read_start = cycle;
      n_reads++;
    end

    m_tripped_prev = trip.tripped;
    m_parked_prev = pm.parked;
  endtask

  bit model_started;

  always @(posedge clk) begin
    if (model_started) begin
      if (!tb_rst_n) begin
        model_reset();
        m_parked_prev = pm.parked;
        m_after_reset = 1;
      end else begin
        compare_outputs();
        model_step();
      end
    end
    cycle++;
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic idle_inputs();
    tb_arm = 0;
    tb_sw_trigger = 0;
    tb_rec_valid = 0;
    tb_read = 0;
  endtask

  // one cycle of random stimulus; records at least two cycles apart, data held until the next
  int record_gap;

  task automatic random_cycle(input int record_rate, input int read_rate);
    tb_arm = 0;
    tb_sw_trigger = 0;
    tb_read = 0;
    tb_rec_valid = 0;
    record_gap++;
    // the datapath sends no record while the block is parked
    if (record_gap >= 2 && !tb_parked && $urandom_range(record_rate) == 0) begin
      tb_rec_valid = 1;
      tb_rec_data = {$urandom, $urandom, $urandom, $urandom};
      record_gap = 0;
    end
    if (!bus.busy && !m_read_wait && !m_done && $urandom_range(read_rate) == 0) begin
      tb_read = 1;
      tb_word = 2'($urandom);
      if ($urandom_range(3) != 0 && m_count > 0) begin
        tb_slot = 8'(m_count - 1 - $urandom_range(m_count > RING ? RING - 1 : m_count - 1));
      end else begin
        tb_slot = 8'($urandom);
      end
    end
  endtask

  task automatic run_random(input int cycles, input int record_rate, input int read_rate,
                            input int trigger_rate);
    for (int i = 0; i < cycles; i++) begin
      random_cycle(record_rate, read_rate);
      if ($urandom_range(300) == 0) tb_select = 4'($urandom);
      if ($urandom_range(8 * trigger_rate) == 0) tb_sw_trigger = 1;
      if ($urandom_range(trigger_rate) == 0) tb_tripped[$urandom_range(NUM_AXES - 1)] ^= 1'b1;
      if ($urandom_range(600) == 0) tb_fault_enable = $urandom_range(1);
      if ($urandom_range(600) == 0) tb_post = 8'($urandom_range(300) > 255 ? 0 : $urandom_range(255));
      if (m_state == M_FROZEN && $urandom_range(200) == 0) tb_arm = 1;
      if ($urandom_range(20000) == 0) tb_arm = 1;
      if ($urandom_range(4000) == 0) begin
        tb_parked = !tb_parked;
        tb_rec_valid = 0;
      end
      if (tb_parked && $urandom_range(100) == 0) tb_parked = 0;
      tb_rst_n = $urandom_range(8000) != 0;
      wait_cycles(1);
    end
    tb_rst_n = 1;
    tb_parked = 0;
    idle_inputs();
    wait_cycles(4);
  endtask

  // directed: read racing a record write of the same slot
  task automatic test_race();
    tb_select = '1;
    tb_post = 8'd0;
    tb_arm = 1;
    wait_cycles(1);
    tb_arm = 0;
    for (int i = 0; i < 6; i++) begin
      tb_rec_valid = 1;
      tb_rec_data = {$urandom, $urandom, $urandom, $urandom};
      wait_cycles(1);
      tb_rec_valid = 0;
      wait_cycles(2);
    end
    for (int offset = 0; offset < 3; offset++) begin
      // a record in the cycle of the request, then one and two cycles after it
      fork
        begin
          repeat (offset) wait_cycles(1);
          tb_rec_valid = 1;
          tb_rec_data = {$urandom, $urandom, $urandom, $urandom};
          wait_cycles(1);
          tb_rec_valid = 0;
        end
        begin
          tb_read = 1;
          tb_slot = 8'(m_count + (offset == 0 ? 0 : -1));
          tb_word = 2'(offset);
          wait_cycles(1);
          tb_read = 0;
        end
      join
      wait_cycles(4);
    end
  endtask

  // directed: pre-trigger history after a fault trigger, then every word read back
  task automatic test_history();
    tb_select = 4'b0101;
    tb_fault_enable = 1;
    tb_post = 8'd40;
    tb_tripped = '0;
    tb_arm = 1;
    wait_cycles(1);
    tb_arm = 0;
    for (int i = 0; i < 700; i++) begin
      tb_rec_valid = 1;
      tb_rec_data = {$urandom, $urandom, $urandom, $urandom};
      wait_cycles(1);
      tb_rec_valid = 0;
      wait_cycles(2);
      if (i == 400) tb_tripped[1] = 1;
      if (i == 450) tb_tripped[2] = 1;
    end
    if (m_state != M_FROZEN || !m_fault) fail("history: ring not frozen by the fault");
    for (int slot = 0; slot < RING; slot++) begin
      for (int word = 0; word < 4; word++) begin
        tb_read = 1;
        tb_slot = 8'(slot);
        tb_word = 2'(word);
        wait_cycles(1);
        tb_read = 0;
        wait_cycles(2);
      end
    end
    tb_tripped = '0;
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    record_gap = 0;
    n_records = 0;
    n_dropped = 0;
    n_reads = 0;
    n_read_errors = 0;
    n_delayed = 0;
    n_freezes = 0;
    n_fault_freezes = 0;
    n_wraps = 0;
    n_clock_cycles = 0;
    cap_edges = 0;
    for (int slot = 0; slot < RING; slot++) m_mem_known[slot] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    tb_rst_n = 0;
    tb_fault_enable = 0;
    tb_post = 8'd16;
    tb_select = '0;
    tb_tripped = '0;
    tb_parked = 0;
    tb_rec_data = '0;
    tb_slot = '0;
    tb_word = '0;
    idle_inputs();
    model_reset();
    m_parked_prev = 0;
    m_after_reset = 1;
    model_started = 1;
    wait_cycles(3);
    tb_rst_n = 1;
    wait_cycles(2);

    test_race();
    test_history();
    run_random(60000, 4, 3, 200);
    run_random(60000, 2, 2, 3000);
    run_random(40000, 12, 1, 300);

    wait_cycles(2);
    $display("records %0d, dropped %0d, reads %0d (errors %0d, delayed by a write %0d)", n_records,
             n_dropped, n_reads, n_read_errors, n_delayed);
    $display("freezes %0d (by fault %0d), wraps %0d, clocked cycles %0d, capture clock edges %0d",
             n_freezes, n_fault_freezes, n_wraps, n_clock_cycles, cap_edges);
    if (n_delayed == 0 || n_freezes < 5 || n_fault_freezes == 0 || n_wraps < 5) begin
      fail("the run missed a case");
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_cap");
    end else begin
      $display("TEST FAILED tb_cap (%0d errors)", errors);
      $error("tb_cap failed");
    end
    $finish;
  end

endmodule
