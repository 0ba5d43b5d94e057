module tb_host;
  timeunit 1ns; timeprecision 1ps;
  import sid_pkg::*;

  localparam longint WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n;
  logic presetn;
  longint cycle;
  int errors;
  int checks;

  always #1 clk = ~clk;

  logic [PADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [NUM_IRQ-1:0] irq;

  sid_cfg_if cfg ();
  sid_cap_bus_if cap_bus ();

  sid_host u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .presetn_i(presetn),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .irq_o(irq),
      .cfg(cfg),
      .cap_bus(cap_bus)
  );

  sid_apb_master u_apb (
      .clk_i(clk),
      .paddr_o(paddr),
      .psel_o(psel),
      .penable_o(penable),
      .pwrite_o(pwrite),
      .pwdata_o(pwdata),
      .pstrb_o(pstrb),
      .pprot_o(pprot),
      .prdata_i(prdata),
      .pready_i(pready),
      .pslverr_i(pslverr)
  );

  always @(posedge clk) cycle++;

  task automatic check(input bit condition, input string text);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, text);
    end
  endtask

  // unit outputs seen by the host
  function automatic sid_word_t coef_value(input int axis, input int word);
    return 32'h0C0E_F000 ^ (axis << 12) ^ (word * 32'h0101_0011);
  endfunction

  // status word w of axis n as its unit drives it, with the unit's number in the top byte
  function automatic sid_word_t status_value(input int unit_index, input int axis, input int word);
    return {8'(unit_index), 8'(axis), 8'(word), 8'hA5};
  endfunction

  function automatic sid_word_t window_value(input int slot, input int word);
    return {8'(slot), 8'(word), 8'(~slot), 8'h5A};
  endfunction

  initial begin
    for (int n = 0; n < NUM_AXES; n++) begin
      for (int w = 0; w < COEF_WORDS; w++) cfg.dp_coef[n][w] = coef_value(n, w);
      for (int w = 0; w < ST_SDM_WORDS; w++) cfg.sdm_status[n][w] = status_value(0, n, w);
      for (int w = 0; w < ST_ENC_WORDS; w++) cfg.enc_status[n][w] = status_value(1, n, w);
      for (int w = 0; w < ST_PROT_WORDS; w++) cfg.prot_status[n][w] = status_value(2, n, w);
      for (int w = 0; w < ST_SCHED_WORDS; w++) cfg.sched_status[n][w] = status_value(3, n, w);
      for (int w = 0; w < ST_PWM_WORDS; w++) cfg.pwm_status[n][w] = status_value(4, n, w);
      for (int w = 0; w < ST_DP_WORDS; w++) cfg.dp_status[n][w] = status_value(5, n, w);
      for (int w = 0; w < ST_HYST_WORDS; w++) cfg.hyst_status[n][w] = status_value(6, n, w);
    end
    for (int w = 0; w < PM_COUNT_WORDS; w++) cfg.pm_count[w] = '0;
    cfg.apply = '0;
    cfg.coef_valid = 4'b0101;
    cfg.glb_status = '0;
    cfg.cap_status = 32'h1234_5601;
    cfg.evt_trip = '0;
    cfg.evt_overrun = '0;
    cfg.evt_lock_lost = '0;
    cfg.evt_index = '0;
    cfg.evt_skipped = '0;
    cfg.evt_cap_triggered = 1'b0;
    cfg.evt_parked = 1'b0;
  end

  // capture bus responder: answers one read at a time after one or two cycles, drops it in core reset
  int responder_delay;
  int responder_count;
  bit responder_error;
  bit responder_pending;
  int responder_slot;
  int responder_word;
  int responder_wait;
  longint requests;
  longint stray_requests;

  always @(posedge clk) begin
    if (!rst_n) begin
      responder_pending <= 1'b0;
      cap_bus.done <= 1'b0;
      cap_bus.error <= 1'b0;
      cap_bus.rdata <= '0;
      cap_bus.busy <= 1'b0;
    end else begin
      cap_bus.done  <= 1'b0;
      cap_bus.error <= 1'b0;
      cap_bus.rdata <= '0;
      if (cap_bus.read) begin
        requests++;
        if (cap_bus.busy) stray_requests++;
        responder_pending <= 1'b1;
        responder_slot <= int'(cap_bus.slot);
        responder_word <= int'(cap_bus.word);
        responder_wait <= responder_delay;
        cap_bus.busy <= 1'b1;
      end else if (responder_pending) begin
        if (responder_wait > 1) begin
          responder_wait <= responder_wait - 1;
        end else begin
          responder_pending <= 1'b0;
          cap_bus.done <= 1'b1;
          cap_bus.error <= responder_error;
          cap_bus.rdata <= responder_error ? '0 : window_value(responder_slot, responder_word);
        end
      end else if (cap_bus.done) begin
        cap_bus.busy <= 1'b0;
      end
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic read_expect(input logic [PADDR_W-1:0] addr, input logic [31:0] expected,
                             input bit error, input int waits, input string text);
    logic [31:0] data;
    logic slverr;
    u_apb.read_raw(addr, data, slverr);
    check(slverr == error, $sformatf("%s: PSLVERR %0b, expected %0b", text, slverr, error));
    check(data == (error ? 32'h0 : expected), $sformatf(
          "%s: read %08h, expected %08h", text, data, error ? 32'h0 : expected));
    if (waits >= 0) begin
      check(u_apb.last_wait == waits, $sformatf(
            "%s: %0d wait cycles, expected %0d", text, u_apb.last_wait, waits));
    end
  endtask

  task automatic write_expect(input logic [PADDR_W-1:0] addr, input logic [31:0] data,
                              input bit error, input string text);
    logic slverr;
    u_apb.write_raw(addr, data, slverr);
    check(slverr == error, $sformatf("%s: PSLVERR %0b, expected %0b", text, slverr, error));
  endtask

  function automatic logic [PADDR_W-1:0] axis_addr(input int axis, input int offset);
    return AXIS_BASE + PADDR_W'(axis * AXIS_STRIDE) + PADDR_W'(offset);
  endfunction

  // axis map: coefficient words, COEF_VALID and the unmapped control offsets
  task automatic test_axis_map();
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      for (int word = 0; word < COEF_WORDS; word++) begin
        read_expect(axis_addr(axis, 'h080 + 4 * word), coef_value(axis, word), 1'b0, 0, $sformatf(
                    "axis %0d COEF%0d", axis, word));
        write_expect(axis_addr(axis, 'h080 + 4 * word), 32'h1, 1'b1, "COEF write");
      end
      for (int offset = 'h014; offset < 'h100; offset += 4) begin
        if (offset >= 'h080 && offset < 'h0C0) continue;
        read_expect(axis_addr(axis, offset), 32'h0, 1'b1, 0, $sformatf("offset %03h", offset));
      end
      read_expect(axis_addr(axis, 'h004), 32'(cfg.coef_valid[axis]) << 2, 1'b0, 0, "AX_CMD");
    end
    cfg.coef_valid = 4'b1010;
    wait_cycles(1);
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      read_expect(axis_addr(axis, 'h004), 32'(cfg.coef_valid[axis]) << 2, 1'b0, 0, "AX_CMD");
    end

    // in core reset the coefficient words answer PSLVERR
    rst_n = 1'b0;
    read_expect(axis_addr(1, 'h084), 32'h0, 1'b1, 0, "COEF1 in core reset");
    rst_n = 1'b1;
  endtask

  // STATUS words of each axis, by the unit ranges of the register map
  task automatic test_status();
    for (int axis = 0; axis < NUM_AXES; axis++) begin
      for (int word = 0; word < 64; word++) begin
        int unit_index;
        int unit_word;
        if (word < 16) begin
          unit_index = 0;
          unit_word  = word;
        end else begin
          unit_index = 1 + (word - 16) / 8;
          unit_word  = (word - 16) % 8;
        end
        read_expect(axis_addr(axis, 'h300 + 4 * word), status_value(unit_index, axis, unit_word),
                    1'b0, 0, $sformatf("axis %0d STATUS%0d", axis, word));
      end
      write_expect(axis_addr(axis, 'h3FC), 32'h1, 1'b1, "STATUS write");
    end
    rst_n = 1'b0;
    read_expect(axis_addr(3, 'h3E0), 32'h0, 1'b1, 0, "STATUS56 in core reset");
    rst_n = 1'b1;
  endtask

  // shadow words reach the datapath as written
  task automatic test_shadow();
    for (int word = 0; word < PRM_WORDS; word++) begin
      write_expect(axis_addr(2, 'h200 + 4 * word), 32'hFFFF_FFFF, 1'b0, "shadow write");
      @(negedge clk);
      check(cfg.prm_shadow[2][word] == prm_mask(word), $sformatf("prm_shadow[2][%0d]", word));
    end
  endtask

  // CAP_CTRL: writable fields, the arm pulse and core reset
  task automatic test_cap_ctrl();
    int pulses;
    pulses = 0;
    fork
      begin
        repeat (40) begin
          @(posedge clk);
          if (cfg.cap_ctrl[CAP_CTRL_ARM]) pulses++;
        end
      end
      begin
        write_expect(REG_CAP_CTRL, 32'hFFFF_FFFF, 1'b0, "CAP_CTRL");
        read_expect(REG_CAP_CTRL, CAP_CTRL_MASK, 1'b0, 0, "CAP_CTRL read");
        write_expect(REG_CAP_CTRL, 32'h0000_0A00, 1'b0, "CAP_CTRL");
        write_expect(REG_CAP_CTRL, 32'h0000_0001, 1'b0, "CAP_CTRL arm");
      end
    join
    @(negedge clk);
    check(pulses == 2, $sformatf("%0d arm pulses, expected 2", pulses));
    check(cfg.cap_ctrl == 32'h0, "CAP_CTRL after the arm write");
    rst_n = 1'b0;
    write_expect(REG_CAP_CTRL, 32'h0000_0301, 1'b1, "CAP_CTRL in core reset");
    read_expect(REG_CAP_STATUS, 32'h0, 1'b1, 0, "CAP_STATUS in core reset");
    rst_n = 1'b1;
    read_expect(REG_CAP_STATUS, cfg.cap_status, 1'b0, 0, "CAP_STATUS");
  endtask

  // window reads with one and two cycles in the capture buffer
  task automatic test_window();
    for (int i = 0; i < 300; i++) begin
      int slot;
      int word;
      slot = $urandom_range(255);
      word = $urandom_range(3);
      responder_delay = $urandom_range(1, 2);
      responder_error = $urandom_range(5) == 0;
      read_expect(CAP_WINDOW_BASE + PADDR_W'(16 * slot + 4 * word), window_value(slot, word),
                  responder_error, responder_delay, "window read");
    end
    responder_error = 0;
    write_expect(CAP_WINDOW_BASE + 14'h10, 32'h1, 1'b1, "window write");
    check(u_apb.last_wait == 0, "window write waits");
    read_expect(CAP_WINDOW_BASE + 14'h12, 32'h0, 1'b1, 0, "misaligned window read");
    read_expect(14'h3000, 32'h0, 1'b1, 0, "above the window");
  endtask

  // a core reset while a window read waits ends it with PSLVERR at once
  task automatic test_window_core_reset();
    responder_delay = 2;
    for (int at = 0; at < 3; at++) begin
      fork
        read_expect(CAP_WINDOW_BASE + 14'h40, 32'h0, 1'b1, -1, "window read in core reset");
        begin
          do @(posedge clk); while (!(psel && !penable));
          repeat (at + 1) @(negedge clk);
          rst_n = 1'b0;
          @(negedge clk);
          @(negedge clk);
          rst_n = 1'b1;
        end
      join
      wait_cycles(6);
      rst_n = 1'b1;
      wait_cycles(4);
    end
    read_expect(CAP_WINDOW_BASE + 14'h40, window_value(4, 0), 1'b0, 2,
                "window read after core reset");
  endtask

  // a host reset while a window read waits: the transfer is served again after the reset
  task automatic test_window_host_reset();
    responder_delay = 2;
    for (int hold = 1; hold < 4; hold++) begin
      fork
        read_expect(CAP_WINDOW_BASE + 14'h230, window_value(35, 0), 1'b0, -1,
                    "window read across a host reset");
        begin
          @(posedge penable);
          @(negedge clk);
          presetn = 1'b0;
          repeat (hold) @(negedge clk);
          presetn = 1'b1;
        end
      join
      wait_cycles(4);
    end
  endtask

  initial begin
    int seed;
    errors = 0;
    checks = 0;
    cycle = 0;
    requests = 0;
    stray_requests = 0;
    responder_delay = 1;
    responder_error = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n   = 1'b0;
    presetn = 1'b0;
    wait_cycles(4);
    rst_n   = 1'b1;
    presetn = 1'b1;
    wait_cycles(2);

    test_axis_map();
    test_status();
    test_shadow();
    test_cap_ctrl();
    test_window();
    test_window_core_reset();
    test_window_host_reset();

    check(stray_requests == 0, $sformatf("%0d window requests while busy", stray_requests));
    check(u_apb.errors == 0, "bus master errors");
    if (errors == 0) begin
      $display("TEST PASSED tb_host (%0d checks, %0d window requests)", checks, requests);
    end else begin
      $display("TEST FAILED tb_host (%0d of %0d checks)", errors, checks);
      $error("tb_host failed");
    end
    $finish;
  end

  initial begin
    wait (cycle >= WATCHDOG_CYCLES);
    $display("TEST FAILED tb_host (watchdog at cycle %0d)", cycle);
    $error("watchdog");
    $finish;
  end

endmodule
