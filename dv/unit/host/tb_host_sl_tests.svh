// sensorless block, observer slots, AX_CTRL.SENSORLESS, G1 and G2, the new interrupt bits

localparam logic [31:0] SENSORLESS = 32'h1 << AX_CTRL_SENSORLESS;
localparam logic [31:0] MODE_ASYNC = 32'h1 << 4;
localparam logic [31:0] MODE_SYNC_PI = 32'h0000_0004;
localparam logic [31:0] SL_BITS = 32'h1 << AX_IRQ_SL_MODE | 32'h1 << AX_IRQ_SL_LOST;

// sensorless words as the testbench expects them
logic [31:0] sl_model[NUM_AXES][SL_CFG_WORDS];
logic [31:0] obs_model[NUM_OBS][RES_CFG_WORDS];

function automatic logic [PADDR_W-1:0] sl_addr(input int axis, input int word);
  return axis_addr(axis, int'(AX_SL_BASE) + 4 * word);
endfunction

function automatic logic [PADDR_W-1:0] obs_addr(input int slot, input int word);
  return REG_OBS_BASE + PADDR_W'(slot * RES_STRIDE + 4 * word);
endfunction

function automatic logic [PADDR_W-1:0] prm_addr(input int axis, input bit active, input int word);
  return axis_addr(axis, (active ? 'h280 : 'h200) + 4 * word);
endfunction

function automatic sid_word_t sl_status_value(input int axis, input int word);
  return status_value(8, axis, word);
endfunction

function automatic sid_word_t obs_status_value(input int slot, input int word);
  return status_value(9, slot, word);
endfunction

// the refusal of a sensorless-block write, from the block's rule
function automatic bit sl_rule_refuses(input int axis, input int word, input logic [31:0] data,
                                       input logic [3:0] strobe);
  logic [31:0] handover;
  logic [31:0] low;
  handover = sl_model[axis][SL_CFG_HANDOVER];
  low = sl_model[axis][SL_CFG_LOW];
  if (word == SL_CFG_HANDOVER) handover = strobe_merge(handover, data, strobe);
  if (word == SL_CFG_LOW) low = strobe_merge(low, data, strobe);
  return handover != 0 && low >= handover;
endfunction

// the reset state of the new words
task automatic sl_model_reset();
  for (int n = 0; n < NUM_AXES; n++) for (int w = 0; w < SL_CFG_WORDS; w++) sl_model[n][w] = '0;
  for (int s = 0; s < NUM_OBS; s++) for (int w = 0; w < RES_CFG_WORDS; w++) obs_model[s][w] = '0;
endtask

// every sensorless and observer word against the model, and what the units see
task automatic expect_sl_words(input string text);
  for (int n = 0; n < NUM_AXES; n++) begin
    for (int w = 0; w < SL_CFG_WORDS; w++) begin
      read_expect(sl_addr(n, w), sl_model[n][w], 1'b0, 0, $sformatf("%s: axis %0d SL word %0d",
                  text, n, w));
      check(cfg.sl_cfg[n][w] == sl_model[n][w], $sformatf("%s: sl_cfg[%0d][%0d] %08h", text, n, w,
            cfg.sl_cfg[n][w]));
    end
  end
  for (int s = 0; s < NUM_OBS; s++) begin
    for (int w = 0; w < RES_CFG_WORDS; w++) begin
      read_expect(obs_addr(s, w), obs_model[s][w], 1'b0, 0, $sformatf("%s: slot %0d word %0d",
                  text, s, w));
      check(cfg.obs_cfg[s][w] == obs_model[s][w], $sformatf("%s: obs_cfg[%0d][%0d] %08h", text, s,
            w, cfg.obs_cfg[s][w]));
    end
    read_expect(obs_addr(s, 15), 32'h0, 1'b0, 0, $sformatf("%s: slot %0d word 15", text, s));
  end
endtask

// one sensorless-block write against an explicit expectation, also checked against the rule
task automatic sl_write(input int axis, input int word, input logic [31:0] data,
                        input logic [3:0] strobe, input bit refused, input string text);
  logic [31:0] unused;
  logic slverr;
  check(sl_rule_refuses(axis, word, data, strobe) == refused, $sformatf(
        "%s: the rule of the testbench disagrees with the expectation", text));
  u_apb.transfer(1'b1, sl_addr(axis, word), data, strobe, unused, slverr);
  check(slverr == refused, $sformatf("%s: SL word %0d of axis %0d, write %08h strobe %b, PSLVERR %0b",
        text, word, axis, data, strobe, slverr));
  if (!refused) begin
    sl_model[axis][word] = strobe_merge(sl_model[axis][word], data, strobe) & sl_cfg_mask(word);
  end
  read_expect(sl_addr(axis, SL_CFG_HANDOVER), sl_model[axis][SL_CFG_HANDOVER], 1'b0, 0,
              {text, ": SL_HANDOVER"});
  read_expect(sl_addr(axis, SL_CFG_LOW), sl_model[axis][SL_CFG_LOW], 1'b0, 0, {text, ": SL_LOW"});
  read_expect(sl_addr(axis, word), sl_model[axis][word], 1'b0, 0, {text, ": word written"});
  check(cfg.sl_cfg[axis][word] == sl_model[axis][word], {text, ": sl_cfg"});
endtask

// the scheduler's apply, returning after the copy
task automatic apply_pulse(input int axis);
  @(negedge clk);
  cfg.apply[axis] = 1'b1;
  @(negedge clk);
  cfg.apply[axis] = 1'b0;
  @(negedge clk);
  check(!cfg.commit_pending[axis], "commit pending after the apply");
endtask

task automatic commit_and_apply(input int axis);
  write_expect(axis_addr(axis, 'h004), 32'h1 << AX_CMD_COMMIT, 1'b0, "commit");
  apply_pulse(axis);
endtask

task automatic set_mode(input int axis, input logic [31:0] mode);
  write_expect(prm_addr(axis, 1'b0, PRM_MODE), mode, 1'b0, "PRM_MODE");
  commit_and_apply(axis);
  check(cfg.prm[axis][PRM_MODE] == mode, $sformatf("active PRM_MODE %08h", cfg.prm[axis][PRM_MODE]));
endtask

// map, reset values, masks, read-only and reserved words, strobes
task automatic test_sl_map();
  sl_model_reset();
  expect_sl_words("reset values");
  for (int n = 0; n < NUM_AXES; n++) begin
    check(!cfg.sensorless[n], "sensorless at reset");
    for (int w = 0; w < SL_STATUS_WORDS; w++) begin
      read_expect(sl_addr(n, SL_CFG_WORDS + w), sl_status_value(n, w), 1'b0, 0, $sformatf(
                  "axis %0d SL status word %0d", n, SL_CFG_WORDS + w));
      write_expect(sl_addr(n, SL_CFG_WORDS + w), 32'h0, 1'b1, "SL status write");
    end
    read_expect(prm_addr(n, 1'b0, PRM_OBS_G1), 32'h0, 1'b0, 0, "G1 reset");
    read_expect(prm_addr(n, 1'b1, PRM_OBS_G2), 32'h0, 1'b0, 0, "active G2 reset");
  end
  for (int s = 0; s < NUM_OBS; s++) begin
    for (int w = 0; w < RES_STATUS_WORDS; w++) begin
      read_expect(obs_addr(s, RES_STATUS_FIRST + w), obs_status_value(s, w), 1'b0, 0, $sformatf(
                  "slot %0d status word %0d", s, RES_STATUS_FIRST + w));
      write_expect(obs_addr(s, RES_STATUS_FIRST + w), 32'h0, 1'b1, "slot status write");
    end
  end

  // every writable bit; HANDOVER all ones with LOW 0, then LOW just below it
  for (int n = 0; n < NUM_AXES; n++) begin
    for (int w = 0; w < SL_CFG_WORDS; w++) begin
      logic [31:0] data;
      data = w == SL_CFG_LOW ? 32'hFFFF_FFFE : 32'hFFFF_FFFF;
      sl_write(n, w, data, 4'hF, 1'b0, "all ones");
    end
  end
  for (int n = 0; n < NUM_AXES; n++) begin
    check(sl_model[n][SL_CFG_TIMEOUT] == 32'h0000_FFFF && sl_model[n][7] == 0, "SL masks");
  end
  for (int s = 0; s < NUM_OBS; s++) begin
    for (int w = 0; w < RES_CFG_WORDS; w++) begin
      write_expect(obs_addr(s, w), 32'hFFFF_FFFF, 1'b0, "slot word all ones");
      obs_model[s][w] = res_cfg_mask(w);
    end
    write_expect(obs_addr(s, 15), 32'hFFFF_FFFF, 1'b0, "slot word 15");
  end
  expect_sl_words("all ones");

  // distinct values, and strobed bytes only
  for (int n = 0; n < NUM_AXES; n++) begin
    for (int w = 0; w < SL_CFG_WORDS; w++) begin
      if (w == SL_CFG_HANDOVER || w == SL_CFG_LOW) continue;
      sl_write(n, w, 32'h5A00_C300 ^ 32'(n << 4 | w), 4'hF, 1'b0, "value");
      sl_write(n, w, 32'hFFFF_FFFF, 4'($urandom_range(1, 14)), 1'b0, "strobed bytes");
      sl_write(n, w, 32'h1234_5678, 4'h0, 1'b0, "no strobe");
    end
  end
  for (int s = 0; s < NUM_OBS; s++) begin
    for (int w = 0; w < RES_CFG_WORDS - 1; w++) begin
      logic [3:0] strobe;
      strobe = 4'($urandom_range(1, 14));
      write_expect(obs_addr(s, w), 32'hA5C3_0000 ^ 32'(s << 8 | w), 1'b0, "slot word");
      u_apb.write_strb(obs_addr(s, w), 32'h0F0F_0F0F, strobe);
      obs_model[s][w] = strobe_merge(32'hA5C3_0000 ^ 32'(s << 8 | w), 32'h0F0F_0F0F, strobe)
                      & res_cfg_mask(w);
    end
  end
  expect_sl_words("strobed writes");

  // unmapped offsets around the new blocks, misaligned words
  for (int n = 0; n < NUM_AXES; n++) begin
    read_expect(axis_addr(n, 'h03C), 32'h0, 1'b1, 0, "axis offset 03C");
    write_expect(axis_addr(n, 'h03C), 32'h1, 1'b1, "axis offset 03C");
    read_expect(sl_addr(n, 2) + 14'h2, 32'h0, 1'b1, 0, "misaligned SL word");
    write_expect(sl_addr(n, 2) + 14'h1, 32'h0, 1'b1, "misaligned SL word");
    write_expect(axis_addr(n, 'h080 + 4 * COEF_WORDS), 32'h1, 1'b1, "above the COEF words");
  end
  for (int offset = 'hB00; offset < 'h1000; offset += 'h40) begin
    read_expect(PADDR_W'(offset), 32'h0, 1'b1, 0, $sformatf("unmapped %03h", offset));
    write_expect(PADDR_W'(offset + 'h3C), 32'h1, 1'b1, $sformatf("unmapped %03h", offset + 'h3C));
  end
  read_expect(obs_addr(3, 14) + 14'h2, 32'h0, 1'b1, 0, "misaligned slot word");
  expect_sl_words("after the refused accesses");

  // core words in core reset; the configuration words stay host registers
  core_reset_during(1'b1);
  for (int n = 0; n < NUM_AXES; n++) begin
    read_expect(sl_addr(n, SL_CFG_WORDS + SL_ST_STATE), 32'h0, 1'b1, 0, "SL_STATE in core reset");
    read_expect(sl_addr(n, 15), 32'h0, 1'b1, 0, "SL_SPEED in core reset");
    read_expect(axis_addr(n, 'h080 + 4 * (COEF_WORDS - 1)), 32'h0, 1'b1, 0, "last COEF word in core reset");
    sl_write(n, SL_CFG_TARGET, 32'hFEDC_BA98 ^ 32'(n), 4'hF, 1'b0, "SL_TARGET in core reset");
    read_expect(sl_addr(n, 7), 32'h0, 1'b0, 0, "SL word 7 in core reset");
  end
  for (int s = 0; s < NUM_OBS; s++) begin
    read_expect(obs_addr(s, 8), 32'h0, 1'b1, 0, "slot angle in core reset");
    read_expect(obs_addr(s, 14), 32'h0, 1'b1, 0, "OBS_EMF in core reset");
    read_expect(obs_addr(s, 15), 32'h0, 1'b0, 0, "slot word 15 in core reset");
    write_expect(obs_addr(s, RES_CFG_ACQ), 32'(100 + s), 1'b0, "slot ACQ in core reset");
    obs_model[s][RES_CFG_ACQ] = 32'(100 + s);
  end
  core_reset_during(1'b0);
  expect_sl_words("after the core reset");

  // the status words follow their units
  for (int n = 0; n < NUM_AXES; n++) cfg.sl_status[n][SL_ST_ANGLE] = 32'h8000_0000 | 32'(n);
  for (int s = 0; s < NUM_OBS; s++) cfg.obs_status[s][RES_ST_DC] = 32'h7FFF_8000 ^ 32'(s);
  for (int n = 0; n < NUM_AXES; n++) begin
    read_expect(sl_addr(n, SL_CFG_WORDS + SL_ST_ANGLE), 32'h8000_0000 | 32'(n), 1'b0, 0, "SL_ANGLE");
    read_expect(obs_addr(n, RES_STATUS_FIRST + RES_ST_DC), 32'h7FFF_8000 ^ 32'(n), 1'b0, 0, "OBS_EMF");
    cfg.sl_status[n][SL_ST_ANGLE] = sl_status_value(n, SL_ST_ANGLE);
    cfg.obs_status[n][RES_ST_DC] = obs_status_value(n, RES_ST_DC);
  end

  // the scheduler's gate skips in STATUS word 38
  cfg.sched_status[2][ST_SCHED_WORDS-2] = 32'h0000_1234;
  read_expect(axis_addr(2, 'h300 + 4 * (ST_SCHED_FIRST + 6)), 32'h0000_1234, 1'b0, 0, "SCHED word 38");
  cfg.sched_status[2][ST_SCHED_WORDS-2] = status_value(3, 2, 6);
endtask

// SL_HANDOVER and SL_LOW: a nonzero HANDOVER stays above LOW, whichever is written
task automatic test_sl_speeds();
  for (int n = 0; n < NUM_AXES; n++) begin
    sl_write(n, SL_CFG_HANDOVER, 32'h0, 4'hF, 1'b0, "HANDOVER 0");
    sl_write(n, SL_CFG_LOW, 32'h0, 4'hF, 1'b0, "LOW 0");
  end

  // LOW first
  sl_write(0, SL_CFG_LOW, 32'h0001_0000, 4'hF, 1'b0, "LOW while HANDOVER is 0");
  sl_write(0, SL_CFG_HANDOVER, 32'h0001_0000, 4'hF, 1'b1, "HANDOVER equal to LOW");
  sl_write(0, SL_CFG_HANDOVER, 32'h0000_FFFF, 4'hF, 1'b1, "HANDOVER below LOW");
  sl_write(0, SL_CFG_HANDOVER, 32'h0001_0001, 4'hF, 1'b0, "HANDOVER just above LOW");
  sl_write(0, SL_CFG_LOW, 32'h0001_0001, 4'hF, 1'b1, "LOW raised to HANDOVER");
  sl_write(0, SL_CFG_LOW, 32'hFFFF_FFFF, 4'hF, 1'b1, "LOW at its maximum");
  sl_write(0, SL_CFG_LOW, 32'h0001_0000, 4'hF, 1'b0, "LOW kept, written again");
  sl_write(0, SL_CFG_LOW, 32'h0, 4'hF, 1'b0, "LOW 0");

  // HANDOVER first
  sl_write(1, SL_CFG_HANDOVER, 32'h0000_0200, 4'hF, 1'b0, "HANDOVER while LOW is 0");
  sl_write(1, SL_CFG_LOW, 32'h0000_0200, 4'hF, 1'b1, "LOW equal to HANDOVER");
  sl_write(1, SL_CFG_LOW, 32'h0000_01FF, 4'hF, 1'b0, "LOW just below HANDOVER");
  sl_write(1, SL_CFG_HANDOVER, 32'h0000_01FF, 4'hF, 1'b1, "HANDOVER lowered to LOW");
  sl_write(1, SL_CFG_HANDOVER, 32'h0, 4'hF, 1'b0, "HANDOVER 0 with LOW above it");
  sl_write(1, SL_CFG_LOW, 32'hFFFF_FFFF, 4'hF, 1'b0, "any LOW while HANDOVER is 0");
  sl_write(1, SL_CFG_HANDOVER, 32'hFFFF_FFFF, 4'hF, 1'b1, "HANDOVER equal to the largest LOW");

  // the strobed bytes make the value that is checked
  sl_write(2, SL_CFG_HANDOVER, 32'h0000_0200, 4'hF, 1'b0, "HANDOVER");
  sl_write(2, SL_CFG_LOW, 32'h0000_0180, 4'hF, 1'b0, "LOW");
  sl_write(2, SL_CFG_HANDOVER, 32'h0000_0190, 4'b0010, 1'b1, "HANDOVER byte 1 only");
  sl_write(2, SL_CFG_HANDOVER, 32'h0000_0190, 4'b0011, 1'b0, "HANDOVER bytes 0 and 1");
  sl_write(2, SL_CFG_LOW, 32'hFF00_00FF, 4'b0001, 1'b1, "LOW byte 0 only");
  sl_write(2, SL_CFG_LOW, 32'hFF00_00FF, 4'b1000, 1'b1, "LOW byte 3 only");
  sl_write(2, SL_CFG_LOW, 32'hFF00_008F, 4'b0001, 1'b0, "LOW byte 0 only, below");
  sl_write(2, SL_CFG_HANDOVER, 32'hFFFF_FFFF, 4'b0000, 1'b0, "HANDOVER, no strobe");
  sl_write(2, SL_CFG_HANDOVER, 32'h0000_0000, 4'b0010, 1'b1, "HANDOVER byte 1 cleared");

  // the axes are independent
  sl_write(3, SL_CFG_HANDOVER, 32'h0000_0100, 4'hF, 1'b0, "axis 3 HANDOVER below axis 2 LOW");
  sl_write(3, SL_CFG_LOW, 32'h0000_00FF, 4'hF, 1'b0, "axis 3 LOW");

  // other words are not checked
  sl_write(3, SL_CFG_STEP, 32'h0000_0200, 4'hF, 1'b0, "STEP above HANDOVER");

  // random writes against the rule
  for (int i = 0; i < 300; i++) begin
    int axis;
    int word;
    logic [31:0] data;
    logic [3:0] strobe;
    axis = $urandom_range(NUM_AXES - 1);
    word = $urandom_range(1) ? SL_CFG_HANDOVER : SL_CFG_LOW;
    data = $urandom_range(3) == 0 ? $urandom : 32'($urandom_range(600));
    strobe = $urandom_range(2) == 0 ? 4'($urandom) : 4'hF;
    sl_write(axis, word, data, strobe, sl_rule_refuses(axis, word, data, strobe), "random");
  end
  expect_sl_words("after the speed rule");
endtask

// AX_CTRL.SENSORLESS and its refusals, commits to a sensorless axis
task automatic test_sl_ctrl();
  int rearms;
  logic [31:0] unused;
  logic slverr;

  ctrl_clear_all();
  for (int n = 0; n < NUM_AXES; n++) set_mode(n, MODE_SYNC_PI);

  // set and cleared while disabled
  ctrl_write(0, SENSORLESS, 4'hF, 1'b0, "sensorless");
  check_lend_outputs("axis 0 sensorless");
  ctrl_write(0, 32'h0, 4'hF, 1'b0, "sensorless cleared");
  ctrl_write(0, SENSORLESS | ENABLE | CH_ALL, 4'hF, 1'b0, "sensorless and enabled at once");
  check_lend_outputs("axis 0 sensorless and enabled");

  // an enabled axis keeps its source
  ctrl_write(0, ENABLE | CH_ALL, 4'hF, 1'b1, "enabled, sensorless cleared");
  ctrl_write(0, CH_ALL, 4'hF, 1'b1, "disabled and sensorless cleared at once");
  ctrl_write(0, 32'h0, 4'b0100, 1'b1, "enabled, byte 2 clears sensorless");
  ctrl_write(0, SENSORLESS | ENABLE | 32'h0300, 4'hF, 1'b0, "enabled, sensorless kept, SAFE and Hall");
  ctrl_write(0, 32'h0, 4'b1011, 1'b0, "disabled, byte 2 not strobed");
  ctrl_write(0, 32'h0, 4'b0100, 1'b0, "sensorless cleared while disabled");
  ctrl_write(0, ENABLE, 4'hF, 1'b0, "enabled with a sensor");
  ctrl_write(0, ENABLE | SENSORLESS, 4'hF, 1'b1, "enabled, sensorless set");
  ctrl_write(0, SENSORLESS, 4'b0100, 1'b1, "enabled, sensorless set by byte 2");
  ctrl_write(0, SENSORLESS, 4'hF, 1'b1, "sensorless set and disabled at once");
  ctrl_write(0, 32'h0, 4'hF, 1'b0, "disabled");

  // never with a resolver source or lending
  ctrl_write(1, LEND | CH_ALL, 4'hF, 1'b0, "axis 1 lends");
  ctrl_write(0, SENSORLESS | source_of(1, 0), 4'hF, 1'b1, "sensorless on a resolver");
  ctrl_write(0, source_of(1, 0), 4'hF, 1'b0, "axis 0 on resolver 2");
  ctrl_write(0, SENSORLESS | source_of(1, 0), 4'hF, 1'b1, "resolver axis made sensorless");
  ctrl_write(0, SENSORLESS, 4'b0100, 1'b1, "resolver axis made sensorless by byte 2");
  ctrl_write(0, SENSORLESS, 4'hF, 1'b0, "resolver left for the observer");
  ctrl_write(0, SENSORLESS | source_of(1, 0), 4'hF, 1'b1, "sensorless axis takes a resolver");
  ctrl_write(0, source_of(1, 0), 4'b0010, 1'b1, "sensorless axis takes a resolver by byte 1");
  ctrl_write(1, SENSORLESS | LEND | CH_ALL, 4'hF, 1'b1, "lender made sensorless");
  ctrl_write(1, SENSORLESS, 4'b0100, 1'b1, "lender made sensorless by byte 2");
  ctrl_write(2, SENSORLESS | LEND, 4'hF, 1'b1, "sensorless and lending at once");
  ctrl_write(0, SENSORLESS | LEND | CH_ALL, 4'hF, 1'b1, "sensorless axis lends");
  ctrl_write(0, LEND, 4'b0010, 1'b1, "sensorless axis lends by byte 1");
  ctrl_write(0, SENSORLESS | 32'h0200, 4'hF, 1'b0, "sensorless axis, ANGLE_SRC ignored");
  ctrl_write(1, 32'h0, 4'hF, 1'b0, "axis 1 stops lending");
  ctrl_write(0, 32'h0, 4'hF, 1'b0, "axis 0 clear");

  // asynchronous sampling of the active set is accepted
  set_mode(2, MODE_SYNC_PI | MODE_ASYNC);
  ctrl_write(2, SENSORLESS, 4'hF, 1'b0, "sensorless with async sampling");
  check_lend_outputs("axis 2 sensorless on an async set");
  ctrl_write(2, SENSORLESS | ENABLE | CH_ALL, 4'hF, 1'b0, "sensorless and enabled with async sampling");
  check_lend_outputs("axis 2 sensorless and enabled on an async set");
  ctrl_write(2, SENSORLESS | CH_ALL, 4'hF, 1'b0, "disabled, sensorless kept");
  ctrl_write(2, CH_ALL, 4'hF, 1'b0, "sensorless cleared while disabled");
  ctrl_write(2, ENABLE | CH_ALL, 4'hF, 1'b0, "async axis with a sensor");
  ctrl_write(2, 32'h0, 4'hF, 1'b0, "disabled");
  write_expect(prm_addr(2, 1'b0, PRM_MODE), MODE_SYNC_PI, 1'b0, "shadow sync");
  ctrl_write(2, SENSORLESS, 4'hF, 1'b0, "sync shadow, async active");
  commit_and_apply(2);
  check(cfg.prm[2][PRM_MODE] == MODE_SYNC_PI, "sync set on a sensorless axis");
  ctrl_write(2, SENSORLESS, 4'hF, 1'b0, "sync active");

  // a commit of an async set to a sensorless axis is taken with its re-arm
  write_expect(prm_addr(2, 1'b0, PRM_MODE), MODE_SYNC_PI | MODE_ASYNC, 1'b0, "shadow async");
  rearms = 0;
  fork
    begin
      u_apb.transfer(1'b1, axis_addr(2, 'h004), 32'h1 << AX_CMD_COMMIT | 32'h1 << AX_CMD_REARM,
                     4'hF, unused, slverr);
      check(!slverr, "commit and re-arm of an async set to a sensorless axis");
      wait_cycles(3);
    end
    repeat (8) begin
      @(negedge clk);
      if (cfg.rearm[2]) rearms++;
    end
  join
  check(rearms == 1 && cfg.commit_pending[2], "an async commit left no re-arm pulse or no commit");
  read_expect(axis_addr(2, 'h004), 32'h1 << AX_CMD_COMMIT | 32'(cfg.coef_valid[2]) << 2, 1'b0, 0,
              "AX_CMD with the async commit pending");
  write_expect(prm_addr(2, 1'b0, PRM_MODE), MODE_SYNC_PI, 1'b1, "shadow write while the commit is pending");
  apply_pulse(2);
  check(cfg.prm[2][PRM_MODE] == (MODE_SYNC_PI | MODE_ASYNC), "async set applied to a sensorless axis");
  read_expect(axis_addr(2, 'h004), 32'(cfg.coef_valid[2]) << 2, 1'b0, 0, "AX_CMD after the apply");
  u_apb.write_strb(axis_addr(2, 'h004), 32'h1 << AX_CMD_COMMIT, 4'b1110);
  check(!cfg.commit_pending[2], "commit bit without its strobe");
  rearms = 0;
  fork
    write_expect(axis_addr(2, 'h004), 32'h1 << AX_CMD_REARM, 1'b0, "re-arm alone, async shadow");
    repeat (6) begin
      @(negedge clk);
      if (cfg.rearm[2]) rearms++;
    end
  join
  check(rearms == 1, $sformatf("%0d re-arm pulses", rearms));
  ctrl_write(2, 32'h0, 4'hF, 1'b0, "axis 2 back to a sensor");
  ctrl_write(2, SENSORLESS, 4'hF, 1'b0, "sensorless on the async set");
  write_expect(prm_addr(2, 1'b0, PRM_MODE), MODE_SYNC_PI, 1'b0, "shadow sync");
  commit_and_apply(2);
  ctrl_write(2, 32'h0, 4'hF, 1'b0, "axis 2 back to a sensor");

  // a pending commit of either kind leaves SENSORLESS free
  write_expect(prm_addr(3, 1'b0, PRM_MODE), MODE_SYNC_PI | MODE_ASYNC, 1'b0, "shadow async");
  write_expect(axis_addr(3, 'h004), 32'h1 << AX_CMD_COMMIT, 1'b0, "commit");
  ctrl_write(3, SENSORLESS, 4'hF, 1'b0, "sensorless while an async set is pending");
  apply_pulse(3);
  check(cfg.prm[3][PRM_MODE] == (MODE_SYNC_PI | MODE_ASYNC), "async set applied to axis 3");
  write_expect(prm_addr(3, 1'b0, PRM_MODE), MODE_SYNC_PI, 1'b0, "shadow sync");
  write_expect(axis_addr(3, 'h004), 32'h1 << AX_CMD_COMMIT, 1'b0, "commit");
  ctrl_write(3, CH_ALL, 4'hF, 1'b0, "sensorless cleared while a sync set is pending");
  ctrl_write(3, SENSORLESS, 4'hF, 1'b0, "sensorless while a sync set is pending over an async one");
  apply_pulse(3);
  write_expect(prm_addr(3, 1'b0, PRM_MODE), MODE_SYNC_PI | MODE_ASYNC, 1'b0, "shadow async");
  write_expect(axis_addr(3, 'h004), 32'h1 << AX_CMD_COMMIT, 1'b0, "commit of an async set");
  apply_pulse(3);
  write_expect(prm_addr(3, 1'b0, PRM_MODE), MODE_SYNC_PI | 32'h1, 1'b0, "shadow deadbeat");
  commit_and_apply(3);
  check(cfg.prm[3][PRM_MODE] == (MODE_SYNC_PI | 32'h1), "sync commit to a sensorless axis");

  // core reset clears ENABLE and keeps SENSORLESS
  ctrl_write(3, SENSORLESS | ENABLE | CH_ALL, 4'hF, 1'b0, "axis 3 enabled");
  fork
    write_expect(axis_addr(3, 'h000), CH_ALL, 1'b1, "sensorless cleared, core reset in the setup cycle");
    reset_at(1'b0, 0, 1);
  join
  ctrl_model[3] = SENSORLESS | CH_ALL;
  check_lend_outputs("after a core reset");
  ctrl_write(3, CH_ALL, 4'hF, 1'b0, "sensorless cleared after the core reset");
  ctrl_write(3, SENSORLESS | ENABLE | CH_ALL, 4'hF, 1'b0, "axis 3 enabled again");
  fork
    write_expect(axis_addr(3, 'h000), CH_ALL, 1'b1, "sensorless cleared, core reset in the answer cycle");
    reset_at(1'b0, 1, 1);
  join
  ctrl_model[3] = SENSORLESS | CH_ALL;
  check_lend_outputs("after a core reset in the answer cycle");
  ctrl_clear_all();
  check_lend_outputs("all clear");
endtask

// AX_IRQ bits 6 and 7
task automatic pulse_sl_event(input int axis, input bit lost);
  @(negedge clk);
  if (lost) cfg.evt_sl_lost[axis] = 1'b1;
  else cfg.evt_sl_mode[axis] = 1'b1;
  @(negedge clk);
  cfg.evt_sl_lost[axis] = 1'b0;
  cfg.evt_sl_mode[axis] = 1'b0;
endtask

task automatic test_sl_irq();
  for (int n = 0; n < NUM_AXES; n++) begin
    write_expect(axis_addr(n, 'h010), 32'hFFFF_FFFF, 1'b0, "AX_IRQ_ENABLE");
    read_expect(axis_addr(n, 'h010), 32'h0000_00FF, 1'b0, 0, "AX_IRQ_ENABLE mask");
    write_expect(axis_addr(n, 'h010), 32'h0, 1'b0, "AX_IRQ_ENABLE");
    write_expect(axis_addr(n, 'h00C), 32'hFFFF_FFFF, 1'b0, "AX_IRQ_STATUS clear");
    read_expect(axis_addr(n, 'h00C), 32'h0, 1'b0, 0, "AX_IRQ_STATUS clear");
  end

  // each event sets its own bit of its own axis
  for (int n = 0; n < NUM_AXES; n++) begin
    for (int lost = 0; lost <= 1; lost++) begin
      pulse_sl_event(n, lost);
      for (int m = 0; m < NUM_AXES; m++) begin
        read_expect(axis_addr(m, 'h00C), m == n ? 32'h1 << (AX_IRQ_SL_MODE + lost) : 32'h0, 1'b0,
                    0, $sformatf("AX_IRQ_STATUS %0d after an event of axis %0d", m, n));
      end
      check(irq == '0, "irq with the bits not enabled");
      write_expect(axis_addr(n, 'h00C), 32'h1 << (AX_IRQ_SL_MODE + lost), 1'b0, "clear");
    end
  end

  // the line, one cycle after the bit
  write_expect(axis_addr(1, 'h010), 32'h1 << AX_IRQ_SL_LOST, 1'b0, "enable SL_LOST");
  pulse_sl_event(1, 1'b0);
  wait_cycles(2);
  check(irq[1] == 1'b0, "irq 1 on SL_MODE with only SL_LOST enabled");
  @(negedge clk);
  cfg.evt_sl_lost[1] = 1'b1;
  @(negedge clk);
  cfg.evt_sl_lost[1] = 1'b0;
  check(irq[1] == 1'b0, "irq 1 in the cycle the status bit sets");
  @(negedge clk);
  check(irq == 5'b00010, "irq 1 one cycle after SL_LOST");
  read_expect(axis_addr(1, 'h00C), SL_BITS, 1'b0, 0, "both bits");

  // write-one-to-clear by strobed bytes, and an event wins over a clear
  u_apb.write_strb(axis_addr(1, 'h00C), SL_BITS, 4'b1110);
  read_expect(axis_addr(1, 'h00C), SL_BITS, 1'b0, 0, "clear without byte 0");
  fork
    write_expect(axis_addr(1, 'h00C), SL_BITS, 1'b0, "clear met by SL_MODE");
    begin
      do @(negedge clk); while (!(psel && !penable));
      cfg.evt_sl_mode[1] = 1'b1;
      @(negedge clk);
      cfg.evt_sl_mode[1] = 1'b0;
    end
  join
  read_expect(axis_addr(1, 'h00C), 32'h1 << AX_IRQ_SL_MODE, 1'b0, 0, "SL_MODE kept, SL_LOST cleared");
  wait_cycles(1);
  @(negedge clk);
  check(irq[1] == 1'b0, "irq 1 after SL_LOST cleared");
  write_expect(axis_addr(1, 'h010), SL_BITS, 1'b0, "enable both");
  wait_cycles(1);
  @(negedge clk);
  check(irq[1] == 1'b1, "irq 1 on SL_MODE");
  write_expect(axis_addr(1, 'h00C), 32'hFF, 1'b0, "clear");
  write_expect(axis_addr(1, 'h010), 32'h0, 1'b0, "disable");

  // a host reset clears them
  pulse_sl_event(3, 1'b1);
  fork
    read_expect(axis_addr(3, 'h00C), 32'h1 << AX_IRQ_SL_LOST, 1'b0, 0, "SL_LOST, host reset in the answer cycle");
    reset_at(1'b1, 1, 1);
  join
  read_expect(axis_addr(3, 'h00C), 32'h0, 1'b0, 0, "SL_LOST after a host reset");
  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;
  sl_model_reset();
endtask

// G1 and G2 in both sets, applied with the rest of the set
task automatic test_sl_gains();
  for (int n = 0; n < NUM_AXES; n++) begin
    write_expect(prm_addr(n, 1'b0, PRM_OBS_G1), 32'hFFFF_FFFF, 1'b0, "G1");
    write_expect(prm_addr(n, 1'b0, PRM_OBS_G2), 32'hFFFF_FFFF, 1'b0, "G2");
    read_expect(prm_addr(n, 1'b0, PRM_OBS_G1), prm_mask(PRM_OBS_G1), 1'b0, 0, "G1 mask");
    read_expect(prm_addr(n, 1'b0, PRM_OBS_G2), 32'h3F03_FFFF, 1'b0, 0, "G2 mask");
    write_expect(prm_addr(n, 1'b0, PRM_OBS_G1), 32'h0E01_2345 + 32'(n), 1'b0, "G1");
    u_apb.write_strb(prm_addr(n, 1'b0, PRM_OBS_G2), 32'h3102_ABCD, 4'b1001);
    write_expect(prm_addr(n, 1'b0, PRM_R), 32'h0001_0000 + 32'(n), 1'b0, "R");
    check(cfg.prm_shadow[n][PRM_OBS_G1] == 32'h0E01_2345 + 32'(n), "prm_shadow G1");
    check(cfg.prm_shadow[n][PRM_OBS_G2] == 32'h3103_FFCD, "prm_shadow G2, bytes 0 and 3");
    check(cfg.prm[n][PRM_OBS_G1] != cfg.prm_shadow[n][PRM_OBS_G1], "G1 active before the commit");
    write_expect(axis_addr(n, 'h004), 32'h1 << AX_CMD_COMMIT, 1'b0, "commit");
    write_expect(prm_addr(n, 1'b0, PRM_OBS_G2), 32'h0, 1'b1, "G2 while the commit is pending");
    @(negedge clk);
    cfg.apply[n] = 1'b1;
    @(negedge clk);
    cfg.apply[n] = 1'b0;
    check(cfg.prm[n][PRM_OBS_G1] != 32'h0E01_2345 + 32'(n), "G1 active in the apply cycle");
    @(negedge clk);
    check(cfg.prm[n][PRM_OBS_G1] == 32'h0E01_2345 + 32'(n) && cfg.prm[n][PRM_OBS_G2] == 32'h3103_FFCD
          && cfg.prm[n][PRM_R] == 32'h0001_0000 + 32'(n), "G1, G2 and R applied together");
    read_expect(prm_addr(n, 1'b1, PRM_OBS_G1), 32'h0E01_2345 + 32'(n), 1'b0, 0, "active G1");
    read_expect(prm_addr(n, 1'b1, PRM_OBS_G2), 32'h3103_FFCD, 1'b0, 0, "active G2");
    write_expect(prm_addr(n, 1'b1, PRM_OBS_G2), 32'h0, 1'b1, "active G2 write");
  end
  // words 30 and 31 stay reserved
  write_expect(prm_addr(0, 1'b0, 30), 32'hFFFF_FFFF, 1'b0, "PRM word 30");
  read_expect(prm_addr(0, 1'b0, 30), 32'h0, 1'b0, 0, "PRM word 30");
  // the gains are host registers
  core_reset_during(1'b1);
  read_expect(prm_addr(1, 1'b0, PRM_OBS_G1), 32'h0E01_2346, 1'b0, 0, "G1 in core reset");
  read_expect(prm_addr(1, 1'b1, PRM_OBS_G2), 32'h3103_FFCD, 1'b0, 0, "active G2 in core reset");
  core_reset_during(1'b0);
endtask

// a non-reset value in every new register
task automatic fill_sl_registers();
  ctrl_clear_all();
  for (int n = 0; n < NUM_AXES; n++) begin
    for (int w = 0; w < SL_CFG_WORDS - 1; w++) begin
      logic [31:0] value;
      value = w == SL_CFG_HANDOVER ? 32'h0002_0000 + 32'(n) : w == SL_CFG_LOW ? 32'h0001_0000
            : 32'hC0DE_0000 | 32'(n << 8 | w);
      sl_write(n, w, value, 4'hF, 1'b0, "fill");
    end
    write_expect(prm_addr(n, 1'b0, PRM_OBS_G1), 32'h0C00_0100 | 32'(n), 1'b0, "G1");
    write_expect(prm_addr(n, 1'b0, PRM_OBS_G2), 32'h0D00_0200 | 32'(n), 1'b0, "G2");
    commit_and_apply(n);
    write_expect(axis_addr(n, 'h00C), 32'hFF, 1'b0, "AX_IRQ_STATUS clear");
  end
  ctrl_write(1, SENSORLESS | ENABLE | CH_ALL, 4'hF, 1'b0, "axis 1 sensorless");
  ctrl_write(2, SENSORLESS | CH_ALL, 4'hF, 1'b0, "axis 2 sensorless");
  for (int s = 0; s < NUM_OBS; s++) begin
    for (int w = 0; w < RES_CFG_WORDS - 1; w++) begin
      write_expect(obs_addr(s, w), 32'h0000_1000 | 32'(s << 4 | w), 1'b0, "slot word");
      obs_model[s][w] = 32'h0000_1000 | 32'(s << 4 | w);
    end
  end
  pulse_sl_event(0, 1'b1);
  pulse_sl_event(2, 1'b0);
endtask

task automatic expect_sl_filled(input string text);
  expect_sl_words(text);
  for (int n = 0; n < NUM_AXES; n++) begin
    read_expect(prm_addr(n, 1'b0, PRM_OBS_G1), 32'h0C00_0100 | 32'(n), 1'b0, 0, {text, ": G1"});
    read_expect(prm_addr(n, 1'b1, PRM_OBS_G2), 32'h0D00_0200 | 32'(n), 1'b0, 0, {text, ": active G2"});
  end
  check(cfg.sensorless == 4'b0110, {text, ": sensorless"});
  read_expect(axis_addr(0, 'h00C), 32'h1 << AX_IRQ_SL_LOST, 1'b0, 0, {text, ": AX_IRQ_STATUS 0"});
  read_expect(axis_addr(2, 'h00C), 32'h1 << AX_IRQ_SL_MODE, 1'b0, 0, {text, ": AX_IRQ_STATUS 2"});
endtask

task automatic expect_sl_reset_values(input string text);
  sl_model_reset();
  expect_sl_words(text);
  for (int n = 0; n < NUM_AXES; n++) begin
    read_expect(prm_addr(n, 1'b0, PRM_OBS_G1), 32'h0, 1'b0, 0, {text, ": G1"});
    read_expect(prm_addr(n, 1'b1, PRM_OBS_G2), 32'h0, 1'b0, 0, {text, ": active G2"});
    read_expect(axis_addr(n, 'h000), 32'h0, 1'b0, 0, {text, ": AX_CTRL"});
    read_expect(axis_addr(n, 'h00C), 32'h0, 1'b0, 0, {text, ": AX_IRQ_STATUS"});
  end
  check(cfg.sensorless == '0 && cfg.axis_enable == '0, {text, ": sensorless and enables"});
endtask

// both resets, alone and under traffic, and an access in the first cycle after each
task automatic test_sl_resets();
  // core reset: host registers kept, ENABLE cleared
  fill_sl_registers();
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  fork
    read_expect(sl_addr(1, SL_CFG_WORDS + SL_ST_STATE), 32'h0, 1'b1, 0,
                "SL_STATE set up in the last core reset cycle");
    begin
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
    end
  join
  ctrl_model[1] = SENSORLESS | CH_ALL;
  check_lend_outputs("after a core reset");
  expect_sl_filled("after a core reset");
  @(negedge clk);
  rst_n = 1'b0;
  cfg.sl_status[1][SL_ST_STATE] = 32'h0;
  cfg.obs_status[1][RES_ST_FLAGS] = 32'h0;
  repeat (3) @(posedge clk);
  fork
    read_expect(sl_addr(1, SL_CFG_WORDS + SL_ST_STATE), 32'h0, 1'b0, 0,
                "SL_STATE set up in the first cycle after a core reset");
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
  join
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  fork
    read_expect(obs_addr(1, RES_STATUS_FIRST + RES_ST_FLAGS), 32'h0, 1'b0, 0,
                "slot flags set up in the first cycle after a core reset");
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
  join
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  fork
    ctrl_write(1, SENSORLESS | ENABLE | CH_ALL, 4'hF, 1'b0,
               "enable set up in the first cycle after a core reset");
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
  join
  cfg.sl_status[1][SL_ST_STATE] = sl_status_value(1, SL_ST_STATE);
  cfg.obs_status[1][RES_ST_FLAGS] = obs_status_value(1, RES_ST_FLAGS);

  // core reset over a write: the sensorless and slot words are written, the status refused
  for (int from = 0; from <= 1; from++) begin
    fork
      write_expect(sl_addr(0, SL_CFG_STEP), 32'h0000_0777, 1'b0, "SL_STEP over a core reset");
      reset_at(1'b0, from, 1);
    join
    sl_model[0][SL_CFG_STEP] = 32'h0000_0777;
    fork
      write_expect(obs_addr(2, RES_CFG_TRACK), 32'h0005_0100, 1'b0, "slot TRACK over a core reset");
      reset_at(1'b0, from, 1);
    join
    obs_model[2][RES_CFG_TRACK] = 32'h0005_0100;
    fork
      read_expect(sl_addr(0, 15), sl_status_value(0, SL_ST_SPEED), from == 0, 0,
                  "SL_SPEED over a core reset");
      reset_at(1'b0, from, 1);
    join
    fork
      read_expect(obs_addr(3, 9), obs_status_value(3, RES_ST_SPEED), from == 0, 0,
                  "slot speed over a core reset");
      reset_at(1'b0, from, 1);
    join
    fork
      sl_write(3, SL_CFG_LOW, 32'h0002_0003, 4'hF, 1'b1, "LOW above HANDOVER over a core reset");
      reset_at(1'b0, from, 1);
    join
  end
  ctrl_model[1] = SENSORLESS | CH_ALL;
  check_lend_outputs("after the core resets");
  expect_sl_words("after the core resets");

  // host reset alone
  fork
    read_expect(sl_addr(2, SL_CFG_ALIGN), sl_model[2][SL_CFG_ALIGN], 1'b0, 0,
                "SL_ALIGN, host reset in the answer cycle");
    reset_at(1'b1, 1, 1);
  join
  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;
  expect_sl_reset_values("after a host reset");

  // host reset in the setup cycle: the write is taken after it, against the reset values
  fill_sl_registers();
  fork
    read_expect(sl_addr(1, SL_CFG_TARGET), 32'h0, 1'b0, 2, "SL_TARGET, host reset in the setup cycle");
    reset_at(1'b1, 0, 2);
  join
  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;
  sl_model_reset();
  fill_sl_registers();
  fork
    write_expect(sl_addr(1, SL_CFG_HANDOVER), 32'h0000_8000, 1'b0,
                 "HANDOVER below the old LOW, host reset in the setup cycle");
    reset_at(1'b1, 0, 1);
  join
  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;
  sl_model_reset();
  sl_model[1][SL_CFG_HANDOVER] = 32'h0000_8000;
  expect_sl_words("HANDOVER written after a host reset");
  ctrl_write(1, ENABLE, 4'hF, 1'b0, "axis 1 enabled with a sensor");
  fork
    write_expect(axis_addr(1, 'h000), SENSORLESS, 1'b0,
                 "sensorless on an enabled axis, host reset in the setup cycle");
    reset_at(1'b1, 0, 1);
  join
  ctrl_model[1] = SENSORLESS;
  check_lend_outputs("sensorless written after a host reset");
  fork
    write_expect(obs_addr(0, RES_CFG_KP), 32'h0001_0002, 1'b0, "slot KP, host reset in the answer cycle");
    reset_at(1'b1, 1, 1);
  join
  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;
  expect_sl_reset_values("slot KP written before a host reset");

  // accesses in the first cycle after a host reset
  fill_sl_registers();
  @(negedge clk);
  presetn = 1'b0;
  repeat (3) @(posedge clk);
  fork
    read_expect(sl_addr(1, SL_CFG_HANDOVER), 32'h0, 1'b0, 0,
                "SL_HANDOVER set up in the first cycle after a host reset");
    begin
      @(negedge clk);
      presetn = 1'b1;
    end
  join
  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;
  sl_model_reset();
  fill_sl_registers();
  @(negedge clk);
  presetn = 1'b0;
  repeat (3) @(posedge clk);
  fork
    write_expect(sl_addr(2, SL_CFG_LOW), 32'h0004_0000, 1'b0,
                 "SL_LOW above the old HANDOVER, set up in the first cycle after a host reset");
    begin
      @(negedge clk);
      presetn = 1'b1;
    end
  join
  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;
  sl_model_reset();
  sl_model[2][SL_CFG_LOW] = 32'h0004_0000;
  expect_sl_words("LOW written in the first cycle after a host reset");
  @(negedge clk);
  presetn = 1'b0;
  repeat (3) @(posedge clk);
  fork
    read_expect(obs_addr(2, RES_STATUS_FIRST + RES_ST_ANGLE), obs_status_value(2, RES_ST_ANGLE), 1'b0, 0,
                "slot angle set up in the first cycle after a host reset");
    begin
      @(negedge clk);
      presetn = 1'b1;
    end
  join
  for (int n = 0; n < NUM_AXES; n++) ctrl_model[n] = '0;
  expect_sl_reset_values("after the host resets");
endtask
