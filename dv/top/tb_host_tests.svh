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

// LEND, RES_SOURCE, LENDER and PAIR of AX_CTRL
localparam logic [31:0] AX_CTRL_LENDING = 32'h0000_f800;

// writable bits of AX_CTRL and of the interrupt registers of an axis
localparam logic [31:0] AX_CTRL_MASK = 32'h0001_fff1;
localparam logic [31:0] AX_IRQ_MASK = 32'((1 << AX_IRQ_W) - 1);

function automatic logic [PADDR_W-1:0] host_sl_addr(input int axis, input int word);
  return axis_addr(axis, AX_SL_BASE + 10'(4 * word));
endfunction

function automatic logic [PADDR_W-1:0] host_obs_addr(input int slot, input int word);
  return REG_OBS_BASE + PADDR_W'(slot * RES_STRIDE) + PADDR_W'(4 * word);
endfunction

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
  add_reg(REG_GLB_IRQ_STATUS, "GLB_IRQ_STATUS", REG_W1C, 0, 32'hf, 1'b0);
  add_reg(REG_GLB_IRQ_ENABLE, "GLB_IRQ_ENABLE", REG_RW, 0, 32'hf, 1'b0);
  add_reg(REG_CAP_CTRL, "CAP_CTRL", REG_RW, 0, 32'h0000_ff02, 1'b1);
  add_reg(REG_CAP_STATUS, "CAP_STATUS", REG_LIVE, 0, 0, 1'b1);
  for (int i = 0; i < PM_COUNT_WORDS; i++) begin
    add_reg(REG_PM_COUNT_BASE + PADDR_W'(4 * i), $sformatf("PM_COUNT[%0d]", i), REG_LIVE, 0, 0,
            1'b1);
  end

  // resolver set and state
  add_reg(REG_RES_PERIOD, "RES_PERIOD", REG_RW, 40000, 32'h0001_ffff, 1'b0, 1'b1);
  add_reg(REG_RES_AMPL, "RES_AMPL", REG_RW, 0, 32'h0000_ffff, 1'b0, 1'b1);
  add_reg(REG_RES_CMD, "RES_CMD", REG_CMD, 0, 32'h1, 1'b1);
  add_reg(REG_RES_PERIOD_ACTIVE, "RES_PERIOD_ACTIVE", REG_RO, 40000, '1, 1'b0);
  add_reg(REG_RES_STATE, "RES_STATE", REG_LIVE, 0, 0, 1'b1);
  for (int r = 0; r < NUM_RES; r++) begin
    add_reg(REG_RES_SET_BASE + PADDR_W'(4 * r), $sformatf("RES_SET[%0d]", r), REG_RW, 32'h0000_00fa,
            32'hffff_01ff, 1'b0, 1'b1);
    add_reg(REG_RES_SET_ACTIVE_BASE + PADDR_W'(4 * r), $sformatf("RES_SET_ACTIVE[%0d]", r), REG_RO,
            32'h0000_00fa, '1, 1'b0);
  end

  // resolver blocks; word 7 is reserved but mapped
  for (int r = 0; r < NUM_RES; r++) begin
    add_reg(res_addr(r, 0), $sformatf("RES%0d_KP", r), REG_RW, 0, 32'h001f_ffff, 1'b0, 1'b1);
    add_reg(res_addr(r, 1), $sformatf("RES%0d_KI", r), REG_RW, 0, 32'h001f_ffff, 1'b0, 1'b1);
    add_reg(res_addr(r, 2), $sformatf("RES%0d_MAG", r), REG_RW, 0, 32'hffff_ffff, 1'b0, 1'b1);
    add_reg(res_addr(r, 3), $sformatf("RES%0d_DC", r), REG_RW, 0, 32'h0001_ffff, 1'b0, 1'b1);
    add_reg(res_addr(r, 4), $sformatf("RES%0d_TRACK", r), REG_RW, 0, 32'h00ff_ffff, 1'b0, 1'b1);
    add_reg(res_addr(r, 5), $sformatf("RES%0d_ACQ", r), REG_RW, 0, 32'h0000_ffff, 1'b0, 1'b1);
    add_reg(res_addr(r, 6), $sformatf("RES%0d_SPEED_MAX", r), REG_RW, 0, 32'hffff_ffff, 1'b0, 1'b1);
    add_reg(res_addr(r, 7), $sformatf("RES%0d_WORD7", r), REG_RW, 0, 32'h0, 1'b0, 1'b1);
    for (int word = 8; word < 15; word++) begin
      add_reg(res_addr(r, word), $sformatf("RES%0d_STATUS[%0d]", r, word), REG_LIVE, 0, 0, 1'b1);
    end
    add_reg(res_addr(r, 15), $sformatf("RES%0d_FAULT", r), REG_W1C, 0, 32'hff, 1'b0, 1'b1);
  end

  // observer slot blocks; words 7 and 15 are reserved but mapped
  for (int slot = 0; slot < NUM_OBS; slot++) begin
    for (int word = 0; word < RES_CFG_WORDS; word++) begin
      add_reg(host_obs_addr(slot, word), $sformatf("OBS%0d_CFG[%0d]", slot, word), REG_RW, 0,
              res_cfg_mask(word), 1'b0, 1'b1);
    end
    for (int word = RES_CFG_WORDS; word < 15; word++) begin
      add_reg(host_obs_addr(slot, word), $sformatf("OBS%0d_STATUS[%0d]", slot, word), REG_LIVE, 0,
              0, 1'b1);
    end
    add_reg(host_obs_addr(slot, 15), $sformatf("OBS%0d_WORD15", slot), REG_RW, 0, 32'h0, 1'b0,
            1'b1);
  end

  for (int axis = 0; axis < NUM_AXES; axis++) begin
    add_reg(axis_addr(axis, AX_CTRL), $sformatf("AX%0d_CTRL", axis), REG_RW, 0, AX_CTRL_MASK, 1'b0);
    add_reg(axis_addr(axis, AX_CMD), $sformatf("AX%0d_CMD", axis), REG_CMD, 0, 32'h1, 1'b1);
    add_reg(axis_addr(axis, AX_REF), $sformatf("AX%0d_REF", axis), REG_RW, 0, '1, 1'b0);
    add_reg(axis_addr(axis, AX_IRQ_STATUS), $sformatf("AX%0d_IRQ_STATUS", axis), REG_W1C, 0,
            AX_IRQ_MASK, 1'b0);
    add_reg(axis_addr(axis, AX_IRQ_ENABLE), $sformatf("AX%0d_IRQ_ENABLE", axis), REG_RW, 0,
            AX_IRQ_MASK, 1'b0);
    for (int word = 0; word < SL_CFG_WORDS; word++) begin
      add_reg(host_sl_addr(axis, word), $sformatf("AX%0d_SL_CFG[%0d]", axis, word), REG_RW, 0,
              sl_cfg_mask(word), 1'b0, 1'b1);
    end
    for (int word = 0; word < SL_STATUS_WORDS; word++) begin
      add_reg(host_sl_addr(axis, SL_CFG_WORDS + word), $sformatf("AX%0d_SL_STATUS[%0d]", axis, word
              ), REG_LIVE, 0, 0, 1'b1);
    end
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
      // the axis enable is left to the loop tests, and the lending fields to the resolver tests
      if (is_axis_ctrl(desc.addr)) begin
        value[AX_CTRL_ENABLE] = 1'b0;
        value &= ~AX_CTRL_LENDING;
      end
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
  write_expect_ok(REG_RES_CMD, 32'h0, 4'hf, "RES_CMD");
  read_expect(REG_RES_CMD, 0, '1, "RES_CMD");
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
      14'h0074,
      14'h007C,
      14'h0094,
      14'h009C,
      14'h00E0,
      14'h0100,
      14'h07FC,
      14'h0B00,
      14'h0B3C,
      14'h0C00,
      14'h0FFC,
      14'h3000,
      14'h3004,
      14'h3FFC
  };
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    unmapped.push_back(axis_addr(axis, 10'h014));
    unmapped.push_back(axis_addr(axis, 10'h018));
    unmapped.push_back(axis_addr(axis, 10'h03C));
    unmapped.push_back(axis_addr(axis, AX_COEF_BASE + 10'(4 * COEF_WORDS)));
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
  access_expect_error(1'b1, REG_RES_PERIOD_ACTIVE, "RES_PERIOD_ACTIVE");
  read_expect(REG_RES_PERIOD_ACTIVE, 40000, '1, "RES_PERIOD_ACTIVE");
  access_expect_error(1'b1, REG_RES_STATE, "RES_STATE");
  for (int r = 0; r < NUM_RES; r += 3) begin
    access_expect_error(1'b1, REG_RES_SET_ACTIVE_BASE + PADDR_W'(4 * r), "RES_SET_ACTIVE");
    read_expect(REG_RES_SET_ACTIVE_BASE + PADDR_W'(4 * r), 32'h0000_00fa, '1, "RES_SET_ACTIVE");
    for (int word = 8; word < 15; word++) begin
      access_expect_error(1'b1, res_addr(r, word), "resolver status");
    end
  end
  for (int slot = 0; slot < NUM_OBS; slot++) begin
    for (int word = 8; word < 15; word++) begin
      access_expect_error(1'b1, host_obs_addr(slot, word), "observer slot status");
    end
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
    access_expect_error(1'b1, axis_addr(axis, AX_COEF_BASE + 10'(4 * COEF_OBS_WTS)), "COEF");
    for (int word = SL_CFG_WORDS; word < SL_CFG_WORDS + SL_STATUS_WORDS; word++) begin
      access_expect_error(1'b1, host_sl_addr(axis, word), "sensorless status");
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
  access_expect_error(1'b0, REG_RES_CMD, "RES_CMD in core reset");
  access_expect_error(1'b1, REG_RES_CMD, "RES_CMD in core reset");
  access_expect_error(1'b0, REG_RES_STATE, "RES_STATE in core reset");
  for (int r = 0; r < NUM_RES; r += 5) begin
    for (int word = 8; word < 15; word++) begin
      access_expect_error(1'b0, res_addr(r, word), "resolver status in core reset");
    end
  end
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    access_expect_error(1'b0, axis_addr(axis, AX_CMD), "AX_CMD in core reset");
    access_expect_error(1'b1, axis_addr(axis, AX_CMD), "AX_CMD in core reset");
    for (int word = 0; word < STATUS_WORDS; word += 9) begin
      access_expect_error(1'b0, status_addr(axis, word), "STATUS in core reset");
    end
    access_expect_error(1'b0, axis_addr(axis, AX_COEF_BASE), "COEF in core reset");
    access_expect_error(1'b0, axis_addr(axis, AX_COEF_BASE + 10'(4 * COEF_OBS_SALIENCY)),
                        "COEF in core reset");
    for (int word = SL_CFG_WORDS; word < SL_CFG_WORDS + SL_STATUS_WORDS; word += 3) begin
      access_expect_error(1'b0, host_sl_addr(axis, word), "sensorless status in core reset");
    end
  end
  for (int slot = 0; slot < NUM_OBS; slot++) begin
    access_expect_error(1'b0, host_obs_addr(slot, 8 + 2 * slot),
                        "observer slot status in core reset");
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
  write_expect_ok(res_addr(2, 4), 32'h0012_3456, 4'hf, "RES_TRACK in core reset");
  read_expect(res_addr(2, 4), 32'h0012_3456, '1, "RES_TRACK in core reset");
  write_expect_ok(res_addr(2, 4), 32'h0, 4'hf, "RES_TRACK in core reset");
  read_expect(res_addr(2, 15), 0, '1, "RES_FAULT in core reset");
  read_expect(REG_RES_PERIOD_ACTIVE, 40000, '1, "RES_PERIOD_ACTIVE in core reset");
  write_expect_ok(host_sl_addr(1, SL_CFG_STEP), 32'h0bad_cafe, 4'hf, "SL_STEP in core reset");
  read_expect(host_sl_addr(1, SL_CFG_STEP), 32'h0bad_cafe, '1, "SL_STEP in core reset");
  write_expect_ok(host_sl_addr(1, SL_CFG_STEP), 32'h0, 4'hf, "SL_STEP in core reset");
  write_expect_ok(host_obs_addr(3, RES_CFG_ACQ), 32'h0000_4321, 4'hf, "OBS_ACQ in core reset");
  read_expect(host_obs_addr(3, RES_CFG_ACQ), 32'h0000_4321, '1, "OBS_ACQ in core reset");
  write_expect_ok(host_obs_addr(3, RES_CFG_ACQ), 32'h0, 4'hf, "OBS_ACQ in core reset");
  read_expect(host_obs_addr(3, 15), 0, '1, "observer slot word 15 in core reset");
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
    write_expect_ok(axis_addr(axis, AX_IRQ_STATUS), AX_IRQ_MASK, 4'hf, "AX_IRQ_STATUS");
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
    unmapped_addr = axis_addr($urandom_range(0, 3), 10'h03C);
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

// Transfers against the reset rules of the specification (Host interface, APB transfers and
// Resets), checked cycle by cycle at the pins. Everything is sampled on the rising edge, ahead
// of the edge's own updates, so a sample is the value that the edge registers. The tests drive
// the resets with nonblocking assignments on the falling edge.
typedef enum int {
  HX_HOST,
  HX_CORE,
  HX_WINDOW
} hx_kind_e;

typedef struct {
  longint setup;
  longint answer;
  hx_kind_e kind;
  bit write;
  logic [PADDR_W-1:0] addr;
  logic slverr;
  logic [31:0] data;
  logic [15:0] core_reset;
  logic [15:0] host_reset;
  bit requested;
} hx_transfer_t;

bit hx_on = 1'b0;
bit hx_window_refused = 1'b1;
longint hx_cycle = 0;
int hx_checked;
int hx_failures;
bit hx_presetn_q = 1'b1;

// host read-write registers the monitor follows, with their masks and reset values
logic [31:0] hx_model[int];
logic [31:0] hx_model_mask[int];
logic [31:0] hx_model_reset[int];

// the transfer in progress
bit hx_active = 1'b0;
hx_transfer_t hx_now;
bit hx_decided;
longint hx_end;
bit hx_late;
bit hx_error;
bit hx_error_known;
bit hx_data_known;
logic [31:0] hx_data;
longint hx_request;
longint hx_answer;
bit hx_answer_loose;
hx_transfer_t hx_last;
int hx_finished = 0;
int hx_reset_met = 0;
int hx_abandoned = 0;

function automatic void hx_fail(input string message);
  hx_failures++;
  check(1'b0, $sformatf("transfer with setup cycle %0d (%s 0x%04h): %s", hx_now.setup,
                        hx_now.write ? "write" : "read", hx_now.addr, message));
endfunction

function automatic void hx_follow(input logic [PADDR_W-1:0] addr, input logic [31:0] mask,
                                  input logic [31:0] reset);
  hx_model_mask[int'(addr)] = mask;
  hx_model_reset[int'(addr)] = reset;
endfunction

// start following with the registers' present values, read over the bus
task automatic hx_start();
  foreach (hx_model_mask[addr]) begin
    logic [31:0] data;
    bus_read(PADDR_W'(addr), data);
    hx_model[addr] = data & hx_model_mask[addr];
  end
  hx_checked = 0;
  hx_failures = 0;
  hx_on = 1'b1;
endtask

function automatic hx_kind_e hx_kind_of(input logic [PADDR_W-1:0] addr, input bit write);
  foreach (reg_map[i]) begin
    if (reg_map[i].addr == addr) return reg_map[i].core ? HX_CORE : HX_HOST;
  end
  if (addr >= CAP_WINDOW_BASE && addr < CAP_WINDOW_BASE + 14'h1000) begin
    return write ? HX_CORE : HX_WINDOW;
  end
  return HX_HOST;
endfunction

// The design's signals are taken just after the falling edge, once the resets driven there have
// settled: they change at the rising edge, where this monitor runs, and a read there would see
// either value depending on the simulator's order.
logic hx_pready;
logic hx_pslverr;
logic [31:0] hx_prdata;
logic hx_cap_read;
logic hx_cap_busy;
logic hx_rec_valid;

always @(negedge clk) begin
  #0.001;
  hx_pready = pready;
  hx_pslverr = pslverr;
  hx_prdata = prdata;
  hx_cap_read = u_dut.cap_bus.read;
  hx_cap_busy = u_dut.cap_bus.busy;
  hx_rec_valid = u_dut.rec.valid;
end

always @(posedge clk) begin
  hx_cycle++;
  if (hx_on) begin
    longint now;
    now = hx_cycle;

    // the response is zero outside its answer cycle, and never follows a host reset cycle
    if (hx_pready === 1'b1 && !(psel === 1'b1 && penable === 1'b1)) begin
      check(1'b0, $sformatf("cycle %0d: PREADY high outside an access phase", now));
    end
    if (hx_pready !== 1'b1 && (hx_pslverr !== 1'b0 || hx_prdata !== 32'h0)) begin
      check(1'b0, $sformatf("cycle %0d: PSLVERR %b PRDATA %08h with PREADY low", now, hx_pslverr,
                            hx_prdata));
    end
    if (!hx_presetn_q && hx_pready === 1'b1) begin
      check(1'b0, $sformatf("cycle %0d: PREADY high in the cycle after a host reset cycle", now));
    end

    // a requester that is reset with the host may leave its transfer unanswered
    if (hx_active && !(psel === 1'b1 && penable === 1'b1)) begin
      if (hx_now.host_reset == '0) hx_fail($sformatf("left in cycle %0d without an answer", now));
      hx_abandoned++;
      hx_active = 1'b0;
    end

    if (psel === 1'b1 && penable === 1'b0) begin
      hx_active = 1'b1;
      hx_now.setup = now;
      hx_now.write = pwrite;
      hx_now.addr = paddr;
      hx_now.kind = hx_kind_of(paddr, pwrite);
      hx_now.core_reset = '0;
      hx_now.host_reset = '0;
      hx_now.requested = 1'b0;
      hx_decided = 1'b0;
      hx_end = -1;
      hx_late = 1'b0;
      hx_error_known = 1'b0;
      hx_data_known = 1'b0;
      hx_request = -1;
      hx_answer = -1;
      hx_answer_loose = 1'b0;
    end

    if (hx_active) begin
      int offset;
      offset = int'(now - hx_now.setup);
      if (offset < 16) begin
        hx_now.core_reset[offset] = !rst_n;
        hx_now.host_reset[offset] = !presetn;
      end
      if (hx_cap_read === 1'b1) hx_now.requested = 1'b1;

      if (hx_now.kind != HX_WINDOW) begin
        // a register access is decided in its setup cycle, or in the first access cycle after
        // a host reset that covered it
        if (!hx_decided && presetn === 1'b1) begin
          int key;
          key = int'(hx_now.addr);
          hx_decided = 1'b1;
          hx_end = now + 1;
          hx_error = hx_now.kind == HX_CORE && rst_n !== 1'b1;
          hx_error_known = 1'b1;
          if (!hx_now.write) begin
            hx_data_known = hx_error || hx_model.exists(key);
            hx_data = hx_error ? 32'h0 : (hx_model.exists(key) ? hx_model[key] : 32'h0);
          end else if (!hx_error && hx_model.exists(key)) begin
            hx_model[key] = merge(hx_model[key], pwdata, pstrb, hx_model_mask[key]);
          end
        end
      end else if (hx_end < 0) begin
        // a window read: a core reset from the setup cycle to the buffer's answer ends it
        // with PSLVERR in the next cycle
        if (rst_n !== 1'b1 && (hx_answer < 0 || now <= hx_answer)) begin
          hx_end = now + 1;
          hx_error = 1'b1;
          hx_error_known = 1'b1;
          hx_data_known = 1'b1;
          hx_data = 32'h0;
        end else begin
          // a host reset drops a read in flight
          if (hx_request >= 0 && presetn !== 1'b1 && now > hx_request && now <= hx_answer) begin
            hx_request = -1;
            hx_answer = -1;
          end
          if (hx_request < 0 && presetn === 1'b1 && rst_n === 1'b1
              && hx_cap_busy !== 1'b1) begin
            hx_request = now;
            hx_answer = now + 2;
            hx_answer_loose = hx_rec_valid === 1'b1;
          end
          if (hx_request >= 0 && now == hx_answer && !hx_answer_loose) begin
            hx_end = now + 1;
            hx_error = hx_window_refused;
            hx_error_known = hx_window_refused;
            hx_data_known = hx_window_refused;
            hx_data = 32'h0;
          end
        end
      end

      if (hx_pready === 1'b1) begin
        hx_checked++;
        if (hx_end != now && !(hx_answer_loose && now <= hx_answer + 2)) begin
          hx_fail($sformatf("answered in cycle %0d, expected %0d", now, hx_end));
        end else begin
          if (hx_error_known && hx_pslverr !== hx_error) begin
            hx_fail($sformatf("PSLVERR %b, expected %b", hx_pslverr, hx_error));
          end
          if (hx_data_known && !hx_now.write && hx_prdata !== hx_data) begin
            hx_fail($sformatf("PRDATA %08h, expected %08h", hx_prdata, hx_data));
          end
        end
        hx_now.answer = now;
        hx_now.slverr = hx_pslverr;
        hx_now.data = hx_prdata;
        hx_last = hx_now;
        hx_finished++;
        if (hx_now.core_reset != 0 || hx_now.host_reset != 0) hx_reset_met++;
        hx_active = 1'b0;
      end else if (now == hx_end && !hx_late) begin
        hx_late = 1'b1;
        hx_fail($sformatf("PREADY low in cycle %0d, its answer cycle", now));
      end
    end

    // a host reset returns the host registers to their reset values at the end of the cycle,
    // and a core reset clears the axis enables
    if (presetn !== 1'b1) begin
      foreach (hx_model[addr]) hx_model[addr] = hx_model_reset[addr];
    end
    if (rst_n !== 1'b1) begin
      for (int axis = 0; axis < NUM_AXES; axis++) begin
        int key;
        key = int'(axis_addr(axis, AX_CTRL));
        if (hx_model.exists(key)) hx_model[key][AX_CTRL_ENABLE] = 1'b0;
      end
    end
  end
  hx_presetn_q = presetn;
end

// One transfer with a reset asserted in the cycles first to last, counted from its setup
// cycle (negative: before it). Called right after a rising edge; the setup cycle is the one
// that ends at the next rising edge when first is not negative.
task automatic hx_transfer(input bit host, input int first, input int last, input bit write,
                           input logic [PADDR_W-1:0] addr, input logic [31:0] wdata,
                           output logic [31:0] rdata, output logic slverr, input string label);
  int finished;
  if (first < 0) begin
    @(negedge clk);
    if (host) presetn <= 1'b0;
    else rst_n <= 1'b0;
    repeat (-first) @(posedge clk);
  end
  // the monitor counts a transfer that ends at this edge; wait for it before taking the count
  #0.001;
  finished = hx_finished;
  fork
    bus_transfer(write, addr, wdata, 4'hf, rdata, slverr);
    begin
      for (int offset = 0; offset <= last + 1; offset++) begin
        @(negedge clk);
        if (host) presetn <= !(offset >= first && offset <= last);
        else rst_n <= !(offset >= first && offset <= last);
      end
    end
  join
  @(negedge clk);

  // the reset fell where it was meant to
  check(hx_finished == finished + 1, $sformatf("%s: %0d transfers seen", label,
                                               hx_finished - finished));
  begin
    logic [15:0] expected;
    logic [15:0] seen;
    int span;
    expected = '0;
    span = int'(hx_last.answer - hx_last.setup);
    for (int offset = 0; offset <= span && offset < 16; offset++) begin
      expected[offset] = offset >= first && offset <= last;
    end
    seen = host ? hx_last.host_reset : hx_last.core_reset;
    check(seen == expected && hx_last.addr == addr, $sformatf(
          "%s: reset in the cycles %b of the transfer, meant %b", label, seen, expected));
  end
  note($sformatf("%s: setup cycle %0d, answered %0d cycles later, PSLVERR %b, PRDATA %08h", label,
                 hx_last.setup, hx_last.answer - hx_last.setup, hx_last.slverr, hx_last.data));
  @(posedge clk);
endtask

// random back-to-back traffic on followed and core registers and the window, with pulses of one
// reset at random cycles; the monitor checks every transfer
task automatic hx_traffic(input bit host, input int transfers, input int pulses,
                          input int shortest, output int in_reset);
  int done;
  int met;
  done = 0;
  met = hx_reset_met;
  fork
    begin
      for (int step = 0; step < transfers; step++) begin
        logic [PADDR_W-1:0] addr;
        logic [31:0] data;
        logic slverr;
        bit write;
        int pick;
        pick = $urandom_range(0, 9);
        write = 1'b0;
        if (pick < 5) begin
          addr = cfg_addr($urandom_range(0, 3), $urandom_range(CFG_SCHED_FIRST, CFG_SCHED_FIRST + 1));
          write = $urandom_range(0, 1);
        end else if (pick < 7) begin
          addr = axis_addr($urandom_range(0, 3), AX_REF);
          write = $urandom_range(0, 1);
        end else if (pick < 9) begin
          addr = status_addr($urandom_range(0, 3), $urandom_range(0, STATUS_WORDS - 1));
        end else begin
          addr = CAP_WINDOW_BASE + PADDR_W'(4 * $urandom_range(0, 1023));
        end
        bus_transfer(write, addr, $urandom, 4'hf, data, slverr);
      end
      done = 1;
    end
    begin
      for (int pulse = 0; pulse < pulses && !done; pulse++) begin
        wait_cycles($urandom_range(3, 60));
        @(negedge clk);
        if (host) presetn <= 1'b0;
        else rst_n <= 1'b0;
        repeat ($urandom_range(shortest, 4)) @(negedge clk);
        if (host) presetn <= 1'b1;
        else rst_n <= 1'b1;
      end
    end
  join
  @(negedge clk);
  in_reset = hx_reset_met - met;
  @(posedge clk);
endtask

// the registers the reset tests follow
function automatic void hx_follow_registers();
  hx_model.delete();
  hx_model_mask.delete();
  hx_model_reset.delete();
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    hx_follow(axis_addr(axis, AX_REF), '1, 0);
    hx_follow(axis_addr(axis, AX_CTRL), AX_CTRL_MASK, 0);
    hx_follow(cfg_addr(axis, CFG_SCHED_FIRST), cfg_mask(CFG_SCHED_FIRST), 0);
    hx_follow(cfg_addr(axis, CFG_SCHED_FIRST + 1), cfg_mask(CFG_SCHED_FIRST + 1), 0);
  end
  hx_follow(REG_SDM_DIV, 32'h3f, 20);
endfunction

// host reset alone: in the setup cycle, in the answer cycle, while a window read waits, in
// the first cycle after it, and in traffic
task automatic test_reset_host_mid();
  logic [31:0] data;
  logic slverr;
  int in_reset;

  build_reg_map();
  hx_follow_registers();
  write_expect_ok(REG_SDM_DIV, 24, 4'hf, "SDM_DIV");
  write_expect_ok(axis_addr(1, AX_REF), 32'h1111_2222, 4'hf, "AX_REF");
  write_expect_ok(cfg_addr(2, 5), 32'h0000_0003, 4'hf, "CFG");
  write_expect_ok(shadow_addr(3, PRM_KP_Q), 32'h0001_0000, 4'hf, "PRM_SHADOW");
  write_expect_ok(axis_addr(0, AX_IRQ_ENABLE), AX_IRQ_MASK, 4'hf, "AX_IRQ_ENABLE");
  write_expect_ok(REG_GLB_IRQ_ENABLE, 32'hf, 4'hf, "GLB_IRQ_ENABLE");
  write_expect_ok(axis_addr(2, AX_CTRL), 32'h0000_00f0, 4'hf, "AX_CTRL");

  // sensorless settings, which the host reset returns to zero
  write_expect_ok(axis_addr(3, AX_CTRL), 32'h1 << AX_CTRL_SENSORLESS, 4'hf, "AX_CTRL");
  write_expect_ok(host_sl_addr(3, SL_CFG_ALIGN), 32'h0040_1234, 4'hf, "SL_ALIGN");
  write_expect_ok(host_sl_addr(1, SL_CFG_TIMEOUT), 32'h0000_0100, 4'hf, "SL_TIMEOUT");
  write_expect_ok(host_obs_addr(2, RES_CFG_MAG), 32'h0200_0010, 4'hf, "OBS_MAG");
  write_expect_ok(shadow_addr(3, PRM_OBS_G1), 32'h0001_0000, 4'hf, "PRM_SHADOW G1");
  hx_start();

  // in the setup cycle: the read is decided one cycle after the reset, on reset values
  hx_transfer(1'b1, 0, 0, 1'b0, axis_addr(1, AX_REF), 0, data, slverr, "read, reset in setup");
  check(!slverr && data == 32'h0 && hx_last.answer - hx_last.setup == 2, $sformatf(
        "read with host reset in its setup cycle: %08h err %b after %0d cycles", data, slverr,
        hx_last.answer - hx_last.setup));
  check_reset_values(1'b1);

  // a longer reset from the setup cycle; the answer comes one cycle after it ends
  write_expect_ok(axis_addr(1, AX_REF), 32'h1212_3434, 4'hf, "AX_REF");
  hx_transfer(1'b1, 0, 3, 1'b0, axis_addr(1, AX_REF), 0, data, slverr, "read, reset from setup");
  check(!slverr && data == 32'h0 && hx_last.answer - hx_last.setup == 5, $sformatf(
        "read with host reset over cycles 0 to 3: %08h err %b after %0d cycles", data, slverr,
        hx_last.answer - hx_last.setup));

  // a write decided after the reset survives it
  hx_transfer(1'b1, 0, 1, 1'b1, axis_addr(2, AX_REF), 32'h3333_4444, data, slverr,
              "write, reset in setup");
  check(!slverr, "write with host reset in its setup cycle answered PSLVERR");
  read_expect(axis_addr(2, AX_REF), 32'h3333_4444, '1, "write decided after the host reset");

  // a core word read across the reset is answered without error
  hx_transfer(1'b1, 0, 0, 1'b0, status_addr(0, ST_SCHED_FIRST), 0, data, slverr,
              "core read, reset in setup");
  check(!slverr, "core read with host reset in its setup cycle answered PSLVERR");

  // in the answer cycle: the response of the setup cycle, then the reset clears the register
  write_expect_ok(axis_addr(0, AX_REF), 32'h5555_6666, 4'hf, "AX_REF");
  hx_transfer(1'b1, 1, 1, 1'b0, axis_addr(0, AX_REF), 0, data, slverr, "read, reset in answer");
  check(!slverr && data == 32'h5555_6666 && hx_last.answer - hx_last.setup == 1, $sformatf(
        "read with host reset in its answer cycle: %08h err %b after %0d cycles", data, slverr,
        hx_last.answer - hx_last.setup));
  read_expect(axis_addr(0, AX_REF), 32'h0, '1, "AX_REF after a reset in the answer cycle");
  hx_transfer(1'b1, 1, 2, 1'b1, axis_addr(3, AX_REF), 32'h7777_8888, data, slverr,
              "write, reset in answer");
  check(!slverr && hx_last.answer - hx_last.setup == 1, "write with host reset in its answer cycle");
  read_expect(axis_addr(3, AX_REF), 32'h0, '1, "a write before the host reset is cleared by it");

  // window reads: reset in the setup cycle, while the read waits, and in the answer cycle
  for (int first = 0; first <= 3; first++) begin
    hx_transfer(1'b1, first, first, 1'b0, CAP_WINDOW_BASE + 14'h40, 0, data, slverr,
                $sformatf("window read, host reset in cycle %0d", first));
    check(slverr === 1'b1 && data === 32'h0, "window read of an empty ring completed");
  end
  hx_transfer(1'b1, 1, 4, 1'b0, CAP_WINDOW_BASE + 14'h44, 0, data, slverr,
              "window read, host reset in cycles 1 to 4");

  // the first cycle after the reset: host registers at their reset values, writes taken
  write_expect_ok(axis_addr(1, AX_REF), 32'h2222_1111, 4'hf, "AX_REF");
  hx_transfer(1'b1, -4, -1, 1'b0, axis_addr(1, AX_REF), 0, data, slverr, "read after reset");
  check(!slverr && data == 32'h0 && hx_last.answer - hx_last.setup == 1, $sformatf(
        "first read after host reset: %08h err %b after %0d cycles", data, slverr,
        hx_last.answer - hx_last.setup));
  hx_transfer(1'b1, -3, -1, 1'b1, cfg_addr(0, CFG_SCHED_FIRST), 32'h0000_0005, data, slverr,
              "write after reset");
  check(!slverr, "first write after host reset answered PSLVERR");
  read_expect(cfg_addr(0, CFG_SCHED_FIRST), 32'h5, cfg_mask(CFG_SCHED_FIRST),
              "first write after host reset");
  hx_transfer(1'b1, -2, -1, 1'b0, REG_SDM_DIV, 0, data, slverr, "SDM_DIV after reset");
  check(!slverr && data == 32'd20, $sformatf("SDM_DIV %0d in the first cycle after reset", data));
  hx_transfer(1'b1, -2, -1, 1'b0, CAP_WINDOW_BASE, 0, data, slverr, "window read after reset");

  // mid-traffic
  hx_traffic(1'b1, 400, 12, 1, in_reset);
  read_expect(REG_ID, SID_ID_VALUE, '1, "ID after traffic");
  hx_on = 1'b0;
  note($sformatf("%0d transfers checked against the reset rules, %0d of them in traffic met a host reset",
                 hx_checked, in_reset));
  check(in_reset >= 10, $sformatf("only %0d transfers in traffic met a host reset", in_reset));

  // jobs across host resets
  reset_jobs_start();
  reset_jobs_pulse(1'b1, 0, 20, 2, "host reset in a job of axis 0");
  reset_jobs_pulse(1'b1, 1, 40, 1, "host reset in a job of axis 1");
  reset_jobs_pulse(1'b1, 0, 300, 4, "host reset between jobs");
  reset_jobs_finish("jobs across host resets");
endtask

// core reset alone: in the setup cycle, in the answer cycle, while a window read waits, in
// the first cycle after it, and in traffic. Every reset here lasts two cycles or more; the
// one-cycle reset has its own test.
task automatic test_reset_core_mid();
  logic [31:0] data;
  logic slverr;
  int in_reset;

  build_reg_map();
  hx_follow_registers();
  write_expect_ok(axis_addr(0, AX_CTRL), 32'h0000_01f1, 4'hf, "AX_CTRL");
  write_expect_ok(axis_addr(1, AX_CTRL), 32'h0000_0071, 4'hf, "AX_CTRL");
  write_expect_ok(axis_addr(1, AX_REF), 32'h0bad_0123, 4'hf, "AX_REF");
  write_expect_ok(cfg_addr(2, CFG_SCHED_FIRST), 32'h0000_0001, 4'hf, "CFG");
  write_expect_ok(shadow_addr(2, PRM_KI_D), 32'h0002_0000, 4'hf, "PRM_SHADOW");
  write_expect_ok(REG_SDM_DIV, 32, 4'hf, "SDM_DIV");
  write_expect_ok(axis_addr(3, AX_IRQ_ENABLE), 32'h10, 4'hf, "AX_IRQ_ENABLE");

  // sensorless settings are host registers, which a core reset keeps
  write_expect_ok(axis_addr(3, AX_CTRL), 32'h1 << AX_CTRL_SENSORLESS, 4'hf, "AX_CTRL");
  write_expect_ok(host_sl_addr(3, SL_CFG_HANDOVER), 32'h0001_0000, 4'hf, "SL_HANDOVER");
  write_expect_ok(host_sl_addr(3, SL_CFG_LOW), 32'h0000_8000, 4'hf, "SL_LOW");
  write_expect_ok(host_obs_addr(1, RES_CFG_SPEED), 32'h8765_4321, 4'hf, "OBS_SPEED_MAX");
  write_expect_ok(shadow_addr(2, PRM_OBS_G2), 32'h0102_0304, 4'hf, "PRM_SHADOW G2");
  wait_cycles(2000);
  hx_start();

  // in the setup cycle: core accesses refused and nothing written, the rest normal
  hx_transfer(1'b0, -1, 0, 1'b0, axis_addr(0, AX_CMD), 0, data, slverr, "core read, reset in setup");
  check(slverr === 1'b1 && data === 32'h0 && hx_last.answer - hx_last.setup == 1,
        "core read with core reset in its setup cycle");
  wait_cycles(2000);
  hx_transfer(1'b0, 0, 1, 1'b1, axis_addr(2, AX_CMD), 32'h1 << AX_CMD_COMMIT, data, slverr,
              "commit, reset in setup");
  check(slverr === 1'b1, "commit write with core reset in its setup cycle was accepted");
  read_expect(axis_addr(2, AX_CMD), 0, 32'h1 << AX_CMD_COMMIT, "COMMIT refused in core reset");
  hx_transfer(1'b0, -3, 0, 1'b0, status_addr(1, ST_SCHED_FIRST), 0, data, slverr,
              "core read in the last reset cycle");
  check(slverr === 1'b1, "core read in the last cycle of a core reset completed");
  hx_transfer(1'b0, 0, 1, 1'b0, axis_addr(1, AX_REF), 0, data, slverr, "host read, reset in setup");
  check(!slverr && data == 32'h0bad_0123, "host read with core reset in its setup cycle");
  hx_transfer(1'b0, -1, 0, 1'b1, axis_addr(1, AX_REF), 32'h0bad_4567, data, slverr,
              "host write, reset in setup");
  read_expect(axis_addr(1, AX_REF), 32'h0bad_4567, '1, "host write in core reset");

  // kept and cleared fields
  read_expect(axis_addr(0, AX_CTRL), 32'h0000_01f0, '1, "AX_CTRL after core reset");
  read_expect(axis_addr(1, AX_CTRL), 32'h0000_0070, '1, "AX_CTRL after core reset");
  read_expect(cfg_addr(2, CFG_SCHED_FIRST), 32'h1 & cfg_mask(CFG_SCHED_FIRST), '1,
              "CFG after core reset");
  read_expect(shadow_addr(2, PRM_KI_D), 32'h0002_0000 & prm_mask(PRM_KI_D), '1,
              "PRM_SHADOW after core reset");
  read_expect(REG_SDM_DIV, 32, '1, "SDM_DIV after core reset");
  read_expect(axis_addr(3, AX_IRQ_ENABLE), 32'h10, '1, "AX_IRQ_ENABLE after core reset");
  read_expect(axis_addr(3, AX_CTRL), 32'h1 << AX_CTRL_SENSORLESS, '1,
              "SENSORLESS after core reset");
  read_expect(host_sl_addr(3, SL_CFG_HANDOVER), 32'h0001_0000, '1, "SL_HANDOVER after core reset");
  read_expect(host_sl_addr(3, SL_CFG_LOW), 32'h0000_8000, '1, "SL_LOW after core reset");
  read_expect(host_obs_addr(1, RES_CFG_SPEED), 32'h8765_4321, '1, "OBS_SPEED_MAX after core reset");
  read_expect(shadow_addr(2, PRM_OBS_G2), 32'h0102_0304 & prm_mask(PRM_OBS_G2), '1,
              "PRM_SHADOW G2 after core reset");
  write_expect_ok(axis_addr(3, AX_CTRL), 32'h0, 4'hf, "AX_CTRL");

  // in the answer cycle: the response of the setup cycle; the reset then clears enables,
  // commits and pulses
  wait_cycles(2000);
  hx_transfer(1'b0, 1, 2, 1'b0, axis_addr(0, AX_CMD), 0, data, slverr, "core read, reset in answer");
  check(!slverr && data[AX_CMD_COEF_VALID] && hx_last.answer - hx_last.setup == 1, $sformatf(
        "core read with core reset in its answer cycle: %08h err %b", data, slverr));
  bus_read(axis_addr(0, AX_CMD), data);
  check(!data[AX_CMD_COEF_VALID], "coefficients valid right after a core reset");
  write_expect_ok(axis_addr(2, AX_CTRL), 32'h0000_00f0, 4'hf, "AX_CTRL");
  hx_transfer(1'b0, 1, 2, 1'b1, axis_addr(2, AX_CTRL), 32'h0000_00f1, data, slverr,
              "enable, reset in answer");
  check(!slverr && hx_last.answer - hx_last.setup == 1, "enable write with core reset in its answer cycle");
  read_expect(axis_addr(2, AX_CTRL), 32'h0000_00f0, '1, "the core reset clears the enable just written");
  wait_cycles(2000);
  write_expect_ok(shadow_addr(2, PRM_KI_D), 32'h0003_0000, 4'hf, "PRM_SHADOW");
  hx_transfer(1'b0, 1, 3, 1'b1, axis_addr(2, AX_CMD), 32'h1 << AX_CMD_COMMIT, data, slverr,
              "commit, reset in answer");
  check(!slverr, "commit write with core reset in its answer cycle answered PSLVERR");
  read_expect(axis_addr(2, AX_CMD), 0, 32'h1 << AX_CMD_COMMIT, "the core reset clears the commit");
  read_expect(active_addr(2, PRM_KI_D), 32'h0, '1, "the active set after a cleared commit");
  hx_transfer(1'b0, 1, 2, 1'b1, axis_addr(1, AX_REF), 32'h0bad_89ab, data, slverr,
              "host write, reset in answer");
  read_expect(axis_addr(1, AX_REF), 32'h0bad_89ab, '1, "host write before a core reset");

  // window reads: reset from the setup cycle, from each cycle of the wait, and from the answer
  // cycle
  for (int first = 0; first <= 3; first++) begin
    hx_transfer(1'b0, first, first + 1, 1'b0, CAP_WINDOW_BASE + 14'h80, 0, data, slverr,
                $sformatf("window read, core reset from cycle %0d", first));
    check(slverr === 1'b1 && data === 32'h0, "window read of an empty ring completed");
    if (first == 0) check(!hx_last.requested, "window read requested in a core reset");
  end

  // the first cycle after the reset: the units' reset state, an ARM taken
  hx_transfer(1'b0, -5, -1, 1'b0, axis_addr(0, AX_CMD), 0, data, slverr, "core read after reset");
  check(!slverr && !data[AX_CMD_COEF_VALID], $sformatf(
        "AX_CMD %08h err %b in the first cycle after core reset", data, slverr));
  hx_transfer(1'b0, -5, -1, 1'b0, REG_CAP_STATUS, 0, data, slverr, "CAP_STATUS after reset");
  check(!slverr && data == 32'h0, $sformatf("CAP_STATUS %08h in the first cycle after core reset",
                                           data));
  hx_transfer(1'b0, -5, -1, 1'b0, REG_PM_COUNT_BASE + PADDR_W'(4 * PM_COUNT_TOTAL), 0, data,
              slverr, "PM_COUNT after reset");
  check(!slverr && data == 32'h0, $sformatf("PM_COUNT TOTAL %0d in the first cycle after core reset",
                                           data));
  hx_transfer(1'b0, -5, -1, 1'b1, REG_CAP_CTRL, 32'h1 << CAP_CTRL_ARM, data, slverr,
              "ARM after reset");
  check(!slverr, "ARM in the first cycle after core reset answered PSLVERR");
  bus_read(REG_CAP_STATUS, data);
  check(data[1:0] == 2'(CAP_RUN), $sformatf("CAP_STATUS %08h after an ARM right after core reset",
                                            data));
  hx_transfer(1'b0, -5, -1, 1'b0, CAP_WINDOW_BASE + 14'h10, 0, data, slverr,
              "window read after reset");
  check(slverr === 1'b1 && hx_last.answer - hx_last.setup == 3, $sformatf(
        "window read after core reset: err %b after %0d cycles", slverr,
        hx_last.answer - hx_last.setup));

  // mid-traffic
  hx_traffic(1'b0, 500, 14, 2, in_reset);
  hx_on = 1'b0;
  note($sformatf("%0d transfers checked against the reset rules, %0d of them in traffic met a core reset",
                 hx_checked, in_reset));
  check(in_reset >= 10, $sformatf("only %0d transfers in traffic met a core reset", in_reset));

  // jobs across core resets
  reset_jobs_start();
  reset_jobs_pulse(1'b0, 0, 20, 12, "core reset in a job of axis 0");
  reset_jobs_pulse(1'b0, 1, 300, 3, "core reset between jobs");
  reset_jobs_finish("jobs across core resets");
endtask

// core resets of one cycle: in the setup cycle, in the answer cycle, in each cycle of a window
// read's wait, just before a transfer, and in traffic
task automatic test_reset_core_short();
  logic [31:0] data;
  logic slverr;
  int in_reset;

  build_reg_map();
  hx_follow_registers();
  write_expect_ok(axis_addr(1, AX_REF), 32'h0bad_0123, 4'hf, "AX_REF");
  write_expect_ok(axis_addr(0, AX_CTRL), 32'h0000_00f0, 4'hf, "AX_CTRL");

  // the modulator clock pins of axis 1 run, so a reset may end one of their pulses
  write_expect_ok(axis_addr(1, AX_CTRL), 32'h0000_00f1, 4'hf, "AX_CTRL");
  wait_cycles(2000);
  hx_start();
  hx_transfer(1'b0, 0, 0, 1'b0, axis_addr(0, AX_CMD), 0, data, slverr, "core read, reset in setup");
  check(slverr === 1'b1 && data === 32'h0, "core read with a one-cycle core reset in its setup cycle");
  hx_transfer(1'b0, 0, 0, 1'b0, axis_addr(1, AX_REF), 0, data, slverr, "host read, reset in setup");
  check(!slverr && data == 32'h0bad_0123, "host read with a one-cycle core reset in its setup cycle");
  wait_cycles(2000);
  hx_transfer(1'b0, 1, 1, 1'b0, axis_addr(0, AX_CMD), 0, data, slverr, "core read, reset in answer");
  check(!slverr && data[AX_CMD_COEF_VALID], $sformatf(
        "core read with a one-cycle core reset in its answer cycle: %08h err %b", data, slverr));
  hx_transfer(1'b0, 1, 1, 1'b1, axis_addr(0, AX_CTRL), 32'h0000_00f1, data, slverr,
              "enable, reset in answer");
  read_expect(axis_addr(0, AX_CTRL), 32'h0000_00f0, '1, "the core reset clears the enable just written");
  for (int first = 0; first <= 3; first++) begin
    hx_transfer(1'b0, first, first, 1'b0, CAP_WINDOW_BASE + 14'hc0, 0, data, slverr,
                $sformatf("window read, core reset in cycle %0d", first));
  end
  hx_transfer(1'b0, -1, -1, 1'b0, REG_CAP_STATUS, 0, data, slverr, "CAP_STATUS after reset");
  check(!slverr && data == 32'h0, $sformatf("CAP_STATUS %08h after a one-cycle core reset", data));
  hx_traffic(1'b0, 300, 12, 1, in_reset);
  hx_on = 1'b0;
  note($sformatf("%0d transfers checked against the reset rules, %0d of them in traffic met a core reset",
                 hx_checked, in_reset));
  check(in_reset >= 8, $sformatf("only %0d transfers in traffic met a core reset", in_reset));

  // jobs across one-cycle core resets
  reset_jobs_start();
  reset_jobs_pulse(1'b0, 1, 20, 1, "one-cycle core reset in a job of axis 1");
  reset_jobs_pulse(1'b0, 0, 300, 1, "one-cycle core reset between jobs");
  reset_jobs_finish("jobs across one-cycle core resets");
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
    write_read_ok(REG_GLB_IRQ_ENABLE, 32'h5a5a_5a5a ^ 32'(axis), 32'hf, "GLB_IRQ_ENABLE");
    cap_ctrl_strobe(32'ha5c3_3c5a ^ {8{axis[3:0]}}, 4'hf);
    write_read_ok(axis_addr(axis, AX_CTRL), (32'hffff_fffe ^ 32'(axis << 4)) & ~AX_CTRL_LENDING,
                  AX_CTRL_MASK, "AX_CTRL");
    write_read_ok(axis_addr(other, AX_CTRL), (32'haaaa_aaaa ^ 32'(axis << 8)) & ~AX_CTRL_LENDING,
                  AX_CTRL_MASK, "other AX_CTRL");
    write_read_ok(axis_addr(axis, AX_REF), 32'h1234_8765 ^ 32'(axis), '1, "AX_REF");
    write_read_ok(axis_addr(axis, AX_IRQ_ENABLE), 32'hffff_ffea ^ 32'(axis), AX_IRQ_MASK,
                  "AX_IRQ_ENABLE");
    write_read_ok(host_sl_addr(axis, SL_CFG_TARGET), 32'h8765_4321 ^ 32'(axis),
                  sl_cfg_mask(SL_CFG_TARGET), "SL_TARGET");
    write_read_ok(host_obs_addr(other, RES_CFG_TRACK), 32'h5a5a_a5a5 ^ 32'(axis),
                  res_cfg_mask(RES_CFG_TRACK), "other OBS_TRACK");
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
    write_expect_ok(host_sl_addr(axis, SL_CFG_TARGET), 32'h0, 4'hf, "SL_TARGET");
    write_expect_ok(host_obs_addr(other, RES_CFG_TRACK), 32'h0, 4'hf, "OBS_TRACK");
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
