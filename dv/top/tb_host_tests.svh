// register map as the specification gives it

typedef enum int {
  REG_RW,
  REG_RO,
  REG_LIVE,
  REG_WO,
  REG_W1C,
  REG_CMD
} reg_kind_e;

typedef struct {
  logic [PADDR_W-1:0] addr;
  string name;
  reg_kind_e kind;
  logic [31:0] reset;
  logic [31:0] mask;
  bit core;
  bit reserved_zero;
} reg_desc_t;

reg_desc_t reg_map[$];

function automatic void add_reg(input logic [PADDR_W-1:0] addr, input string name,
                                input reg_kind_e kind, input logic [31:0] reset,
                                input logic [31:0] mask, input bit core,
                                input bit reserved_zero = 1'b0);
  reg_desc_t desc;
  desc.addr = addr;
  desc.name = name;
  desc.kind = kind;
  desc.reset = reset;
  desc.mask = mask;
  desc.core = core;
  desc.reserved_zero = reserved_zero;
  reg_map.push_back(desc);
endfunction

function automatic void build_reg_map();
  reg_map.delete();
  add_reg(REG_ID, "ID", REG_RO, SID_ID_VALUE, '1, 1'b0);
  add_reg(REG_GLB_CTRL, "GLB_CTRL", REG_RW, 0, 32'h1, 1'b0);
  add_reg(REG_GLB_CMD, "GLB_CMD", REG_WO, 0, 32'h3, 1'b1);
  add_reg(REG_SDM_DIV, "SDM_DIV", REG_RW, 20, 32'h3f, 1'b0);
  add_reg(REG_GLB_STATUS, "GLB_STATUS", REG_LIVE, 0, 0, 1'b1);
  add_reg(REG_GLB_IRQ_STATUS, "GLB_IRQ_STATUS", REG_W1C, 0, 32'h3, 1'b0);
  add_reg(REG_GLB_IRQ_ENABLE, "GLB_IRQ_ENABLE", REG_RW, 0, 32'h3, 1'b0);
  add_reg(REG_CAP_CTRL, "CAP_CTRL", REG_RW, 0, 32'h0000_ff02, 1'b1);
  add_reg(REG_CAP_STATUS, "CAP_STATUS", REG_LIVE, 0, 0, 1'b1);
  for (int i = 0; i < PM_COUNT_WORDS; i++) begin
    add_reg(REG_PM_COUNT_BASE + PADDR_W'(4 * i), $sformatf("PM_COUNT[%0d]", i), REG_LIVE, 0, 0,
            1'b1);
  end
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    add_reg(axis_addr(axis, AX_CTRL), $sformatf("AX%0d_CTRL", axis), REG_RW, 0, 32'h7f1, 1'b0);
    add_reg(axis_addr(axis, AX_CMD), $sformatf("AX%0d_CMD", axis), REG_CMD, 0, 32'h1, 1'b1);
    add_reg(axis_addr(axis, AX_REF), $sformatf("AX%0d_REF", axis), REG_RW, 0, '1, 1'b0);
    add_reg(axis_addr(axis, AX_IRQ_STATUS), $sformatf("AX%0d_IRQ_STATUS", axis), REG_W1C, 0, 32'h3f,
            1'b0);
    add_reg(axis_addr(axis, AX_IRQ_ENABLE), $sformatf("AX%0d_IRQ_ENABLE", axis), REG_RW, 0, 32'h3f,
            1'b0);
    for (int word = 0; word < COEF_WORDS; word++) begin
      add_reg(axis_addr(axis, AX_COEF_BASE + 10'(4 * word)), $sformatf("AX%0d_COEF[%0d]", axis, word
              ), REG_LIVE, 0, 0, 1'b1);
    end
    for (int word = 0; word < CFG_WORDS; word++) begin
      add_reg(cfg_addr(axis, word), $sformatf("AX%0d_CFG[%0d]", axis, word), REG_RW, 0, cfg_mask(
              word), 1'b0, 1'b1);
    end
    for (int word = 0; word < PRM_WORDS; word++) begin
      add_reg(shadow_addr(axis, word), $sformatf("AX%0d_PRM_SHADOW[%0d]", axis, word), REG_RW, 0,
              prm_mask(word), 1'b0, 1'b1);
    end
    for (int word = 0; word < PRM_WORDS; word++) begin
      add_reg(active_addr(axis, word), $sformatf("AX%0d_PRM_ACTIVE[%0d]", axis, word), REG_RO, 0,
              '1, 1'b0);
    end
    for (int word = 0; word < STATUS_WORDS; word++) begin
      add_reg(status_addr(axis, word), $sformatf("AX%0d_STATUS[%0d]", axis, word), REG_LIVE, 0, 0,
              1'b1);
    end
  end
endfunction

function automatic bit is_axis_ctrl(input logic [PADDR_W-1:0] addr);
  return addr >= AXIS_BASE && addr < CAP_WINDOW_BASE && addr[9:0] == AX_CTRL;
endfunction

// expected read value of a read-write register after a write of data under a strobe
function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                      input logic [3:0] strobe, input logic [31:0] mask);
  logic [31:0] bytes;
  for (int i = 0; i < 4; i++) bytes[8*i+:8] = {8{strobe[i]}};
  return ((old & ~bytes) | (data & bytes)) & mask;
endfunction

function automatic logic [31:0] compare_mask(input reg_desc_t desc);
  return desc.reserved_zero ? 32'hffff_ffff : desc.mask;
endfunction

task automatic read_expect(input logic [PADDR_W-1:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask, input string name);
  logic [31:0] data;
  logic slverr;
  bus_read_raw(addr, data, slverr);
  check(!slverr, $sformatf("%s read answered PSLVERR", name));
  check((data & mask) === (expected & mask), $sformatf(
        "%s read %08h, expected %08h under mask %08h", name, data, expected, mask));
  check(bus_last_wait == 0, $sformatf("%s read took %0d wait states", name, bus_last_wait));
endtask

task automatic write_expect_ok(input logic [PADDR_W-1:0] addr, input logic [31:0] data,
                               input logic [3:0] strobe, input string name);
  logic [31:0] unused;
  logic slverr;
  bus_transfer(1'b1, addr, data, strobe, unused, slverr);
  check(!slverr, $sformatf("%s write %08h answered PSLVERR", name, data));
  check(bus_last_wait == 0, $sformatf("%s write took %0d wait states", name, bus_last_wait));
endtask

task automatic access_expect_error(input bit write, input logic [PADDR_W-1:0] addr,
                                   input string name);
  logic [31:0] data;
  logic slverr;
  bus_transfer(write, addr, 32'hffff_ffff, 4'hf, data, slverr);
  check(slverr === 1'b1, $sformatf("%s %s did not answer PSLVERR", name, write ? "write" : "read"));
  if (!write) check(data === 32'h0, $sformatf("%s erroneous read returned %08h", name, data));
endtask

// reset value of every register, zero wait states
task automatic check_reset_values(input bit skip_trip_bit);
  build_reg_map();
  foreach (reg_map[i]) begin
    reg_desc_t desc;
    desc = reg_map[i];
    case (desc.kind)
      REG_LIVE: begin
        logic [31:0] data;
        logic slverr;
        bus_read_raw(desc.addr, data, slverr);
        check(!slverr, $sformatf("%s read answered PSLVERR", desc.name));
        check(!$isunknown(data), $sformatf("%s read unknown %08h", desc.name, data));
      end
      REG_W1C: begin
        // protection leaves core reset with a reset cause latched, which may raise TRIP
        read_expect(desc.addr, desc.reset, skip_trip_bit && desc.name.substr(0, 1
                    ) == "AX" ? ~32'h1 : '1, desc.name);
      end
      REG_CMD: begin
        // the coefficients become valid on their own after a core reset
        read_expect(desc.addr, desc.reset, desc.name.substr(0, 1) == "AX" ? ~(32'h1 <<
                    AX_CMD_COEF_VALID) : '1, desc.name);
      end
      default: read_expect(desc.addr, desc.reset, '1, desc.name);
    endcase
  end
endtask

task automatic test_reg_reset();
  check_reset_values(1'b1);
  note($sformatf("%0d registers read", reg_map.size()));
endtask

// write and read back every read-write register, then put back zero
task automatic test_reg_rw();
  build_reg_map();
  foreach (reg_map[i]) begin
    reg_desc_t desc;
    logic [31:0] value;
    desc = reg_map[i];
    if (desc.kind != REG_RW) continue;
    for (int pass = 0; pass < 4; pass++) begin
      case (pass)
        0: value = 32'hffff_ffff;
        1: value = 32'h5555_aaaa;
        2: value = 32'haaaa_5555;
        default: value = $urandom;
      endcase
      // the axis enable is left to the loop tests
      if (is_axis_ctrl(desc.addr)) value[AX_CTRL_ENABLE] = 1'b0;
      if (desc.addr == REG_GLB_CTRL) value[GLB_CTRL_PARK] = 1'b0;
      bus_prot = 3'($urandom);
      write_expect_ok(desc.addr, value, 4'hf, desc.name);
      read_expect(desc.addr, value & desc.mask, compare_mask(desc), desc.name);
    end
    write_expect_ok(desc.addr, desc.reset, 4'hf, desc.name);
  end
  bus_prot = 3'b000;

  // write-one-to-clear bits with no event stay clear
  foreach (reg_map[i]) begin
    if (reg_map[i].kind != REG_W1C) continue;
    write_expect_ok(reg_map[i].addr, 32'hffff_ffff, 4'hf, reg_map[i].name);
    read_expect(reg_map[i].addr, 0, reg_map[i].name.substr(0, 1) == "AX" ? ~32'h1 : '1,
                reg_map[i].name);
  end

  // command registers read zero
  read_expect(REG_GLB_CMD, 0, '1, "GLB_CMD");
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    write_expect_ok(axis_addr(axis, AX_CMD), 32'h0, 4'hf, "AX_CMD");
    read_expect(axis_addr(axis, AX_CMD), 0, ~(32'h1 << AX_CMD_COEF_VALID), "AX_CMD");
  end
endtask

// partial writes keep the bytes whose strobe is low
task automatic test_reg_strobe();
  build_reg_map();
  foreach (reg_map[i]) begin
    reg_desc_t desc;
    logic [31:0] model;
    logic [31:0] value;
    logic [3:0] strobe;
    desc = reg_map[i];
    if (desc.kind != REG_RW || desc.mask == 0) continue;
    if (is_axis_ctrl(desc.addr)) continue;
    if (desc.addr == REG_GLB_CTRL) continue;
    model = 32'h0;
    write_expect_ok(desc.addr, 32'h0, 4'hf, desc.name);
    for (int pass = 0; pass < 6; pass++) begin
      value = $urandom;
      strobe = pass == 0 ? 4'h0 : 4'($urandom);
      bus_prot = 3'($urandom);
      write_expect_ok(desc.addr, value, strobe, desc.name);
      model = merge(model, value, strobe, desc.mask);
      read_expect(desc.addr, model, compare_mask(desc), desc.name);
    end
    write_expect_ok(desc.addr, desc.reset, 4'hf, desc.name);
  end
  bus_prot = 3'b000;
endtask

// every PSLVERR case of the specification
task automatic test_reg_errors();
  logic [PADDR_W-1:0] unmapped[$];
  logic [31:0] data;
  logic slverr;

  // unmapped offsets
  unmapped = '{
      14'h001C,
      14'h0028,
      14'h002C,
      14'h0030,
      14'h003C,
      14'h0060,
      14'h0064,
      14'h0100,
      14'h0800,
      14'h0FFC,
      14'h3000,
      14'h3004,
      14'h3FFC
  };
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    unmapped.push_back(axis_addr(axis, 10'h014));
    unmapped.push_back(axis_addr(axis, 10'h018));
    unmapped.push_back(axis_addr(axis, 10'h07C));
    unmapped.push_back(axis_addr(axis, 10'h0C0));
    unmapped.push_back(axis_addr(axis, 10'h0FC));
  end
  foreach (unmapped[i]) begin
    access_expect_error(1'b0, unmapped[i], $sformatf("unmapped 0x%04h", unmapped[i]));
    access_expect_error(1'b1, unmapped[i], $sformatf("unmapped 0x%04h", unmapped[i]));
  end

  // misaligned addresses, and the word behind them is unchanged
  write_expect_ok(axis_addr(1, AX_REF), 32'h1234_5678, 4'hf, "AX1_REF");
  write_expect_ok(cfg_addr(2, CFG_PWM_FIRST), 32'h0000_0100, 4'hf, "AX2_CFG");
  for (int offset = 1; offset < 4; offset++) begin
    access_expect_error(1'b0, REG_ID + PADDR_W'(offset), "misaligned ID");
    access_expect_error(1'b1, REG_SDM_DIV + PADDR_W'(offset), "misaligned SDM_DIV");
    access_expect_error(1'b1, axis_addr(1, AX_REF) + PADDR_W'(offset), "misaligned AX_REF");
    access_expect_error(1'b1, cfg_addr(2, CFG_PWM_FIRST) + PADDR_W'(offset), "misaligned CFG");
    access_expect_error(1'b0, status_addr(3, 0) + PADDR_W'(offset), "misaligned STATUS");
  end
  read_expect(REG_SDM_DIV, 20, '1, "SDM_DIV");
  read_expect(axis_addr(1, AX_REF), 32'h1234_5678, '1, "AX1_REF");
  read_expect(cfg_addr(2, CFG_PWM_FIRST), 32'h0000_0100 & cfg_mask(CFG_PWM_FIRST), '1, "AX2_CFG");

  // writes to read-only registers
  access_expect_error(1'b1, REG_ID, "ID");
  read_expect(REG_ID, SID_ID_VALUE, '1, "ID");
  access_expect_error(1'b1, REG_GLB_STATUS, "GLB_STATUS");
  access_expect_error(1'b1, REG_CAP_STATUS, "CAP_STATUS");
  for (int i = 0; i < PM_COUNT_WORDS; i++) begin
    access_expect_error(1'b1, REG_PM_COUNT_BASE + PADDR_W'(4 * i), "PM_COUNT");
  end
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    for (int word = 0; word < PRM_WORDS; word += 7) begin
      access_expect_error(1'b1, active_addr(axis, word), "PRM_ACTIVE");
      read_expect(active_addr(axis, word), 0, '1, "PRM_ACTIVE");
    end
    for (int word = 0; word < STATUS_WORDS; word += 5) begin
      access_expect_error(1'b1, status_addr(axis, word), "STATUS");
    end
    for (int word = 0; word < COEF_WORDS; word += 5) begin
      access_expect_error(1'b1, axis_addr(axis, AX_COEF_BASE + 10'(4 * word)), "COEF");
    end
  end

  // shadow write while the commit is pending, back to back with the commit
  write_expect_ok(shadow_addr(0, PRM_PERIOD), 32'd1000, 4'hf, "PRM_SHADOW");
  bus_write_raw(axis_addr(0, AX_CMD), 32'h1 << AX_CMD_COMMIT, slverr);
  check(!slverr, "commit write answered PSLVERR");
  bus_write_raw(shadow_addr(0, PRM_PERIOD), 32'd2000, slverr);
  if (slverr) begin
    note("shadow write while pending refused");
    wait_commit(0);
    read_expect(shadow_addr(0, PRM_PERIOD), 1000 & prm_mask(PRM_PERIOD), '1, "PRM_SHADOW");
  end else begin
    // only legal if the copy was already made
    note("commit applied before the shadow write");
    wait_commit(0);
  end
  read_expect(active_addr(0, PRM_PERIOD), 1000 & prm_mask(PRM_PERIOD), '1, "PRM_ACTIVE");

  // core accesses while the core is in reset
  rst_n <= 1'b0;
  wait_cycles(4);
  core_accesses_in_reset();
  rst_n <= 1'b1;
  wait_cycles(2);
  bus_read_raw(status_addr(0, 0), data, slverr);
  check(!slverr, "STATUS read after core reset answered PSLVERR");
endtask

task automatic core_accesses_in_reset();
  access_expect_error(1'b0, REG_GLB_CMD, "GLB_CMD in core reset");
  access_expect_error(1'b1, REG_GLB_CMD, "GLB_CMD in core reset");
  access_expect_error(1'b0, REG_GLB_STATUS, "GLB_STATUS in core reset");
  access_expect_error(1'b0, REG_CAP_STATUS, "CAP_STATUS in core reset");
  for (int i = 0; i < PM_COUNT_WORDS; i++) begin
    access_expect_error(1'b0, REG_PM_COUNT_BASE + PADDR_W'(4 * i), "PM_COUNT in core reset");
  end
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    access_expect_error(1'b0, axis_addr(axis, AX_CMD), "AX_CMD in core reset");
    access_expect_error(1'b1, axis_addr(axis, AX_CMD), "AX_CMD in core reset");
    for (int word = 0; word < STATUS_WORDS; word += 9) begin
      access_expect_error(1'b0, status_addr(axis, word), "STATUS in core reset");
    end
    access_expect_error(1'b0, axis_addr(axis, AX_COEF_BASE), "COEF in core reset");
  end
  access_expect_error(1'b0, REG_CAP_CTRL, "CAP_CTRL in core reset");

  // the rest of the map works normally
  read_expect(REG_ID, SID_ID_VALUE, '1, "ID in core reset");
  write_expect_ok(cfg_addr(3, 40), 32'h0000_00a5, 4'hf, "CFG in core reset");
  read_expect(cfg_addr(3, 40), 32'h0000_00a5 & cfg_mask(40), '1, "CFG in core reset");
  write_expect_ok(shadow_addr(3, PRM_TIMER), 32'd777, 4'hf, "PRM_SHADOW in core reset");
  read_expect(shadow_addr(3, PRM_TIMER), 32'd777 & prm_mask(PRM_TIMER), '1,
              "PRM_SHADOW in core reset");
  write_expect_ok(cfg_addr(3, 40), 32'h0, 4'hf, "CFG in core reset");
endtask

task automatic wait_commit(input int axis, input int limit = 20000);
  logic [31:0] data;
  int waited;
  waited = 0;
  forever begin
    bus_read(axis_addr(axis, AX_CMD), data);
    if (!data[AX_CMD_COMMIT]) break;
    waited += 2;
    if (waited > limit) begin
      check(1'b0, $sformatf("axis %0d commit still pending after %0d cycles", axis, limit));
      break;
    end
  end
endtask

// commit applies atomically, exactly the committed set
task automatic test_reg_commit();
  logic [31:0] pattern[PRM_WORDS];
  logic [31:0] data;
  logic slverr;
  int refused;

  for (int axis = 0; axis < NUM_AXES; axis++) begin
    for (int word = 0; word < PRM_WORDS; word++) begin
      pattern[word] = $urandom;
      // keep the mode and period plausible for whatever unit reads them
      if (word == PRM_MODE) pattern[word] = 32'h0;
      if (word == PRM_PERIOD) pattern[word] = 32'd1000;
      write_expect_ok(shadow_addr(axis, word), pattern[word], 4'hf, "PRM_SHADOW");
    end
    write_expect_ok(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_COMMIT, 4'hf, "AX_CMD");
    wait_commit(axis);
    for (int word = 0; word < PRM_WORDS; word++) begin
      read_expect(active_addr(axis, word), pattern[word] & prm_mask(word), '1, $sformatf(
                  "AX%0d_PRM_ACTIVE[%0d]", axis, word));
    end
    read_expect(axis_addr(axis, AX_IRQ_STATUS), 32'h1 << AX_IRQ_APPLIED, 32'h1 << AX_IRQ_APPLIED,
                "APPLIED");
  end

  // shadow write at every distance after a commit
  refused = 0;
  for (int gap = 0; gap < 6; gap++) begin
    logic [31:0] committed;
    logic [31:0] later;
    committed = 32'd1000 + 32'(gap);
    later = 32'd3000 + 32'(gap);
    write_expect_ok(shadow_addr(1, PRM_TIMER), committed, 4'hf, "PRM_SHADOW");
    bus_write_raw(axis_addr(1, AX_CMD), 32'h1 << AX_CMD_COMMIT, slverr);
    check(!slverr, "commit write answered PSLVERR");
    if (gap > 0) wait_cycles(gap);
    bus_write_raw(shadow_addr(1, PRM_TIMER), later, slverr);
    if (slverr) refused++;
    wait_commit(1);
    read_expect(active_addr(1, PRM_TIMER), committed & prm_mask(PRM_TIMER), '1,
                "active set after commit race");
    read_expect(shadow_addr(1, PRM_TIMER), (slverr ? committed : later) & prm_mask(PRM_TIMER), '1,
                "shadow set after commit race");
  end
  note($sformatf("%0d of 6 racing shadow writes refused", refused));

  // commit of one axis leaves the others alone
  write_expect_ok(shadow_addr(2, PRM_VLIMIT), 32'h0000_1111, 4'hf, "PRM_SHADOW");
  write_expect_ok(axis_addr(2, AX_CMD), 32'h1 << AX_CMD_COMMIT, 4'hf, "AX_CMD");
  wait_commit(2);
  bus_read(active_addr(3, PRM_VLIMIT), data);
  write_expect_ok(shadow_addr(3, PRM_VLIMIT), ~data, 4'hf, "PRM_SHADOW");
  write_expect_ok(axis_addr(2, AX_CMD), 32'h1 << AX_CMD_COMMIT, 4'hf, "AX_CMD");
  wait_commit(2);
  read_expect(active_addr(3, PRM_VLIMIT), data, '1, "other axis active set");
endtask

// applied interrupt, enable, line and write-one-to-clear
task automatic test_reg_irq();
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    write_expect_ok(axis_addr(axis, AX_IRQ_STATUS), 32'h3f, 4'hf, "AX_IRQ_STATUS");
    write_expect_ok(axis_addr(axis, AX_IRQ_ENABLE), 32'h1 << AX_IRQ_APPLIED, 4'hf, "AX_IRQ_ENABLE");
    wait_cycles(2);
    check(irq[axis] === 1'b0, $sformatf("irq %0d high with status clear", axis));
    write_expect_ok(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_COMMIT, 4'hf, "AX_CMD");
    wait_commit(axis);
    read_expect(axis_addr(axis, AX_IRQ_STATUS), 32'h1 << AX_IRQ_APPLIED, 32'h1 << AX_IRQ_APPLIED,
                "APPLIED");
    check(irq[axis] === 1'b1, $sformatf("irq %0d low with APPLIED set and enabled", axis));
    for (int other = 0; other < NUM_IRQ; other++) begin
      if (other != axis) begin
        check(irq[other] === 1'b0, $sformatf("irq %0d high after commit of axis %0d", other, axis));
      end
    end

    // the enable masks the line, the status stays
    write_expect_ok(axis_addr(axis, AX_IRQ_ENABLE), 32'h0, 4'hf, "AX_IRQ_ENABLE");
    wait_cycles(2);
    check(irq[axis] === 1'b0, $sformatf("irq %0d high with enable clear", axis));
    write_expect_ok(axis_addr(axis, AX_IRQ_ENABLE), 32'h1 << AX_IRQ_APPLIED, 4'hf, "AX_IRQ_ENABLE");
    wait_cycles(2);
    check(irq[axis] === 1'b1, $sformatf("irq %0d low after enable set again", axis));

    // a clear with the strobe of another byte does nothing
    write_expect_ok(axis_addr(axis, AX_IRQ_STATUS), 32'hffff_ffff, 4'he, "AX_IRQ_STATUS");
    read_expect(axis_addr(axis, AX_IRQ_STATUS), 32'h1 << AX_IRQ_APPLIED, 32'h1 << AX_IRQ_APPLIED,
                "APPLIED after unstrobed clear");
    write_expect_ok(axis_addr(axis, AX_IRQ_STATUS), 32'h1 << AX_IRQ_APPLIED, 4'hf, "AX_IRQ_STATUS");

    // the line is registered: low within two cycles of the clearing edge
    wait_cycles(2);
    check(irq[axis] === 1'b0, $sformatf("irq %0d high after clear", axis));
    read_expect(axis_addr(axis, AX_IRQ_STATUS), 0, 32'h1 << AX_IRQ_APPLIED, "APPLIED cleared");
    write_expect_ok(axis_addr(axis, AX_IRQ_ENABLE), 32'h0, 4'hf, "AX_IRQ_ENABLE");
  end
endtask

// a burst of back-to-back transfers checked against a register model
task automatic test_reg_back_to_back();
  logic [PADDR_W-1:0] addrs[$];
  logic [31:0] model[$];
  logic [31:0] masks[$];
  logic [31:0] data;
  logic slverr;
  int errors_seen;
  longint start;

  for (int axis = 0; axis < NUM_AXES; axis++) begin
    addrs.push_back(axis_addr(axis, AX_REF));
    masks.push_back('1);
    for (int word = 0; word < 4; word++) begin
      addrs.push_back(cfg_addr(axis, CFG_SCHED_FIRST + word));
      masks.push_back(cfg_mask(CFG_SCHED_FIRST + word));
      addrs.push_back(shadow_addr(axis, PRM_KP_D + word));
      masks.push_back(prm_mask(PRM_KP_D + word));
    end
  end
  foreach (addrs[i]) model.push_back(32'h0);

  // writes, reads and errors with no idle cycle between them
  errors_seen = 0;
  start = cycle;
  for (int step = 0; step < 600; step++) begin
    int pick;
    int action;
    logic [31:0] value;
    logic [PADDR_W-1:0] unmapped_addr;
    unmapped_addr = axis_addr($urandom_range(0, 3), 10'h040);
    pick = $urandom_range(0, addrs.size() - 1);
    action = $urandom_range(0, 9);
    value = $urandom;
    if (action < 4) begin
      bus_transfer(1'b1, addrs[pick], value, 4'hf, data, slverr);
      check(!slverr, "back-to-back write answered PSLVERR");
      model[pick] = value & masks[pick];
    end else if (action < 8) begin
      bus_transfer(1'b0, addrs[pick], 32'h0, 4'h0, data, slverr);
      check(!slverr && data === model[pick], $sformatf(
            "back-to-back read 0x%04h = %08h err %0b, expected %08h",
            addrs[pick],
            data,
            slverr,
            model[pick]
            ));
    end else begin
      bus_transfer(action == 8, unmapped_addr, value, 4'hf, data, slverr);
      check(slverr === 1'b1, "back-to-back unmapped access did not answer PSLVERR");
      errors_seen++;
    end
    check(bus_last_wait == 0, "back-to-back transfer had a wait state");
  end
  note($sformatf(
       "%0d transfers in %0d cycles, %0d errors among them", 600, cycle - start, errors_seen));
  check(cycle - start <= 2 * 600 + 2, "transfers were not back to back");

  foreach (addrs[i]) bus_write(addrs[i], 32'h0);
endtask

// host reset alone: in the access phase, in traffic, and the first cycle after it
task automatic test_reset_host_mid();
  logic [31:0] data;
  logic slverr;

  // registers away from their reset values
  write_expect_ok(REG_SDM_DIV, 24, 4'hf, "SDM_DIV");
  write_expect_ok(axis_addr(1, AX_REF), 32'h1111_2222, 4'hf, "AX_REF");
  write_expect_ok(cfg_addr(2, 5), 32'h0000_0003, 4'hf, "CFG");
  write_expect_ok(shadow_addr(3, PRM_KP_Q), 32'h0001_0000, 4'hf, "PRM_SHADOW");
  write_expect_ok(axis_addr(0, AX_IRQ_ENABLE), 32'h3f, 4'hf, "AX_IRQ_ENABLE");
  write_expect_ok(REG_GLB_IRQ_ENABLE, 32'h3, 4'hf, "GLB_IRQ_ENABLE");
  write_expect_ok(axis_addr(2, AX_CTRL), 32'h0000_00f0, 4'hf, "AX_CTRL");

  // reset asserted in the access phase of a read
  fork
    bus_read_raw(axis_addr(1, AX_REF), data, slverr);
    begin
      @(posedge clk);
      presetn <= 1'b0;
      repeat (6) @(posedge clk);
      check(pready === 1'b0, "PREADY high during host reset");
      presetn <= 1'b1;
    end
  join
  check(!slverr, "read across host reset answered PSLVERR");
  check(data === 32'h0, $sformatf("read across host reset returned %08h, not the reset value", data
        ));

  // every register is back at its reset value
  check_reset_values(1'b1);

  // a write across the reset takes effect after it
  fork
    bus_write_raw(axis_addr(2, AX_REF), 32'h3333_4444, slverr);
    begin
      @(posedge clk);
      presetn <= 1'b0;
      repeat (5) @(posedge clk);
      presetn <= 1'b1;
    end
  join
  check(!slverr, "write across host reset answered PSLVERR");
  read_expect(axis_addr(2, AX_REF), 32'h3333_4444, '1, "write across host reset");

  // access in the first cycle after the reset ends
  presetn <= 1'b0;
  wait_cycles(4);
  presetn <= 1'b1;
  bus_read_raw(REG_ID, data, slverr);
  check(!slverr && data === SID_ID_VALUE, $sformatf(
        "first access after host reset: %08h err %0b", data, slverr));
  write_expect_ok(axis_addr(0, AX_REF), 32'h5555_6666, 4'hf, "AX_REF");
  read_expect(axis_addr(0, AX_REF), 32'h5555_6666, '1, "AX_REF after host reset");

  // first access is a write
  presetn <= 1'b0;
  wait_cycles(3);
  presetn <= 1'b1;
  write_expect_ok(cfg_addr(0, CFG_ENC_FIRST), 32'h0000_0400, 4'hf, "first write after reset");
  read_expect(cfg_addr(0, CFG_ENC_FIRST), 32'h0000_0400 & cfg_mask(CFG_ENC_FIRST), '1,
              "first write after reset");

  // resets at random points of back-to-back traffic; every transfer completes
  fork
    begin
      for (int step = 0; step < 300; step++) begin
        logic [PADDR_W-1:0] addr;
        addr = cfg_addr($urandom_range(0, 3), $urandom_range(CFG_SCHED_FIRST, CFG_SCHED_LAST));
        bus_transfer(step[0], addr, $urandom, 4'hf, data, slverr);
        check(!slverr, "non-core access around host reset answered PSLVERR");
        check(step[0] || !$isunknown(data), "unknown read data around host reset");
      end
    end
    begin
      for (int pulse = 0; pulse < 8; pulse++) begin
        wait_cycles($urandom_range(10, 120));
        presetn <= 1'b0;
        wait_cycles($urandom_range(1, 6));
        presetn <= 1'b1;
      end
    end
  join
  read_expect(REG_ID, SID_ID_VALUE, '1, "ID after traffic");
endtask

// core reset alone: host registers kept but enables and commits, core accesses refused
task automatic test_reset_core_mid();
  logic [31:0] data;
  logic slverr;
  int core_refused;
  int straddled;

  write_expect_ok(axis_addr(0, AX_CTRL), 32'h0000_01f1, 4'hf, "AX_CTRL");
  write_expect_ok(axis_addr(1, AX_CTRL), 32'h0000_0071, 4'hf, "AX_CTRL");
  write_expect_ok(axis_addr(1, AX_REF), 32'h0bad_0123, 4'hf, "AX_REF");
  write_expect_ok(cfg_addr(2, CFG_SCHED_FIRST), 32'h0000_0001, 4'hf, "CFG");
  write_expect_ok(shadow_addr(2, PRM_KI_D), 32'h0002_0000, 4'hf, "PRM_SHADOW");
  write_expect_ok(REG_SDM_DIV, 32, 4'hf, "SDM_DIV");
  write_expect_ok(axis_addr(3, AX_IRQ_ENABLE), 32'h10, 4'hf, "AX_IRQ_ENABLE");

  // reset in the middle of a read of live status
  fork
    bus_read_raw(status_addr(0, ST_SCHED_FIRST), data, slverr);
    begin
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (8) @(posedge clk);
      rst_n <= 1'b1;
    end
  join
  wait_cycles(10);

  // kept and cleared fields
  read_expect(axis_addr(0, AX_CTRL), 32'h0000_01f0, '1, "AX_CTRL after core reset");
  read_expect(axis_addr(1, AX_CTRL), 32'h0000_0070, '1, "AX_CTRL after core reset");
  read_expect(axis_addr(1, AX_REF), 32'h0bad_0123, '1, "AX_REF after core reset");
  read_expect(cfg_addr(2, CFG_SCHED_FIRST), 32'h1 & cfg_mask(CFG_SCHED_FIRST), '1,
              "CFG after core reset");
  read_expect(shadow_addr(2, PRM_KI_D), 32'h0002_0000 & prm_mask(PRM_KI_D), '1,
              "PRM_SHADOW after core reset");
  read_expect(REG_SDM_DIV, 32, '1, "SDM_DIV after core reset");
  read_expect(axis_addr(3, AX_IRQ_ENABLE), 32'h10, '1, "AX_IRQ_ENABLE after core reset");

  // the core reset wins over a commit write
  write_expect_ok(shadow_addr(2, PRM_KI_D), 32'h0003_0000, 4'hf, "PRM_SHADOW");
  rst_n <= 1'b0;
  wait_cycles(2);
  bus_write_raw(axis_addr(2, AX_CMD), 32'h1 << AX_CMD_COMMIT, slverr);
  check(slverr === 1'b1, "commit write in core reset was accepted");
  core_accesses_in_reset();
  rst_n <= 1'b1;
  wait_cycles(1);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    read_expect(axis_addr(axis, AX_CMD), 0, 32'h1 << AX_CMD_COMMIT, "COMMIT after core reset");
  end
  read_expect(axis_addr(2, AX_CTRL), 32'h0, 32'h1, "ENABLE after core reset");

  // access in the first cycle after the core reset ends
  rst_n <= 1'b0;
  wait_cycles(5);
  rst_n <= 1'b1;
  bus_read_raw(status_addr(1, 0), data, slverr);
  check(!slverr, "first core read after core reset answered PSLVERR");
  rst_n <= 1'b0;
  wait_cycles(5);
  rst_n <= 1'b1;
  bus_write_raw(axis_addr(2, AX_CMD), 32'h1 << AX_CMD_COMMIT, slverr);
  check(!slverr, "first commit after core reset answered PSLVERR");
  wait_commit(2);
  read_expect(active_addr(2, PRM_KI_D), 32'h0003_0000 & prm_mask(PRM_KI_D), '1,
              "commit after core reset");

  // core resets at random points of mixed traffic
  core_refused = 0;
  straddled = 0;
  fork
    begin
      for (int step = 0; step < 400; step++) begin
        logic [PADDR_W-1:0] addr;
        bit core;
        logic reset_at_setup;
        logic reset_at_access;
        core = step[0];
        addr = core ? status_addr($urandom_range(0, 3), $urandom_range(0, 55)) :
            cfg_addr($urandom_range(0, 3), $urandom_range(CFG_SCHED_FIRST, CFG_SCHED_LAST));
        reset_at_setup = rst_n;
        bus_transfer(!core && step[1], addr, $urandom, 4'hf, data, slverr);
        reset_at_access = rst_n;
        if (!core) begin
          check(!slverr, "non-core access in core reset answered PSLVERR");
        end else if (reset_at_setup === 1'b0 && reset_at_access === 1'b0) begin
          check(slverr === 1'b1, "core access in core reset completed");
          core_refused++;
        end else if (reset_at_setup === 1'b1 && reset_at_access === 1'b1) begin
          check(!slverr, "core access out of core reset answered PSLVERR");
        end else begin
          straddled++;
        end
      end
    end
    begin
      for (int pulse = 0; pulse < 10; pulse++) begin
        wait_cycles($urandom_range(20, 120));
        rst_n <= 1'b0;
        wait_cycles($urandom_range(2, 12));
        rst_n <= 1'b1;
      end
    end
  join
  note($sformatf(
       "%0d core accesses refused in reset, %0d straddled its edge", core_refused, straddled));
  check(core_refused > 0, "no core access fell inside a core reset");
endtask

// from a random start state both resets bring every output to a known safe value
task automatic test_random_init();
  rst_n   <= 1'b0;
  presetn <= 1'b0;
  wait_cycles(4);
  check(gate === '0, $sformatf("gate_o %h during reset", gate));
  check(!$isunknown(irq) && !$isunknown(pready) && !$isunknown(sd_clk),
        "unknown control output during reset");
  rst_n   <= 1'b1;
  presetn <= 1'b1;
  wait_cycles(1);
  for (int step = 0; step < 200; step++) begin
    check(gate === '0, $sformatf("gate_o %h after reset with every axis disabled", gate));
    check(irq === '0, $sformatf("irq_o %b after reset", irq));
    @(posedge clk);
  end
  check_reset_values(1'b1);
endtask

// write, expect no PSLVERR, read back under the defined fields
task automatic write_read_ok(input logic [PADDR_W-1:0] addr, input logic [31:0] data,
                             input logic [31:0] mask, input string name);
  write_expect_ok(addr, data, 4'hf, name);
  read_expect(addr, data & mask, '1, name);
endtask

task automatic expect_commit(input int axis, input bit pending, input string when);
  logic [31:0] data;
  bus_read(axis_addr(axis, AX_CMD), data);
  check(data[AX_CMD_COMMIT] === pending, $sformatf(
        "axis %0d AX_CMD.COMMIT reads %0b %s", axis, data[AX_CMD_COMMIT], when));
endtask

// CAP_CTRL has no field given, so only the strobed bytes may take written ones
task automatic wait_parked(input bit parked);
  logic [31:0] data;
  int polls;
  polls = 0;
  do begin
    bus_read(REG_GLB_STATUS, data);
    polls++;
  end while (data[0] != parked && polls < 100);
  check(data[0] == parked, $sformatf("GLB_STATUS %08h, PARKED not %0b", data, parked));
endtask

task automatic cap_ctrl_strobe(input logic [31:0] data, input logic [3:0] strobe);
  logic [31:0] old_value;
  logic [31:0] after;
  logic [31:0] bytes;
  for (int i = 0; i < 4; i++) bytes[8*i+:8] = {8{strobe[i]}};
  bus_read(REG_CAP_CTRL, old_value);
  write_expect_ok(REG_CAP_CTRL, data, strobe, "CAP_CTRL");
  bus_read(REG_CAP_CTRL, after);
  check((after & ~bytes) === (old_value & ~bytes), $sformatf(
        "CAP_CTRL unstrobed byte changed: %08h to %08h", old_value, after));
  check((after & bytes & ~data) === 32'h0, $sformatf(
        "CAP_CTRL %08h holds a one not written (%08h, strobe %h)", after, data, strobe));
endtask

// every other writable register accepts writes while a commit is pending
task automatic test_reg_commit_other();
  logic [31:0] committed;
  logic [31:0] data;
  logic slverr;
  int other;
  int cfg_word;

  cfg_word = CFG_SDM_FIRST + 4;
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    other = (axis + 1) % NUM_AXES;
    committed = 32'd2000 + 32'(axis);

    // park holds the commit: no preparation chunk is issued while parked
    write_expect_ok(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK, 4'hf, "GLB_CTRL");
    wait_parked(1'b1);
    write_expect_ok(shadow_addr(axis, PRM_TIMER), committed, 4'hf, "PRM_SHADOW");
    write_expect_ok(axis_addr(axis, AX_CMD), 32'h1 << AX_CMD_COMMIT, 4'hf, "AX_CMD");
    expect_commit(axis, 1'b1, "after the commit write");
    expect_commit(other, 1'b0, "on the other axis");
    access_expect_error(1'b1, shadow_addr(axis, PRM_TIMER), "pending PRM_SHADOW");

    // park stays set, or the commit would be prepared and applied
    write_read_ok(REG_GLB_CTRL, 32'hffff_ffff, 32'h1, "GLB_CTRL");
    write_read_ok(REG_SDM_DIV, 32'hffff_ffc0 | 32'(21 + axis), 32'h3f, "SDM_DIV");
    write_read_ok(REG_GLB_IRQ_ENABLE, 32'h5a5a_5a5a ^ 32'(axis), 32'h3, "GLB_IRQ_ENABLE");
    cap_ctrl_strobe(32'ha5c3_3c5a ^ {8{axis[3:0]}}, 4'hf);
    write_read_ok(axis_addr(axis, AX_CTRL), 32'hffff_fffe ^ 32'(axis << 4), 32'h7f1, "AX_CTRL");
    write_read_ok(axis_addr(other, AX_CTRL), 32'haaaa_aaaa ^ 32'(axis << 8), 32'h7f1,
                  "other AX_CTRL");
    write_read_ok(axis_addr(axis, AX_REF), 32'h1234_8765 ^ 32'(axis), '1, "AX_REF");
    write_read_ok(axis_addr(axis, AX_IRQ_ENABLE), 32'hffff_ffea ^ 32'(axis), 32'h3f,
                  "AX_IRQ_ENABLE");
    write_read_ok(cfg_addr(axis, cfg_word), 32'h7f00_00ff ^ 32'(axis), cfg_mask(cfg_word), "CFG");
    write_read_ok(shadow_addr(other, PRM_VLIMIT), 32'h0000_4321 ^ 32'(axis), prm_mask(PRM_VLIMIT),
                  "other PRM_SHADOW");

    // still pending, shadow still refused
    expect_commit(axis, 1'b1, "after the other writes");
    bus_write_raw(shadow_addr(axis, PRM_TIMER), 32'd3000, slverr);
    check(slverr === 1'b1, $sformatf("axis %0d shadow write while pending not refused", axis));
    expect_commit(axis, 1'b1, "after the refused shadow write");

    // out of park, the commit applies exactly the committed word
    write_expect_ok(REG_GLB_CTRL, 32'h0, 4'hf, "GLB_CTRL");
    wait_parked(1'b0);
    wait_commit(axis);
    read_expect(active_addr(axis, PRM_TIMER), committed & prm_mask(PRM_TIMER), '1, "PRM_ACTIVE");
    read_expect(shadow_addr(axis, PRM_TIMER), committed & prm_mask(PRM_TIMER), '1, "PRM_SHADOW");

    // back to reset values
    write_expect_ok(REG_SDM_DIV, 32'd20, 4'hf, "SDM_DIV");
    write_expect_ok(REG_GLB_IRQ_ENABLE, 32'h0, 4'hf, "GLB_IRQ_ENABLE");
    write_expect_ok(REG_CAP_CTRL, 32'h0, 4'hf, "CAP_CTRL");
    write_expect_ok(axis_addr(axis, AX_CTRL), 32'h0, 4'hf, "AX_CTRL");
    write_expect_ok(axis_addr(other, AX_CTRL), 32'h0, 4'hf, "AX_CTRL");
    write_expect_ok(axis_addr(axis, AX_REF), 32'h0, 4'hf, "AX_REF");
    write_expect_ok(axis_addr(axis, AX_IRQ_ENABLE), 32'h0, 4'hf, "AX_IRQ_ENABLE");
    write_expect_ok(cfg_addr(axis, cfg_word), 32'h0, 4'hf, "CFG");
    write_expect_ok(shadow_addr(other, PRM_VLIMIT), 32'h0, 4'hf, "PRM_SHADOW");
  end

  // GLB_CTRL with PSTRB[0] low keeps PARK
  write_expect_ok(REG_GLB_CTRL, 32'h1, 4'hf, "GLB_CTRL");
  read_expect(REG_GLB_CTRL, 32'h1, '1, "GLB_CTRL");
  write_expect_ok(REG_GLB_CTRL, 32'h0, 4'b1110, "GLB_CTRL");
  read_expect(REG_GLB_CTRL, 32'h1, '1, "GLB_CTRL after a write without PSTRB[0]");
  write_expect_ok(REG_GLB_CTRL, 32'hffff_fffe, 4'hf, "GLB_CTRL");
  read_expect(REG_GLB_CTRL, 32'h0, '1, "GLB_CTRL");
  write_expect_ok(REG_GLB_CTRL, 32'h1, 4'b1110, "GLB_CTRL");
  read_expect(REG_GLB_CTRL, 32'h0, '1, "GLB_CTRL after a write without PSTRB[0]");

  // CAP_CTRL with some strobes
  write_expect_ok(REG_CAP_CTRL, 32'hffff_ffff, 4'hf, "CAP_CTRL");
  for (int strobe = 1; strobe < 15; strobe++) begin
    cap_ctrl_strobe(32'h0, 4'(strobe));
    cap_ctrl_strobe(32'hffff_ffff, 4'(strobe));
    cap_ctrl_strobe(32'h3c5a_a5c3, 4'(strobe));
  end
  write_expect_ok(REG_CAP_CTRL, 32'h0, 4'hf, "CAP_CTRL");
endtask
