// resolver registers and the lending fields of AX_CTRL

localparam logic [31:0] AX_CTRL_RW_MASK = 32'h0001_FFF1;
localparam logic [31:0] LEND = 32'h1 << AX_CTRL_LEND;
localparam logic [31:0] RES_SOURCE = 32'h1 << AX_CTRL_RES_SOURCE;
localparam logic [31:0] ENABLE = 32'h1 << AX_CTRL_ENABLE;
localparam logic [31:0] CH_ALL = 32'hF << AX_CTRL_CH_EN_LSB;

// AX_CTRL as the testbench expects it
logic [31:0] ctrl_model[NUM_AXES];

function automatic logic [31:0] source_of(input int lender, input int pair);
  return RES_SOURCE | (32'(lender) << AX_CTRL_LENDER_LSB) | (32'(pair) << AX_CTRL_PAIR);
endfunction

function automatic logic [PADDR_W-1:0] res_word_addr(input int index, input int word);
  return REG_RES_BASE + PADDR_W'(index * RES_STRIDE + 4 * word);
endfunction

function automatic logic [PADDR_W-1:0] res_set_addr(input int index);
  return REG_RES_SET_BASE + PADDR_W'(4 * index);
endfunction

function automatic logic [PADDR_W-1:0] res_set_active_addr(input int index);
  return REG_RES_SET_ACTIVE_BASE + PADDR_W'(4 * index);
endfunction

function automatic logic [31:0] strobe_merge(input logic [31:0] old, input logic [31:0] data,
                                             input logic [3:0] strobe);
  logic [31:0] result;
  result = old;
  for (int i = 0; i < 4; i++) if (strobe[i]) result[8*i+:8] = data[8*i+:8];
  return result;
endfunction

// The refusal rules of the lending and sensorless sections, one bullet at a time.
function automatic bit lend_rules_refuse(input int axis, input logic [31:0] data,
                                         input logic [3:0] strobe);
  logic [31:0] old;
  logic [31:0] result;
  bit changes;
  int lender;
  int pair;
  int others_lending;
  old = ctrl_model[axis];
  result = strobe_merge(old, data, strobe) & AX_CTRL_RW_MASK;
  changes = result[15:11] != old[15:11];
  lender = int'(result[14:13]);
  pair = int'(result[15]);
  others_lending = 0;
  for (int m = 0; m < NUM_AXES; m++) if (m != axis && ctrl_model[m][AX_CTRL_LEND]) others_lending++;

  if (old[AX_CTRL_ENABLE] && result[AX_CTRL_SENSORLESS] != old[AX_CTRL_SENSORLESS]) return 1'b1;
  if (result[AX_CTRL_SENSORLESS] && result[AX_CTRL_RES_SOURCE]) return 1'b1;
  if (result[AX_CTRL_SENSORLESS] && result[AX_CTRL_LEND]) return 1'b1;
  if (result[AX_CTRL_ENABLE] && result[AX_CTRL_LEND]) return 1'b1;
  if (result[AX_CTRL_ENABLE] && old[AX_CTRL_LEND]) return 1'b1;
  if (!changes) return 1'b0;
  if (old[AX_CTRL_ENABLE]) return 1'b1;
  if (!old[AX_CTRL_LEND] && result[AX_CTRL_LEND] && others_lending >= 2) return 1'b1;
  if (old[AX_CTRL_LEND] && !result[AX_CTRL_LEND]) begin
    for (int m = 0; m < NUM_AXES; m++) begin
      if (m != axis && ctrl_model[m][AX_CTRL_RES_SOURCE]
          && int'(ctrl_model[m][14:13]) == axis) begin
        return 1'b1;
      end
    end
  end
  if (result[AX_CTRL_RES_SOURCE]) begin
    if (lender == axis || !ctrl_model[lender][AX_CTRL_LEND]) return 1'b1;
    for (int m = 0; m < NUM_AXES; m++) begin
      if (m != axis && ctrl_model[m][AX_CTRL_RES_SOURCE] && int'(ctrl_model[m][14:13]) == lender
          && int'(ctrl_model[m][15]) == pair) begin
        return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction

// the lending fields as the units see them
task automatic check_lend_outputs(input string text);
  @(negedge clk);
  for (int n = 0; n < NUM_AXES; n++) begin
    logic [31:0] value;
    value = ctrl_model[n];
    check(cfg.axis_enable[n] == value[AX_CTRL_ENABLE], $sformatf("%s: axis_enable[%0d]", text, n));
    check(cfg.lend[n] == value[AX_CTRL_LEND], $sformatf("%s: lend[%0d]", text, n));
    check(cfg.sensorless[n] == value[AX_CTRL_SENSORLESS], $sformatf("%s: sensorless[%0d]", text, n));
    check(cfg.res_source[n] == value[AX_CTRL_RES_SOURCE], $sformatf("%s: res_source[%0d]", text, n
          ));
    check(int'(cfg.res_select[n]) == 2 * int'(value[14:13]) + int'(value[15]), $sformatf(
          "%s: res_select[%0d] %0d", text, n, cfg.res_select[n]));
    for (int pair = 0; pair < 2; pair++) begin
      check(cfg.res_on[2*n+pair] == (value[AX_CTRL_LEND] && value[4+2*pair] && value[5+2*pair]),
            $sformatf("%s: res_on[%0d]", text, 2 * n + pair));
    end
  end
endtask

// one AX_CTRL write against an explicit expectation, also checked against the rules
task automatic ctrl_write(input int axis, input logic [31:0] data, input logic [3:0] strobe,
                          input bit refused, input string text);
  logic [31:0] unused;
  logic slverr;
  check(lend_rules_refuse(axis, data, strobe) == refused, $sformatf(
        "%s: the rules of the testbench disagree with the expectation", text));
  u_apb.transfer(1'b1, axis_addr(axis, 'h000), data, strobe, unused, slverr);
  check(slverr == refused, $sformatf(
        "%s: AX_CTRL%0d write %08h strobe %b, PSLVERR %0b", text, axis, data, strobe, slverr));
  if (!refused) ctrl_model[axis] = strobe_merge(ctrl_model[axis], data, strobe) & AX_CTRL_RW_MASK;
  for (int n = 0; n < NUM_AXES; n++) begin
    read_expect(axis_addr(n, 'h000), ctrl_model[n], 1'b0, 0, $sformatf("%s: AX_CTRL%0d", text, n));
  end
endtask

// disable, then leave every resolver, then stop lending
task automatic ctrl_clear_all();
  for (int n = 0; n < NUM_AXES; n++) begin
    if (ctrl_model[n][AX_CTRL_ENABLE])
      ctrl_write(n, ctrl_model[n] & ~ENABLE, 4'hF, 1'b0, "disable");
  end
  for (int n = 0; n < NUM_AXES; n++) begin
    if (ctrl_model[n][AX_CTRL_RES_SOURCE]) begin
      ctrl_write(n, ctrl_model[n] & ~RES_SOURCE, 4'hF, 1'b0, "leave the resolver");
    end
  end
  for (int n = 0; n < NUM_AXES; n++) begin
    if (ctrl_model[n] != 0) ctrl_write(n, 32'h0, 4'hF, 1'b0, "clear");
  end
endtask

// every refusal of the lending rules, each next to a write that is taken
task automatic test_lend_rules();
  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;

  // a lending axis cannot be enabled
  ctrl_write(0, ENABLE | LEND | CH_ALL, 4'hF, 1'b1, "enable and lend at once");
  ctrl_write(0, LEND | CH_ALL, 4'hF, 1'b0, "lend");
  check_lend_outputs("axis 0 lends");
  ctrl_write(0, ENABLE | LEND | CH_ALL, 4'hF, 1'b1, "enable a lender");
  ctrl_write(0, ENABLE, 4'b0001, 1'b1, "enable a lender, byte 1 not strobed");
  ctrl_write(0, ENABLE | LEND | 32'h30, 4'b0001, 1'b1, "enable a lender, channels changed");
  ctrl_write(0, LEND | 32'h30, 4'hF, 1'b0, "lender with channels 0 and 1");
  check_lend_outputs("pair 0 on, pair 1 off");
  ctrl_write(0, LEND | 32'hC0, 4'hF, 1'b0, "lender with channels 2 and 3");
  check_lend_outputs("pair 1 on, pair 0 off");
  ctrl_write(0, LEND | 32'h50, 4'hF, 1'b0, "lender with channels 0 and 2");
  check_lend_outputs("both pairs off");
  ctrl_write(0, LEND | CH_ALL, 4'hF, 1'b0, "lender with every channel");

  // the resolver source must name a lender other than the axis, and a free resolver
  ctrl_write(1, source_of(0, 0), 4'hF, 1'b0, "axis 1 on resolver 0");
  ctrl_write(2, source_of(0, 0) | CH_ALL, 4'hF, 1'b1, "axis 2 on resolver 0 as well");
  ctrl_write(2, source_of(0, 1) | CH_ALL, 4'hF, 1'b0, "axis 2 on resolver 1");
  check_lend_outputs("two sources");
  ctrl_write(3, source_of(3, 0), 4'hF, 1'b1, "axis 3 on its own resolver");
  ctrl_write(3, source_of(3, 1) | LEND | CH_ALL, 4'hF, 1'b1, "axis 3 lends to itself");
  ctrl_write(3, source_of(2, 0), 4'hF, 1'b1, "axis 3 on an axis that does not lend");
  ctrl_write(3, source_of(1, 1), 4'hF, 1'b1, "axis 3 on an axis that takes a resolver");
  ctrl_write(3, source_of(0, 1), 4'hF, 1'b1, "axis 3 on a resolver in use");
  ctrl_write(3, source_of(0, 1), 4'b0010, 1'b1, "axis 3 on a resolver in use, byte 1 only");
  ctrl_write(1, source_of(0, 0) | 32'h0200, 4'hF, 1'b0, "axis 1 source unchanged, Hall bit");
  ctrl_write(1, source_of(0, 1), 4'hF, 1'b1, "axis 1 moves to the pair of axis 2");
  ctrl_write(2, source_of(0, 0), 4'hF, 1'b1, "axis 2 moves to the pair of axis 1");

  // a lender in use keeps lending
  ctrl_write(0, CH_ALL, 4'hF, 1'b1, "axis 0 stops lending while in use");
  ctrl_write(0, 32'h0, 4'b0010, 1'b1, "axis 0 stops lending while in use, byte 1 only");
  ctrl_write(0, 32'h0, 4'b0001, 1'b0, "axis 0 channels off, byte 0 only");
  check_lend_outputs("lender with its channels off");
  ctrl_write(0, LEND | CH_ALL, 4'hF, 1'b0, "axis 0 channels on");
  ctrl_write(1, 32'h0, 4'hF, 1'b0, "axis 1 back to the encoder");
  ctrl_write(0, CH_ALL, 4'hF, 1'b1, "axis 0 stops lending, axis 2 on it");
  ctrl_write(2, CH_ALL, 4'hF, 1'b0, "axis 2 back to the encoder");
  ctrl_write(0, ENABLE | CH_ALL, 4'hF, 1'b1, "axis 0 stops lending and is enabled at once");
  ctrl_write(0, CH_ALL, 4'hF, 1'b0, "axis 0 stops lending");
  ctrl_write(0, ENABLE | CH_ALL, 4'hF, 1'b0, "axis 0 enabled");
  ctrl_write(0, CH_ALL, 4'hF, 1'b0, "axis 0 disabled");

  // at most two lenders
  ctrl_write(0, LEND | CH_ALL, 4'hF, 1'b0, "axis 0 lends");
  ctrl_write(1, LEND | CH_ALL, 4'hF, 1'b0, "axis 1 lends");
  ctrl_write(2, LEND | CH_ALL, 4'hF, 1'b1, "axis 2 lends as the third");
  ctrl_write(3, LEND | source_of(0, 0), 4'hF, 1'b1, "axis 3 lends as the third, with a source");
  ctrl_write(0, LEND | 32'h30, 4'hF, 1'b0, "axis 0 still lends, fewer channels");
  ctrl_write(2, source_of(1, 1) | CH_ALL, 4'hF, 1'b0, "axis 2 on resolver 3");
  ctrl_write(3, source_of(0, 0) | CH_ALL, 4'hF, 1'b0, "axis 3 on resolver 0");
  check_lend_outputs("two lenders, two sources");

  // an enabled axis keeps its lending fields
  ctrl_write(3, ENABLE | source_of(0, 0) | CH_ALL, 4'hF, 1'b0, "axis 3 enabled");
  ctrl_write(3, ENABLE | source_of(0, 1) | CH_ALL, 4'hF, 1'b1, "enabled, pair changes");
  ctrl_write(3, ENABLE | source_of(1, 0) | CH_ALL, 4'hF, 1'b1, "enabled, lender changes");
  ctrl_write(3, ENABLE | CH_ALL, 4'hF, 1'b1, "enabled, source cleared");
  ctrl_write(3, source_of(0, 1) | CH_ALL, 4'hF, 1'b1, "disabled and pair changed at once");
  ctrl_write(3, ENABLE | source_of(0, 0) | LEND | CH_ALL, 4'hF, 1'b1, "enabled, lend set");
  ctrl_write(3, ENABLE | source_of(0, 0) | CH_ALL | 32'h0700, 4'hF, 1'b0,
             "enabled, fields kept, SAFE, ANGLE_SRC and CAPTURE set");
  ctrl_write(3, 32'h0, 4'b0001, 1'b0, "disabled, byte 0 only");
  ctrl_write(3, ENABLE, 4'b0001, 1'b0, "enabled, byte 0 only");
  ctrl_write(3, 32'h0, 4'b0010, 1'b1, "enabled, byte 1 only clears the source");
  ctrl_write(3, 32'h0, 4'b1100, 1'b0, "enabled, upper bytes only");
  ctrl_write(3, 32'h0, 4'b0000, 1'b0, "enabled, no strobe");
  check_lend_outputs("axis 3 enabled on resolver 0");
  ctrl_write(3, CH_ALL, 4'hF, 1'b1, "enabled axis leaves its resolver");
  ctrl_write(3, source_of(0, 0), 4'hF, 1'b0, "axis 3 disabled");
  ctrl_clear_all();
  check_lend_outputs("all clear");
endtask

// random AX_CTRL traffic against the rules
task automatic test_lend_random();
  for (int i = 0; i < 600; i++) begin
    int axis;
    logic [31:0] data;
    logic [3:0] strobe;
    logic [31:0] unused;
    logic slverr;
    bit refused;
    axis = $urandom_range(NUM_AXES - 1);
    data = $urandom;
    // mostly disabled, so that the lending fields move
    if ($urandom_range(3) != 0) data[AX_CTRL_ENABLE] = 1'b0;
    data[AX_CTRL_SENSORLESS] = $urandom_range(3) == 0;
    strobe = $urandom_range(3) == 0 ? 4'($urandom) : 4'hF;
    refused = lend_rules_refuse(axis, data, strobe);
    u_apb.transfer(1'b1, axis_addr(axis, 'h000), data, strobe, unused, slverr);
    check(slverr == refused, $sformatf(
          "random AX_CTRL%0d write %08h strobe %b: PSLVERR %0b", axis, data, strobe, slverr));
    if (!slverr) ctrl_model[axis] = strobe_merge(ctrl_model[axis], data, strobe) & AX_CTRL_RW_MASK;
    if (i % 8 == 7) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        read_expect(axis_addr(n, 'h000), ctrl_model[n], 1'b0, 0, "random AX_CTRL");
      end
      check_lend_outputs("random AX_CTRL");
    end
  end
  ctrl_clear_all();
endtask

// resolver registers: reset values, masks, read-only words, reserved and unmapped offsets
task automatic test_res_map();
  read_expect(REG_RES_PERIOD, RES_PERIOD_RESET, 1'b0, 0, "RES_PERIOD reset");
  read_expect(REG_RES_AMPL, 32'h0, 1'b0, 0, "RES_AMPL reset");
  read_expect(REG_RES_CMD, 32'h0, 1'b0, 0, "RES_CMD reset");
  read_expect(REG_RES_PERIOD_ACTIVE, RES_PERIOD_RESET, 1'b0, 0, "RES_PERIOD_ACTIVE reset");
  for (int r = 0; r < NUM_RES; r++) begin
    read_expect(res_set_addr(r), 32'h0000_00FA, 1'b0, 0, "RES_SET reset");
    read_expect(res_set_active_addr(r), 32'h0000_00FA, 1'b0, 0, "RES_SET_ACTIVE reset");
    for (int w = 0; w < 7; w++) begin
      read_expect(res_word_addr(r, w), 32'h0, 1'b0, 0, "resolver word reset");
    end
    read_expect(res_word_addr(r, 15), 32'h0, 1'b0, 0, "RES_FAULT reset");
  end
  check(cfg.res_period == 17'(RES_PERIOD_RESET) && cfg.res_period_shadow == 17'(RES_PERIOD_RESET),
        "excitation period at reset");
  check(cfg.res_ampl == 0 && !cfg.res_commit_pending, "amplitude and commit at reset");

  // read-write fields
  write_expect(REG_RES_AMPL, 32'hFFFF_FFFF, 1'b0, "RES_AMPL");
  read_expect(REG_RES_AMPL, 32'h0000_FFFF, 1'b0, 0, "RES_AMPL mask");
  check(cfg.res_ampl == 16'hFFFF, "res_ampl");
  write_expect(REG_RES_AMPL, 32'h0000_1234, 1'b0, "RES_AMPL");
  write_expect(REG_RES_PERIOD, 32'hFFFF_FFFF, 1'b0, "RES_PERIOD");
  read_expect(REG_RES_PERIOD, 32'h0001_FFFF, 1'b0, 0, "RES_PERIOD mask");
  write_expect(REG_RES_PERIOD, 32'h0000_0000, 1'b0, "RES_PERIOD");
  u_apb.write_strb(REG_RES_PERIOD, 32'h0001_9C40, 4'b0100);
  read_expect(REG_RES_PERIOD, 32'h0001_0000, 1'b0, 0, "RES_PERIOD byte 2 only");
  write_expect(REG_RES_PERIOD, RES_PERIOD_RESET, 1'b0, "RES_PERIOD");
  for (int r = 0; r < NUM_RES; r++) begin
    write_expect(res_set_addr(r), 32'hFFFF_FFFF, 1'b0, "RES_SET");
    read_expect(res_set_addr(r), 32'hFFFF_01FF, 1'b0, 0, "RES_SET mask");
    check(cfg.res_set_shadow[r] == 32'hFFFF_01FF, "res_set_shadow");
    write_expect(res_set_addr(r), 32'(r) << 16 | 32'(100 + r), 1'b0, "RES_SET");
    for (int w = 0; w < 7; w++) begin
      logic [31:0] mask;
      mask = w == 2 || w == 6 ? 32'hFFFF_FFFF : w == 3 ? 32'h0001_FFFF : w == 4 ? 32'h00FF_FFFF
           : w == 5 ? 32'h0000_FFFF : 32'h001F_FFFF;
      write_expect(res_word_addr(r, w), 32'hFFFF_FFFF, 1'b0, "resolver word");
      read_expect(res_word_addr(r, w), mask, 1'b0, 0, $sformatf("resolver %0d word %0d mask", r, w
                  ));
      write_expect(res_word_addr(r, w), 32'hA5C3_0000 ^ 32'(r << 8 | w), 1'b0, "resolver word");
    end
  end
  for (int r = 0; r < NUM_RES; r++) begin
    for (int w = 0; w < 7; w++) begin
      logic [31:0] mask;
      mask = w == 2 || w == 6 ? 32'hFFFF_FFFF : w == 3 ? 32'h0001_FFFF : w == 4 ? 32'h00FF_FFFF
           : w == 5 ? 32'h0000_FFFF : 32'h001F_FFFF;
      read_expect(res_word_addr(r, w), (32'hA5C3_0000 ^ 32'(r << 8 | w)) & mask, 1'b0, 0,
                  "resolver word read back");
      check(cfg.res_cfg[r][w] == ((32'hA5C3_0000 ^ 32'(r << 8 | w)) & mask), $sformatf(
            "res_cfg[%0d][%0d]", r, w));
    end
    // word 7 is reserved: it reads zero and ignores writes
    write_expect(res_word_addr(r, 7), 32'hFFFF_FFFF, 1'b0, "reserved word 7");
    read_expect(res_word_addr(r, 7), 32'h0, 1'b0, 0, "reserved word 7");
    check(cfg.res_cfg[r][7] == 0, "res_cfg word 7");
    read_expect(res_set_addr(r), 32'(r) << 16 | 32'(100 + r), 1'b0, 0, "RES_SET read back");
  end

  // read-only words
  for (int r = 0; r < NUM_RES; r++) begin
    for (int w = 0; w < RES_STATUS_WORDS; w++) begin
      read_expect(res_word_addr(r, 8 + w), cfg.res_status[r][w], 1'b0, 0, "resolver status");
      write_expect(res_word_addr(r, 8 + w), 32'h1, 1'b1, "resolver status write");
    end
    write_expect(res_set_active_addr(r), 32'h1, 1'b1, "RES_SET_ACTIVE write");
  end
  write_expect(REG_RES_PERIOD_ACTIVE, 32'h1, 1'b1, "RES_PERIOD_ACTIVE write");
  write_expect(REG_RES_STATE, 32'h1, 1'b1, "RES_STATE write");
  read_expect(REG_RES_STATE, cfg.res_state, 1'b0, 0, "RES_STATE");
  cfg.res_state = 32'h0001_0F03;
  read_expect(REG_RES_STATE, 32'h0001_0F03, 1'b0, 0, "RES_STATE");

  // power manager counters 0 to 12
  for (int i = 0; i < PM_COUNT_WORDS; i++) begin
    read_expect(REG_PM_COUNT_BASE + PADDR_W'(4 * i), cfg.pm_count[i], 1'b0, 0, "PM_COUNT");
  end

  // unmapped offsets
  for (int offset = 'h074; offset < 'h080; offset += 4) begin
    read_expect(PADDR_W'(offset), 32'h0, 1'b1, 0, $sformatf("unmapped %03h", offset));
  end
  for (int offset = 'h094; offset < 'h0A0; offset += 4) begin
    read_expect(PADDR_W'(offset), 32'h0, 1'b1, 0, $sformatf("unmapped %03h", offset));
    write_expect(PADDR_W'(offset), 32'h1, 1'b1, $sformatf("unmapped %03h", offset));
  end
  for (int offset = 'h0E0; offset < 'h800; offset += 4) begin
    read_expect(PADDR_W'(offset), 32'h0, 1'b1, 0, $sformatf("unmapped %03h", offset));
  end
  for (int offset = 'hB00; offset < 'h1000; offset += 4) begin
    read_expect(PADDR_W'(offset), 32'h0, 1'b1, 0, $sformatf("unmapped %03h", offset));
  end
  write_expect(14'h0E0, 32'h1, 1'b1, "unmapped 0E0");
  write_expect(14'hB00, 32'h1, 1'b1, "unmapped B00");
  write_expect(14'h7FC, 32'h1, 1'b1, "unmapped 7FC");
  write_expect(14'hFFC, 32'h1, 1'b1, "unmapped FFC");
  read_expect(res_word_addr(3, 2) + 14'h1, 32'h0, 1'b1, 0, "misaligned resolver word");
  read_expect(REG_RES_PERIOD + 14'h2, 32'h0, 1'b1, 0, "misaligned RES_PERIOD");

  // core words in core reset
  core_reset_during(1'b1);
  read_expect(REG_RES_CMD, 32'h0, 1'b1, 0, "RES_CMD in core reset");
  write_expect(REG_RES_CMD, 32'h1, 1'b1, "RES_CMD write in core reset");
  read_expect(REG_RES_STATE, 32'h0, 1'b1, 0, "RES_STATE in core reset");
  read_expect(res_word_addr(6, 13), 32'h0, 1'b1, 0, "RES_FLAGS in core reset");
  read_expect(res_word_addr(6, 15), 32'h0, 1'b0, 0, "RES_FAULT in core reset");
  read_expect(res_word_addr(6, 2), (32'hA5C3_0000 ^ 32'(6 << 8 | 2)), 1'b0, 0,
              "RES_MAG in core reset");
  write_expect(REG_RES_AMPL, 32'h0000_0042, 1'b0, "RES_AMPL in core reset");
  write_expect(res_set_addr(1), 32'h0000_0080, 1'b0, "RES_SET in core reset");
  core_reset_during(1'b0);
  check(!cfg.res_commit_pending, "commit after the refused commit in core reset");
  read_expect(REG_RES_AMPL, 32'h0000_0042, 1'b0, 0, "RES_AMPL written in core reset");

  // back to the reset set
  write_expect(REG_RES_AMPL, 32'h0, 1'b0, "RES_AMPL");
  for (int r = 0; r < NUM_RES; r++) write_expect(res_set_addr(r), 32'hFA, 1'b0, "RES_SET");
endtask

// shadow set helpers
task automatic set_shadow(input int period, input int osr, input int delay);
  write_expect(REG_RES_PERIOD, 32'(period), 1'b0, "RES_PERIOD");
  for (int r = 0; r < NUM_RES; r++) begin
    write_expect(res_set_addr(r), 32'(delay) << 16 | 32'(osr), 1'b0, "RES_SET");
  end
endtask

// a commit write, its outcome, and with no resolver on the copy in the next cycle
task automatic commit_expect(input bit refused, input string text);
  logic [31:0] period;
  logic [31:0] sets[NUM_RES];
  logic [31:0] period_before;
  period_before = 32'(cfg.res_period);
  period = 32'(cfg.res_period_shadow);
  for (int r = 0; r < NUM_RES; r++) sets[r] = cfg.res_set_shadow[r];
  write_expect(REG_RES_CMD, 32'h1, refused, text);
  @(negedge clk);
  if (refused) begin
    check(!cfg.res_commit_pending, $sformatf("%s: refused commit left pending", text));
    check(32'(cfg.res_period) == period_before, $sformatf("%s: refused commit applied", text));
  end else begin
    // the copy was made at the end of the answer cycle
    check(!cfg.res_commit_pending, $sformatf("%s: commit still pending", text));
    check(32'(cfg.res_period) == period, $sformatf("%s: active period %0d", text, cfg.res_period));
    for (int r = 0; r < NUM_RES; r++) begin
      check(cfg.res_set[r] == sets[r], $sformatf("%s: active set %0d", text, r));
    end
    read_expect(REG_RES_PERIOD_ACTIVE, period, 1'b0, 0, $sformatf("%s: RES_PERIOD_ACTIVE", text));
  end
  read_expect(REG_RES_CMD, 32'h0, 1'b0, 0, $sformatf("%s: RES_CMD", text));
endtask

// every range of the commit check, at its edges
task automatic test_res_commit_ranges();
  write_expect(REG_SDM_DIV, 32'd20, 1'b0, "SDM_DIV");
  set_shadow(40000, 250, 0);
  commit_expect(1'b0, "reset set");

  // period
  set_shadow(40001, 100, 0);
  commit_expect(1'b1, "odd period");
  set_shadow(19998, 100, 0);
  commit_expect(1'b1, "period below 20000");
  set_shadow(80002, 100, 0);
  commit_expect(1'b1, "period above 80000");
  set_shadow(131070, 100, 0);
  commit_expect(1'b1, "period at the field maximum");
  set_shadow(20000, 100, 0);
  commit_expect(1'b0, "period 20000");
  set_shadow(80000, 100, 0);
  commit_expect(1'b0, "period 80000");

  // oversampling ratio and delay of each resolver alone
  for (int r = 0; r < NUM_RES; r++) begin
    set_shadow(40000, 100, 0);
    write_expect(res_set_addr(r), 32'd15, 1'b0, "RES_SET");
    commit_expect(1'b1, $sformatf("resolver %0d OSR 15", r));
    write_expect(res_set_addr(r), 32'd257, 1'b0, "RES_SET");
    commit_expect(1'b1, $sformatf("resolver %0d OSR 257", r));
    write_expect(res_set_addr(r), 32'd0, 1'b0, "RES_SET");
    commit_expect(1'b1, $sformatf("resolver %0d OSR 0", r));
    write_expect(res_set_addr(r), 32'd16, 1'b0, "RES_SET");
    commit_expect(1'b0, $sformatf("resolver %0d OSR 16", r));
    write_expect(res_set_addr(r), 32'd256, 1'b0, "RES_SET");
    commit_expect(1'b0, $sformatf("resolver %0d OSR 256", r));
    write_expect(res_set_addr(r), 32'd10000 << 16 | 32'd100, 1'b0, "RES_SET");
    commit_expect(1'b1, $sformatf("resolver %0d delay of a quarter period", r));
    write_expect(res_set_addr(r), 32'd9999 << 16 | 32'd100, 1'b0, "RES_SET");
    commit_expect(1'b0, $sformatf("resolver %0d delay just below a quarter period", r));
    write_expect(res_set_addr(r), 32'hFFFF << 16 | 32'd100, 1'b0, "RES_SET");
    commit_expect(1'b1, $sformatf("resolver %0d delay 65535", r));
  end

  // a quarter of a period that is not a multiple of four
  set_shadow(20002, 100, 5000);
  commit_expect(1'b0, "delay 5000 below 20002 / 4");
  set_shadow(20002, 100, 5001);
  commit_expect(1'b1, "delay 5001 above 20002 / 4");

  // mark within half a period: 3 x OSR x DIV at most PERIOD
  write_expect(REG_SDM_DIV, 32'd40, 1'b0, "SDM_DIV");
  set_shadow(24000, 200, 0);
  commit_expect(1'b0, "3 OSR DIV equal to the period");
  write_expect(REG_RES_PERIOD, 32'd23998, 1'b0, "RES_PERIOD");
  commit_expect(1'b1, "3 OSR DIV above the period");
  for (int r = 0; r < NUM_RES; r++) begin
    set_shadow(24000, 100, 0);
    write_expect(res_set_addr(r), 32'd201, 1'b0, "RES_SET");
    commit_expect(1'b1, $sformatf("resolver %0d, 3 OSR DIV above the period", r));
  end
  // the divider is taken clamped to 16..40, and a new divider counts at once
  set_shadow(20000, 166, 0);
  write_expect(REG_SDM_DIV, 32'd63, 1'b0, "SDM_DIV");
  commit_expect(1'b0, "divider 63 taken as 40");
  write_expect(REG_SDM_DIV, 32'd41, 1'b0, "SDM_DIV");
  commit_expect(1'b0, "divider 41 taken as 40");
  write_expect(REG_RES_SET_BASE, 32'd167, 1'b0, "RES_SET");
  commit_expect(1'b1, "divider 41 taken as 40, OSR 167");
  write_expect(REG_SDM_DIV, 32'd39, 1'b0, "SDM_DIV");
  commit_expect(1'b0, "divider 39, OSR 167");
  set_shadow(20000, 256, 0);
  write_expect(REG_SDM_DIV, 32'd8, 1'b0, "SDM_DIV");
  commit_expect(1'b0, "divider 8 taken as 16");
  write_expect(REG_SDM_DIV, 32'd26, 1'b0, "SDM_DIV");
  commit_expect(1'b0, "divider 26, OSR 256");
  write_expect(REG_SDM_DIV, 32'd27, 1'b0, "SDM_DIV");
  commit_expect(1'b1, "divider 27, OSR 256");
  write_expect(REG_SDM_DIV, 32'd20, 1'b0, "SDM_DIV");
  commit_expect(1'b0, "divider 20, OSR 256");

  // a commit write without the bit, or without byte 0, is no commit
  set_shadow(30000, 100, 0);
  write_expect(REG_RES_CMD, 32'h0, 1'b0, "RES_CMD zero");
  check(!cfg.res_commit_pending && cfg.res_period == 17'd20000, "RES_CMD zero applied");
  u_apb.write_strb(REG_RES_CMD, 32'h1, 4'b1110);
  check(!cfg.res_commit_pending && cfg.res_period == 17'd20000, "RES_CMD without byte 0 applied");
  write_expect(REG_RES_PERIOD, 32'd30001, 1'b0, "RES_PERIOD");
  write_expect(REG_RES_CMD, 32'hFFFF_FFFE, 1'b0, "RES_CMD without the bit, set out of range");

  set_shadow(40000, 250, 0);
  commit_expect(1'b0, "reset set again");
endtask

// the copy by cfg.res_apply while a resolver is on, and by the host once none is
task automatic test_res_apply();
  logic [16:0] pending_seen[4];
  logic [16:0] period_seen [4];

  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;
  write_expect(REG_SDM_DIV, 32'd20, 1'b0, "SDM_DIV");

  // resolver 1 on
  ctrl_write(0, LEND | 32'hC0, 4'hF, 1'b0, "axis 0 lends pair 1");
  set_shadow(30000, 50, 7);
  write_expect(REG_RES_CMD, 32'h1, 1'b0, "commit");
  wait_cycles(20);
  check(cfg.res_commit_pending && cfg.res_period == 17'(RES_PERIOD_RESET),
        "commit held while a resolver is on");
  read_expect(REG_RES_CMD, 32'h1, 1'b0, 0, "RES_CMD pending");
  write_expect(REG_RES_PERIOD, 32'd30002, 1'b1, "RES_PERIOD while pending");
  write_expect(res_set_addr(5), 32'd60, 1'b1, "RES_SET while pending");
  write_expect(REG_RES_AMPL, 32'h4000, 1'b0, "RES_AMPL while pending");
  write_expect(REG_RES_CMD, 32'h1, 1'b0, "commit while pending");
  read_expect(REG_RES_PERIOD, 32'd30000, 1'b0, 0, "RES_PERIOD kept");
  read_expect(res_set_addr(5), 32'd7 << 16 | 32'd50, 1'b0, 0, "RES_SET kept");
  // a second lender keeps the commit waiting
  ctrl_write(1, LEND | CH_ALL, 4'hF, 1'b0, "axis 1 lends");
  ctrl_write(0, 32'h0, 4'hF, 1'b0, "axis 0 stops lending");
  wait_cycles(4);
  check(cfg.res_commit_pending, "commit held while axis 1 lends");

  // apply by the resolver unit: the words copy at the end of the pulse
  @(negedge clk);
  cfg.res_apply = 1'b1;
  check(cfg.res_period == 17'(RES_PERIOD_RESET), "period before the apply");
  @(negedge clk);
  cfg.res_apply = 1'b0;
  check(!cfg.res_commit_pending, "commit after the apply");
  check(cfg.res_period == 17'd30000, "period after the apply");
  for (int r = 0; r < NUM_RES; r++) begin
    check(cfg.res_set[r] == (32'd7 << 16 | 32'd50), "set after the apply");
  end
  read_expect(res_set_active_addr(2), 32'd7 << 16 | 32'd50, 1'b0, 0, "RES_SET_ACTIVE");
  read_expect(REG_RES_PERIOD_ACTIVE, 32'd30000, 1'b0, 0, "RES_PERIOD_ACTIVE");

  // an apply pulse with no commit pending changes nothing
  write_expect(REG_RES_PERIOD, 32'd32000, 1'b0, "RES_PERIOD");
  @(negedge clk);
  cfg.res_apply = 1'b1;
  @(negedge clk);
  cfg.res_apply = 1'b0;
  check(cfg.res_period == 17'd30000, "apply pulse with no commit");

  // a shadow write in the cycle of the apply is refused
  write_expect(REG_RES_CMD, 32'h1, 1'b0, "commit");
  fork
    write_expect(REG_RES_PERIOD, 32'd34000, 1'b1, "RES_PERIOD in the cycle of the apply");
    begin
      do @(negedge clk); while (!(psel && !penable));
      cfg.res_apply = 1'b1;
      @(negedge clk);
      cfg.res_apply = 1'b0;
    end
  join
  check(cfg.res_period == 17'd32000 && !cfg.res_commit_pending, "apply met by a shadow write");
  read_expect(REG_RES_PERIOD, 32'd32000, 1'b0, 0, "RES_PERIOD after the refused write");

  // a commit write in the cycle of the apply leaves a new commit pending
  write_expect(REG_RES_PERIOD, 32'd36000, 1'b0, "RES_PERIOD");
  write_expect(REG_RES_CMD, 32'h1, 1'b0, "commit");
  fork
    write_expect(REG_RES_CMD, 32'h1, 1'b0, "commit in the cycle of the apply");
    begin
      do @(negedge clk); while (!(psel && !penable));
      cfg.res_apply = 1'b1;
      @(negedge clk);
      cfg.res_apply = 1'b0;
    end
  join
  check(cfg.res_period == 17'd36000 && cfg.res_commit_pending, "apply met by a commit write");
  @(negedge clk);
  cfg.res_apply = 1'b1;
  @(negedge clk);
  cfg.res_apply = 1'b0;
  check(!cfg.res_commit_pending, "second apply");

  // the host applies in the cycle after the last resolver turns off
  write_expect(REG_RES_PERIOD, 32'd38000, 1'b0, "RES_PERIOD");
  write_expect(REG_RES_CMD, 32'h1, 1'b0, "commit");
  ctrl_write(1, LEND | 32'h30, 4'hF, 1'b0, "axis 1 pair 1 off");
  wait_cycles(3);
  check(cfg.res_commit_pending, "commit held while resolver 2 is on");
  fork
    begin
      logic [31:0] unused;
      logic slverr;
      u_apb.transfer(1'b1, axis_addr(1, 'h000), LEND | 32'h10, 4'hF, unused, slverr);
      check(!slverr, "last resolver off");
    end
    begin
      do @(negedge clk); while (!(psel && !penable));
      for (int i = 0; i < 3; i++) begin
        pending_seen[i] = 17'(cfg.res_commit_pending);
        period_seen[i] = cfg.res_period;
        @(negedge clk);
      end
    end
  join
  ctrl_model[1] = LEND | 32'h10;
  check(pending_seen[0] == 1 && period_seen[0] == 17'd36000, "off write setup cycle");
  check(pending_seen[1] == 1 && period_seen[1] == 17'd36000,
        "cycle after the last resolver turned off");
  check(pending_seen[2] == 0 && period_seen[2] == 17'd38000, "cycle after the host apply");
  check_lend_outputs("all resolvers off");

  // with no resolver on, the copy ends the cycle after the commit's setup cycle
  write_expect(REG_RES_PERIOD, 32'd40000, 1'b0, "RES_PERIOD");
  fork
    write_expect(REG_RES_CMD, 32'h1, 1'b0, "commit with no resolver on");
    begin
      do @(negedge clk); while (!(psel && !penable));
      for (int i = 0; i < 3; i++) begin
        pending_seen[i] = 17'(cfg.res_commit_pending);
        period_seen[i] = cfg.res_period;
        @(negedge clk);
      end
    end
  join
  check(pending_seen[0] == 0 && period_seen[0] == 17'd38000, "commit setup cycle");
  check(pending_seen[1] == 1 && period_seen[1] == 17'd38000, "cycle after the commit setup cycle");
  check(pending_seen[2] == 0 && period_seen[2] == 17'd40000, "cycle after the host apply");

  // a core reset clears the commit and keeps both sets
  ctrl_write(1, LEND | CH_ALL, 4'hF, 1'b0, "axis 1 lends");
  write_expect(REG_RES_PERIOD, 32'd42000, 1'b0, "RES_PERIOD");
  write_expect(REG_RES_CMD, 32'h1, 1'b0, "commit");
  core_reset_during(1'b1);
  @(negedge clk);
  core_reset_during(1'b0);
  check(!cfg.res_commit_pending && cfg.res_period == 17'd40000, "core reset and a pending commit");
  read_expect(REG_RES_PERIOD, 32'd42000, 1'b0, 0, "RES_PERIOD after the core reset");
  read_expect(REG_RES_CMD, 32'h0, 1'b0, 0, "RES_CMD after the core reset");
  // core reset in the answer cycle of a commit, no resolver on: the reset wins, no copy
  ctrl_write(1, 32'h0, 4'hF, 1'b0, "axis 1 stops lending");
  fork
    write_expect(REG_RES_CMD, 32'h1, 1'b0, "commit, core reset in the answer cycle");
    reset_at(1'b0, 1, 1);
  join
  @(negedge clk);
  check(!cfg.res_commit_pending && cfg.res_period == 17'd40000, "commit met by a core reset");
  fork
    write_expect(REG_RES_CMD, 32'h1, 1'b1, "commit, core reset in the setup cycle");
    reset_at(1'b0, 0, 1);
  join
  check(!cfg.res_commit_pending && cfg.res_period == 17'd40000, "commit refused in core reset");
  commit_expect(1'b0, "commit after the core resets");
  set_shadow(40000, 250, 0);
  commit_expect(1'b0, "reset set");
  ctrl_clear_all();
endtask

// RES_FAULT and the block interrupts
task automatic pulse_fault(input int index, input logic [7:0] bits);
  @(negedge clk);
  cfg.evt_res_fault[index] = bits;
  @(negedge clk);
  cfg.evt_res_fault[index] = '0;
endtask

task automatic test_res_fault();
  logic [31:0] status;
  write_expect(REG_GLB_IRQ_STATUS, 32'hF, 1'b0, "GLB_IRQ_STATUS clear");
  write_expect(REG_GLB_IRQ_ENABLE, 32'hFFFF_FFFF, 1'b0, "GLB_IRQ_ENABLE");
  read_expect(REG_GLB_IRQ_ENABLE, 32'hF, 1'b0, 0, "GLB_IRQ_ENABLE mask");
  write_expect(REG_GLB_IRQ_ENABLE, 32'h0, 1'b0, "GLB_IRQ_ENABLE");

  for (int r = 0; r < NUM_RES; r++) begin
    pulse_fault(r, 8'h01 << r);
    pulse_fault(r, 8'h80 >> r);
  end
  for (int r = 0; r < NUM_RES; r++) begin
    read_expect(res_word_addr(r, 15), 32'(8'h01 << r | 8'h80 >> r), 1'b0, 0, "RES_FAULT collects");
  end
  read_expect(REG_GLB_IRQ_STATUS, 32'h4, 1'b0, 0, "GLB_IRQ_STATUS RES_FAULT");
  check(irq[4] == 1'b0, "irq 4 while disabled");

  // write-one-to-clear, by strobed bytes only
  u_apb.write_strb(res_word_addr(0, 15), 32'hFF, 4'b1110);
  read_expect(res_word_addr(0, 15), 32'h81, 1'b0, 0, "RES_FAULT without byte 0");
  write_expect(res_word_addr(0, 15), 32'h01, 1'b0, "RES_FAULT clear bit 0");
  read_expect(res_word_addr(0, 15), 32'h80, 1'b0, 0, "RES_FAULT after clearing bit 0");
  read_expect(res_word_addr(7, 15), 32'h81, 1'b0, 0, "RES_FAULT of resolver 7 kept");

  // an event wins over a clear in the write's setup cycle
  pulse_fault(3, 8'h0C);
  fork
    write_expect(res_word_addr(3, 15), 32'hFF, 1'b0, "RES_FAULT clear met by an event");
    begin
      do @(negedge clk); while (!(psel && !penable));
      cfg.evt_res_fault[3] = 8'h04;
      cfg.evt_res_fault[4] = 8'h40;
      @(negedge clk);
      cfg.evt_res_fault[3] = '0;
      cfg.evt_res_fault[4] = '0;
    end
  join
  read_expect(res_word_addr(3, 15), 32'h04, 1'b0, 0, "RES_FAULT event met by a clear");
  read_expect(res_word_addr(4, 15), 32'h58, 1'b0, 0, "RES_FAULT of another resolver");
  for (int r = 0; r < NUM_RES; r++) begin
    write_expect(res_word_addr(r, 15), 32'hFF, 1'b0, "RES_FAULT clear");
  end
  for (int r = 0; r < NUM_RES; r++) begin
    read_expect(res_word_addr(r, 15), 32'h0, 1'b0, 0, "RES_FAULT clear");
  end

  // RES_VALID and the line
  write_expect(REG_GLB_IRQ_STATUS, 32'hF, 1'b0, "GLB_IRQ_STATUS clear");
  read_expect(REG_GLB_IRQ_STATUS, 32'h0, 1'b0, 0, "GLB_IRQ_STATUS clear");
  for (int r = 0; r < NUM_RES; r++) begin
    @(negedge clk);
    cfg.evt_res_valid[r] = 1'b1;
    @(negedge clk);
    cfg.evt_res_valid[r] = 1'b0;
    read_expect(REG_GLB_IRQ_STATUS, 32'h8, 1'b0, 0, "GLB_IRQ_STATUS RES_VALID");
    write_expect(REG_GLB_IRQ_STATUS, 32'h8, 1'b0, "GLB_IRQ_STATUS clear");
  end
  write_expect(REG_GLB_IRQ_ENABLE, 32'h8, 1'b0, "GLB_IRQ_ENABLE RES_VALID");
  pulse_fault(5, 8'h10);
  wait_cycles(2);
  check(irq[4] == 1'b0, "irq 4 with RES_FAULT not enabled");
  @(negedge clk);
  cfg.evt_res_valid[6] = 1'b1;
  @(negedge clk);
  cfg.evt_res_valid[6] = 1'b0;
  check(irq[4] == 1'b0, "irq 4 in the cycle the status bit sets");
  @(negedge clk);
  check(irq[4] == 1'b1, "irq 4 one cycle after the status bit");
  // a clear met by an event keeps the bit
  fork
    write_expect(REG_GLB_IRQ_STATUS, 32'hC, 1'b0, "GLB_IRQ_STATUS clear met by events");
    begin
      do @(negedge clk); while (!(psel && !penable));
      cfg.evt_res_valid[0] = 1'b1;
      @(negedge clk);
      cfg.evt_res_valid[0] = 1'b0;
    end
  join
  read_expect(REG_GLB_IRQ_STATUS, 32'h8, 1'b0, 0, "RES_VALID kept, RES_FAULT cleared");
  write_expect(REG_GLB_IRQ_ENABLE, 32'h4, 1'b0, "GLB_IRQ_ENABLE RES_FAULT");
  wait_cycles(1);
  @(negedge clk);
  check(irq[4] == 1'b0, "irq 4 with only RES_VALID set");
  pulse_fault(2, 8'h02);
  @(negedge clk);
  check(irq[4] == 1'b1, "irq 4 on RES_FAULT");
  write_expect(REG_GLB_IRQ_STATUS, 32'hF, 1'b0, "GLB_IRQ_STATUS clear");
  write_expect(res_word_addr(5, 15), 32'hFF, 1'b0, "RES_FAULT clear");
  write_expect(res_word_addr(2, 15), 32'hFF, 1'b0, "RES_FAULT clear");
  write_expect(REG_GLB_IRQ_ENABLE, 32'h0, 1'b0, "GLB_IRQ_ENABLE");
  @(negedge clk);
  status = 32'(irq);
  check(status[4] == 1'b0, "irq 4 cleared");
endtask

// a non-reset value in every resolver register
task automatic fill_res_registers();
  ctrl_clear_all();
  ctrl_write(2, LEND | CH_ALL, 4'hF, 1'b0, "axis 2 lends");
  ctrl_write(0, source_of(2, 1) | CH_ALL, 4'hF, 1'b0, "axis 0 on resolver 5");
  write_expect(REG_SDM_DIV, 32'd20, 1'b0, "SDM_DIV");
  set_shadow(50000, 125, 11);
  write_expect(REG_RES_AMPL, 32'h5555, 1'b0, "RES_AMPL");
  write_expect(REG_RES_CMD, 32'h1, 1'b0, "commit");
  @(negedge clk);
  cfg.res_apply = 1'b1;
  @(negedge clk);
  cfg.res_apply = 1'b0;
  set_shadow(60000, 128, 12);
  write_expect(REG_RES_CMD, 32'h1, 1'b0, "commit");
  for (int r = 0; r < NUM_RES; r++) begin
    write_expect(res_word_addr(r, 4), 32'h0003_0100 + 32'(r), 1'b0, "RES_TRACK");
  end
  pulse_fault(6, 8'h21);
endtask

task automatic expect_res_reset_values(input string text);
  read_expect(REG_RES_PERIOD, RES_PERIOD_RESET, 1'b0, 0, {text, ": RES_PERIOD"});
  read_expect(REG_RES_AMPL, 32'h0, 1'b0, 0, {text, ": RES_AMPL"});
  read_expect(REG_RES_CMD, 32'h0, 1'b0, 0, {text, ": RES_CMD"});
  read_expect(REG_RES_PERIOD_ACTIVE, RES_PERIOD_RESET, 1'b0, 0, {text, ": RES_PERIOD_ACTIVE"});
  for (int r = 0; r < NUM_RES; r++) begin
    read_expect(res_set_addr(r), 32'hFA, 1'b0, 0, {text, ": RES_SET"});
    read_expect(res_set_active_addr(r), 32'hFA, 1'b0, 0, {text, ": RES_SET_ACTIVE"});
    read_expect(res_word_addr(r, 4), 32'h0, 1'b0, 0, {text, ": RES_TRACK"});
    read_expect(res_word_addr(r, 15), 32'h0, 1'b0, 0, {text, ": RES_FAULT"});
  end
  for (int n = 0; n < NUM_AXES; n++) begin
    read_expect(axis_addr(n, 'h000), 32'h0, 1'b0, 0, {text, ": AX_CTRL"});
  end
  check(cfg.res_on == '0 && cfg.lend == '0 && cfg.res_source == '0, {text, ": lending outputs"});
  check(!cfg.res_commit_pending, {text, ": commit pending"});
endtask

task automatic expect_res_filled(input bit pending, input string text);
  read_expect(REG_RES_PERIOD, 32'd60000, 1'b0, 0, {text, ": RES_PERIOD"});
  read_expect(REG_RES_AMPL, 32'h5555, 1'b0, 0, {text, ": RES_AMPL"});
  read_expect(REG_RES_CMD, 32'(pending), 1'b0, 0, {text, ": RES_CMD"});
  read_expect(REG_RES_PERIOD_ACTIVE, 32'd50000, 1'b0, 0, {text, ": RES_PERIOD_ACTIVE"});
  for (int r = 0; r < NUM_RES; r++) begin
    read_expect(res_set_addr(r), 32'd12 << 16 | 32'd128, 1'b0, 0, {text, ": RES_SET"});
    read_expect(res_set_active_addr(r), 32'd11 << 16 | 32'd125, 1'b0, 0, {text, ": RES_SET_ACTIVE"
                });
    read_expect(res_word_addr(r, 4), 32'h0003_0100 + 32'(r), 1'b0, 0, {text, ": RES_TRACK"});
    read_expect(res_word_addr(r, 15), r == 6 ? 32'h21 : 32'h0, 1'b0, 0, {text, ": RES_FAULT"});
  end
  read_expect(axis_addr(2, 'h000), LEND | CH_ALL, 1'b0, 0, {text, ": AX_CTRL2"});
  read_expect(axis_addr(0, 'h000), source_of(2, 1) | CH_ALL, 1'b0, 0, {text, ": AX_CTRL0"});
endtask

// resets alone, in traffic, and an access in the first cycle after each
task automatic test_res_resets();
  logic [31:0] data;
  logic slverr;

  // core reset: host registers kept, the commit cleared
  fill_res_registers();
  expect_res_filled(1'b1, "before the core reset");
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  fork
    read_expect(REG_RES_STATE, 32'h0, 1'b1, 0, "RES_STATE set up in the last core reset cycle");
    begin
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
    end
  join
  @(negedge clk);
  rst_n = 1'b0;
  cfg.res_state = 32'h0000_0030;
  repeat (3) @(posedge clk);
  fork
    read_expect(REG_RES_STATE, 32'h0000_0030, 1'b0, 0,
                "RES_STATE set up in the first cycle after a core reset");
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
  join
  expect_res_filled(1'b0, "after the core reset");
  check(cfg.res_on == 8'h30, "resolvers 4 and 5 on after the core reset");
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  fork
    read_expect(res_word_addr(5, 8), cfg.res_status[5][0], 1'b0, 0,
                "RES_ANGLE set up in the first cycle after a core reset");
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
  join

  // core reset in traffic: shadow words are host registers, the commit is a core word
  for (int from = 0; from <= 1; from ++) begin
    fork
      write_expect(res_set_addr(3), 32'd13 << 16 | 32'd128, 1'b0,
                   "RES_SET write over a core reset");
      reset_at(1'b0, from, 1);
    join
    read_expect(res_set_addr(3), 32'd13 << 16 | 32'd128, 1'b0, 0, "RES_SET after a core reset");
    write_expect(res_set_addr(3), 32'd12 << 16 | 32'd128, 1'b0, "RES_SET");
    fork
      write_expect(REG_RES_CMD, 32'h1, from == 0, "commit over a core reset");
      reset_at(1'b0, from, 1);
    join
    @(negedge clk);
    check(!cfg.res_commit_pending, $sformatf(
          "commit after a core reset %0d cycles after the setup", from));
    fork
      write_expect(res_word_addr(6, 15), 32'h01, 1'b0, "RES_FAULT clear over a core reset");
      reset_at(1'b0, from, 1);
    join
    read_expect(res_word_addr(6, 15), 32'h20, 1'b0, 0, "RES_FAULT after a clear over a core reset");
    write_expect(res_word_addr(6, 15), 32'h20, 1'b0, "RES_FAULT clear");
    pulse_fault(6, 8'h21);
  end

  // host reset alone
  fill_res_registers();
  fork
    read_expect(REG_RES_PERIOD, 32'd60000, 1'b0, 0, "RES_PERIOD, host reset in the answer cycle");
    reset_at(1'b1, 1, 1);
  join
  expect_res_reset_values("after a host reset");
  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;

  // host reset in the setup cycle: taken after it, against reset values
  fill_res_registers();
  fork
    read_expect(res_set_active_addr(4), 32'hFA, 1'b0, 2,
                "RES_SET_ACTIVE, host reset in the setup cycle");
    reset_at(1'b1, 0, 2);
  join
  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;
  fork
    write_expect(axis_addr(3, 'h000), LEND | CH_ALL, 1'b0,
                 "AX_CTRL lend, host reset in the setup cycle");
    reset_at(1'b1, 0, 1);
  join
  ctrl_model[3] = LEND | CH_ALL;
  check_lend_outputs("lender written after a host reset");
  // a lending write in the answer cycle of a host reset is cleared with everything else
  fork
    write_expect(axis_addr(0, 'h000), source_of(3, 1), 1'b0,
                 "AX_CTRL source, host reset in the answer cycle");
    reset_at(1'b1, 1, 1);
  join
  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;
  check_lend_outputs("after a host reset in the answer cycle");

  // host reset in traffic, then accesses in the first cycle after it
  fill_res_registers();
  fork
    begin
      for (int i = 0; i < 12; i++) begin
        u_apb.write_raw(res_word_addr(i % NUM_RES, 5), 32'h0000_0100 + 32'(i), slverr);
      end
    end
    begin
      wait_cycles(9);
      @(negedge clk);
      presetn = 1'b0;
      @(negedge clk);
      presetn = 1'b1;
    end
  join
  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;

  // the writes after the reset stay, those before it are gone
  for (int r = 0; r < NUM_RES; r++) begin
    u_apb.read_raw(res_word_addr(r, 5), data, slverr);
    check(!slverr && (data == 32'h0 || data[31:8] == 24'h000001), $sformatf(
          "RES_ACQ %0d after a host reset in traffic: %08h", r, data));
  end
  expect_res_reset_values("after a host reset in traffic");
  @(negedge clk);
  presetn = 1'b0;
  repeat (3) @(posedge clk);
  fork
    read_expect(REG_RES_PERIOD_ACTIVE, RES_PERIOD_RESET, 1'b0, 0,
                "RES_PERIOD_ACTIVE set up in the first cycle after a host reset");
    begin
      @(negedge clk);
      presetn = 1'b1;
    end
  join
  @(negedge clk);
  presetn = 1'b0;
  repeat (3) @(posedge clk);
  fork
    write_expect(REG_RES_CMD, 32'h1, 1'b0, "commit set up in the first cycle after a host reset");
    begin
      @(negedge clk);
      presetn = 1'b1;
    end
  join
  @(negedge clk);
  check(!cfg.res_commit_pending && cfg.res_period == 17'(RES_PERIOD_RESET),
        "commit of the reset set after a host reset");
  for (int r = 0; r < NUM_RES; r++) write_expect(res_word_addr(r, 5), 32'h0, 1'b0, "RES_ACQ");
endtask
