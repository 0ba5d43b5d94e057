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
    for (int w = 0; w < PM_COUNT_WORDS; w++) cfg.pm_count[w] = 32'h0C00_0000 | 32'(w * 7);
    for (int r = 0; r < NUM_RES; r++) begin
      for (int w = 0; w < RES_STATUS_WORDS; w++) cfg.res_status[r][w] = status_value(7, r, w);
      cfg.evt_res_fault[r] = '0;
    end
    for (int n = 0; n < NUM_AXES; n++) begin
      for (int w = 0; w < SL_STATUS_WORDS; w++) cfg.sl_status[n][w] = status_value(8, n, w);
    end
    for (int s = 0; s < NUM_OBS; s++) begin
      for (int w = 0; w < RES_STATUS_WORDS; w++) cfg.obs_status[s][w] = status_value(9, s, w);
    end
    cfg.evt_sl_mode = '0;
    cfg.evt_sl_lost = '0;
    cfg.evt_res_valid = '0;
    cfg.res_apply = 1'b0;
    cfg.res_state = 32'h0000_0000;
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

  // Every cycle is seen half a clock after the falling edge, where the bus, the resets and the
  // registers have all settled.
  bit presetn_was_low;
  int arm_pulses_running;
  int arm_pulses_in_reset;
  int response_faults;

  initial begin
    presetn_was_low = 1'b1;
    arm_pulses_running = 0;
    arm_pulses_in_reset = 0;
    response_faults = 0;
  end

  always @(negedge clk) begin
    #0.5;
    if (pready === 1'b1 && !(psel && penable)) begin
      response_faults++;
      $error("cycle %0d: PREADY outside an access cycle", cycle);
    end
    if (pready === 1'b1 && presetn_was_low) begin
      response_faults++;
      $error("cycle %0d: PREADY in the cycle after a host reset cycle", cycle);
    end
    if (pready !== 1'b1 && (pslverr !== 1'b0 || prdata !== 32'h0)) begin
      response_faults++;
      $error("cycle %0d: PSLVERR %b PRDATA %08h without PREADY", cycle, pslverr, prdata);
    end
    if (pready === 1'b1 && (pwrite || pslverr) && prdata !== 32'h0) begin
      response_faults++;
      $error("cycle %0d: PRDATA %08h outside a successful read", cycle, prdata);
    end
    if (cfg.cap_ctrl[CAP_CTRL_ARM] === 1'b1) begin
      if (rst_n) arm_pulses_running++;
      else arm_pulses_in_reset++;
    end
    presetn_was_low = !presetn;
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
        if (offset >= 'h040 && offset < 'h080 + 4 * COEF_WORDS) continue;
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
    core_reset_during(1'b1);
    read_expect(axis_addr(1, 'h084), 32'h0, 1'b1, 0, "COEF1 in core reset");
    core_reset_during(1'b0);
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
    core_reset_during(1'b1);
    read_expect(axis_addr(3, 'h3E0), 32'h0, 1'b1, 0, "STATUS56 in core reset");
    core_reset_during(1'b0);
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
    core_reset_during(1'b1);
    write_expect(REG_CAP_CTRL, 32'h0000_0301, 1'b1, "CAP_CTRL in core reset");
    read_expect(REG_CAP_STATUS, 32'h0, 1'b1, 0, "CAP_STATUS in core reset");
    core_reset_during(1'b0);
    read_expect(REG_CAP_STATUS, cfg.cap_status, 1'b0, 0, "CAP_STATUS");
    read_expect(REG_CAP_CTRL, 32'h0, 1'b0, 0, "CAP_CTRL after a write refused in core reset");
  endtask

  // drive one reset low for some cycles, counted from the setup cycle of the next transfer
  task automatic reset_at(input bit host, input int from, input int cycles);
    do @(negedge clk); while (!(psel && !penable));
    repeat (from) @(negedge clk);
    if (host) presetn = 1'b0;
    else rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    presetn = 1'b1;
    rst_n = 1'b1;
  endtask

  // a core reset over the whole of the following transfers
  task automatic core_reset_during(input bit on);
    @(negedge clk);
    rst_n = !on;
  endtask

  // a write takes effect at the end of its setup cycle, before its answer
  task automatic test_write_timing();
    bit in_setup;
    bit in_answer;
    fork
      write_expect(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK, 1'b0, "GLB_CTRL");
      begin
        do @(negedge clk); while (!(psel && !penable));
        in_setup = cfg.park_request;
        @(negedge clk);
        in_answer = cfg.park_request;
      end
    join
    check(!in_setup && in_answer, $sformatf(
          "park request %0b in the setup cycle and %0b in the answer cycle of its write", in_setup,
          in_answer));
    read_expect(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK, 1'b0, 0, "GLB_CTRL read back to back");
    write_expect(REG_GLB_CTRL, 32'h0, 1'b0, "GLB_CTRL");
  endtask

  // shadow writes against a pending commit, also in the cycle of the copy
  task automatic test_shadow_pending();
    write_expect(axis_addr(1, 'h200), 32'h0000_1234, 1'b0, "shadow write");
    write_expect(axis_addr(1, 'h004), 32'h1 << AX_CMD_COMMIT, 1'b0, "commit");
    write_expect(axis_addr(1, 'h200), 32'h0000_5678, 1'b1, "shadow write while the commit is pending");
    @(negedge clk);
    cfg.apply[1] = 1'b1;
    @(posedge clk);
    fork
      write_expect(axis_addr(1, 'h200), 32'h0000_9ABC, 1'b1, "shadow write in the cycle of the copy");
      begin
        @(negedge clk);
        cfg.apply[1] = 1'b0;
      end
    join
    read_expect(axis_addr(1, 'h004), 32'(cfg.coef_valid[1]) << 2, 1'b0, 0, "AX_CMD after the copy");
    read_expect(axis_addr(1, 'h280), 32'h0000_1234 & prm_mask(0), 1'b0, 0, "active word after the copy");
    write_expect(axis_addr(1, 'h200), 32'h0000_5678, 1'b0, "shadow write after the copy");
  endtask

  // window reads with one and two cycles in the capture buffer, answered one cycle later
  task automatic test_window();
    for (int i = 0; i < 300; i++) begin
      int slot;
      int word;
      slot = $urandom_range(255);
      word = $urandom_range(3);
      responder_delay = $urandom_range(1, 2);
      responder_error = $urandom_range(5) == 0;
      read_expect(CAP_WINDOW_BASE + PADDR_W'(16 * slot + 4 * word), window_value(slot, word),
                  responder_error, responder_delay + 1, "window read");
    end
    responder_error = 0;
    write_expect(CAP_WINDOW_BASE + 14'h10, 32'h1, 1'b1, "window write");
    check(u_apb.last_wait == 0, "window write waits");
    read_expect(CAP_WINDOW_BASE + 14'h12, 32'h0, 1'b1, 0, "misaligned window read");
    read_expect(14'h3000, 32'h0, 1'b1, 0, "above the window");
  endtask

  // core reset in the setup cycle: core accesses refused at once, others served
  task automatic test_core_reset_setup();
    longint requests_before;
    int pulses_before;
    fork
      read_expect(REG_CAP_STATUS, 32'h0, 1'b1, 0, "CAP_STATUS, core reset in the setup cycle");
      reset_at(1'b0, 0, 1);
    join
    fork
      read_expect(REG_ID, SID_ID_VALUE, 1'b0, 0, "ID, core reset in the setup cycle");
      reset_at(1'b0, 0, 1);
    join
    pulses_before = arm_pulses_running + arm_pulses_in_reset;
    fork
      write_expect(REG_CAP_CTRL, 32'h0000_0501, 1'b1, "CAP_CTRL write, core reset in the setup cycle");
      reset_at(1'b0, 0, 1);
    join
    wait_cycles(2);
    check(arm_pulses_running + arm_pulses_in_reset == pulses_before,
          "arm pulse from a write refused in core reset");
    read_expect(REG_CAP_CTRL, 32'h0, 1'b0, 0, "CAP_CTRL after a refused write");
    fork
      write_expect(REG_SDM_DIV, 32'd9, 1'b0, "SDM_DIV write, core reset in the setup cycle");
      reset_at(1'b0, 0, 1);
    join
    read_expect(REG_SDM_DIV, 32'd9, 1'b0, 0, "SDM_DIV");
    write_expect(REG_SDM_DIV, 32'd20, 1'b0, "SDM_DIV");
    requests_before = requests;
    responder_delay = 1;
    fork
      read_expect(CAP_WINDOW_BASE + 14'h40, 32'h0, 1'b1, 0, "window read, core reset in the setup cycle");
      reset_at(1'b0, 0, 1);
    join
    check(requests == requests_before, "window read requested in core reset");
  endtask

  // core reset in the answer cycle of a register access: the response of the setup cycle,
  // the write done, and the reset acting after it
  task automatic test_core_reset_answer();
    sid_word_t status_before;
    int pulses_running;
    int pulses_in_reset;
    status_before = cfg.cap_status;
    fork
      read_expect(REG_CAP_STATUS, status_before, 1'b0, 0, "CAP_STATUS, core reset in the answer cycle");
      begin
        do @(negedge clk); while (!(psel && !penable));
        @(negedge clk);
        rst_n = 1'b0;
        cfg.cap_status = 32'h0BAD_0000;
        @(negedge clk);
        rst_n = 1'b1;
        cfg.cap_status = status_before;
      end
    join
    pulses_running = arm_pulses_running;
    pulses_in_reset = arm_pulses_in_reset;
    fork
      write_expect(REG_CAP_CTRL, 32'h0000_0701, 1'b0, "CAP_CTRL write, core reset in the answer cycle");
      reset_at(1'b0, 1, 1);
    join
    wait_cycles(2);
    check(arm_pulses_running == pulses_running && arm_pulses_in_reset == pulses_in_reset + 1, $sformatf(
          "arm pulse of a write answered in core reset: %0d running, %0d in reset",
          arm_pulses_running - pulses_running, arm_pulses_in_reset - pulses_in_reset));
    read_expect(REG_CAP_CTRL, 32'h0000_0700, 1'b0, 0, "CAP_CTRL after a write answered in core reset");
    fork
      write_expect(axis_addr(2, 'h000), 32'h0000_00F1, 1'b0, "AX_CTRL write, core reset in the answer cycle");
      reset_at(1'b0, 1, 1);
    join
    read_expect(axis_addr(2, 'h000), 32'h0000_00F0, 1'b0, 0, "AX_CTRL after the core reset");
    fork
      write_expect(axis_addr(2, 'h004), 32'h1 << AX_CMD_COMMIT, 1'b0, "commit, core reset in the answer cycle");
      reset_at(1'b0, 1, 1);
    join
    read_expect(axis_addr(2, 'h004), 32'(cfg.coef_valid[2]) << 2, 1'b0, 0, "AX_CMD after the core reset");
    write_expect(axis_addr(2, 'h000), 32'h0, 1'b0, "AX_CTRL");
  endtask

  // a core reset while a window read waits ends it with PSLVERR in the next cycle
  task automatic test_window_core_reset();
    for (int delay = 1; delay <= 2; delay++) begin
      for (int from = 1; from <= delay + 2; from++) begin
        bit refused;
        refused = from <= delay + 1;
        responder_delay = delay;
        fork
          read_expect(CAP_WINDOW_BASE + 14'h40, window_value(4, 0), refused,
                      refused ? from : delay + 1, $sformatf(
                      "window read, core reset %0d cycles after the setup, buffer delay %0d", from,
                      delay));
          reset_at(1'b0, from, 1);
        join
        wait_cycles(4);
      end
    end
    read_expect(CAP_WINDOW_BASE + 14'h40, window_value(4, 0), 1'b0, 3, "window read after core reset");
  endtask

  // host reset in the setup cycle: taken in the first access cycle after the reset
  task automatic test_host_reset_setup();
    for (int cycles = 1; cycles <= 3; cycles++) begin
      write_expect(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK, 1'b0, "GLB_CTRL");
      fork
        read_expect(REG_GLB_CTRL, 32'h0, 1'b0, cycles, $sformatf(
                    "GLB_CTRL, host reset in the setup cycle for %0d cycles", cycles));
        reset_at(1'b1, 0, cycles);
      join
    end
    fork
      read_expect(axis_addr(0, 'h300), status_value(0, 0, 0), 1'b0, 2,
                  "STATUS0, host reset in the setup cycle");
      reset_at(1'b1, 0, 2);
    join
    fork
      write_expect(REG_SDM_DIV, 32'd9, 1'b0, "SDM_DIV write, host reset in the setup cycle");
      reset_at(1'b1, 0, 2);
    join
    check(u_apb.last_wait == 2, $sformatf("SDM_DIV write over a host reset: %0d wait cycles",
                                          u_apb.last_wait));
    read_expect(REG_SDM_DIV, 32'd9, 1'b0, 0, "SDM_DIV written after the host reset");
    write_expect(REG_SDM_DIV, 32'd20, 1'b0, "SDM_DIV");
    responder_delay = 1;
    fork
      read_expect(CAP_WINDOW_BASE + 14'h50, window_value(5, 0), 1'b0, 4,
                  "window read, host reset in the setup cycle");
      reset_at(1'b1, 0, 2);
    join
  endtask

  // host reset in the answer cycle: the transfer completes as decided, then the reset acts
  task automatic test_host_reset_answer();
    write_expect(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK, 1'b0, "GLB_CTRL");
    fork
      read_expect(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK, 1'b0, 0,
                  "GLB_CTRL, host reset in the answer cycle");
      reset_at(1'b1, 1, 1);
    join
    read_expect(REG_GLB_CTRL, 32'h0, 1'b0, 0, "GLB_CTRL after the host reset");
    fork
      write_expect(REG_SDM_DIV, 32'd9, 1'b0, "SDM_DIV write, host reset in the answer cycle");
      reset_at(1'b1, 1, 1);
    join
    read_expect(REG_SDM_DIV, 32'd20, 1'b0, 0, "SDM_DIV after the host reset");
  endtask

  // a host reset while a window read waits: the held transfer is taken again after it and
  // requested once the dropped read has been answered
  task automatic test_window_host_reset();
    for (int delay = 1; delay <= 2; delay++) begin
      for (int from = 1; from <= delay + 2; from++) begin
        for (int cycles = 1; cycles <= 2; cycles++) begin
          int request;
          int waits;
          request = from + cycles > delay + 2 ? from + cycles : delay + 2;
          waits = from <= delay + 1 ? request + delay + 1 : delay + 1;
          responder_delay = delay;
          fork
            read_expect(CAP_WINDOW_BASE + 14'h230, window_value(35, 0), 1'b0, waits, $sformatf(
                        "window read, host reset %0d cycles after the setup for %0d, buffer delay %0d",
                        from, cycles, delay));
            reset_at(1'b1, from, cycles);
          join
          wait_cycles(4);
        end
      end
    end
  endtask

  // the requester is reset with the host and starts a new window read at once or a cycle later,
  // while the capture buffer still answers the dropped read
  task automatic test_window_after_abandon();
    responder_delay = 2;
    for (int gap = 0; gap <= 1; gap++) begin
      fork
        begin
          u_apb.abandon(1'b0, CAP_WINDOW_BASE + 14'h70, 1);
          if (gap > 0) @(posedge clk);
          read_expect(CAP_WINDOW_BASE + 14'h90, window_value(9, 0), 1'b0, 5 - gap, $sformatf(
                      "new window read %0d cycles after a read dropped by a host reset", gap + 1));
        end
        reset_at(1'b1, 1, 1);
      join
      wait_cycles(4);
    end
  endtask

  // transfers whose setup cycle is the last cycle of a reset or the first after it
  task automatic test_first_cycle_after_reset();
    responder_delay = 1;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    fork
      read_expect(REG_CAP_STATUS, 32'h0, 1'b1, 0, "CAP_STATUS set up in the last core reset cycle");
      begin
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    fork
      read_expect(REG_CAP_STATUS, cfg.cap_status, 1'b0, 0,
                  "CAP_STATUS set up in the first cycle after a core reset");
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    fork
      read_expect(CAP_WINDOW_BASE + 14'h60, window_value(6, 0), 1'b0, 2,
                  "window read set up in the first cycle after a core reset");
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    write_expect(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK, 1'b0, "GLB_CTRL");
    @(negedge clk);
    presetn = 1'b0;
    repeat (3) @(posedge clk);
    fork
      read_expect(REG_GLB_CTRL, 32'h0, 1'b0, 1, "GLB_CTRL set up in the last host reset cycle");
      begin
        repeat (2) @(negedge clk);
        presetn = 1'b1;
      end
    join
    write_expect(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK, 1'b0, "GLB_CTRL");
    @(negedge clk);
    presetn = 1'b0;
    repeat (3) @(posedge clk);
    fork
      read_expect(REG_GLB_CTRL, 32'h0, 1'b0, 0, "GLB_CTRL set up in the first cycle after a host reset");
      begin
        @(negedge clk);
        presetn = 1'b1;
      end
    join
  endtask

  `include "tb_host_res_tests.svh"
  `include "tb_host_sl_tests.svh"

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
    test_write_timing();
    test_shadow_pending();
    test_window();
    test_core_reset_setup();
    test_core_reset_answer();
    test_window_core_reset();
    test_host_reset_setup();
    test_host_reset_answer();
    test_window_host_reset();
    test_window_after_abandon();
    test_first_cycle_after_reset();
    test_lend_rules();
    test_lend_random();
    test_res_map();
    test_res_commit_ranges();
    test_res_apply();
    test_res_fault();
    test_res_resets();
    test_sl_map();
    test_sl_speeds();
    test_sl_ctrl();
    test_sl_irq();
    test_sl_gains();
    test_sl_resets();

    check(stray_requests == 0, $sformatf("%0d window requests while busy", stray_requests));
    check(u_apb.errors == 0, "bus master errors");
    check(response_faults == 0, $sformatf("%0d response faults", response_faults));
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
