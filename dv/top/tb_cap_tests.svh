`include "tb_job_scoreboard.svh"

// Reference of the capture ring, run from what the interfaces show: records on u_dut.rec,
// the axis selection, parked, tripped, the software trigger, and the ARM pulse that the
// specification places in the cycle after a CAP_CTRL write. Window reads, CAP_STATUS reads
// and the capture clock enable are checked against it in every cycle.

typedef struct {
  sid_cap_state_e state;
  logic [CAP_SLOT_W-1:0] wptr;
  logic [CAP_SLOT_W-1:0] trig_ptr;
  logic [CAP_POST_W-1:0] post_left;
  bit wrapped;
  bit fault;
} cm_status_t;

bit cm_on = 1'b0;
cm_status_t cm;
logic [CAP_RECORD_W-1:0] cm_slot[CAP_DEPTH];
longint cm_slot_cycle[CAP_DEPTH];
bit cm_arm_next = 1'b0;
logic [NUM_AXES-1:0] cm_tripped_q = '0;
int cm_taken;
int cm_dropped;
int cm_triggers;
longint cm_trigger_cycle;
longint cm_frozen_cycle;

// the transfer the host has taken and not yet answered, and the last host reset cycle
bit tr_held = 1'b0;
longint tr_host_reset = -100;

// window reads: one in flight at a time
bit cw_pending = 1'b0;
longint cw_setup;
longint cw_issue;
longint cw_core_reset;
int cw_slot;
int cw_word;
int cw_reads;
int cw_refused;
int cw_waited;
int cw_own_slot;
int cw_bad;
int cw_checked_reset;

// per-cycle history for the reads and the enable check
bit cm_taken_at[longint];
bit cm_parked_at[longint];
bit cm_valid_at[longint];
logic [31:0] cm_word_at[longint];
int cm_slot_written_at[longint];
bit cm_access_at[longint];
bit cm_en_cap_at[longint];
bit cm_reset_near[longint];
int cm_enable_bad;
int cm_enable_checked;

// CAP_STATUS reads
bit cs_pending = 1'b0;
cm_status_t cs_expected;
int cs_bad;
int cs_reads;

function automatic logic [31:0] cm_status_word(input cm_status_t status);
  return {status.post_left, status.trig_ptr, status.wptr, 4'h0, status.fault, status.wrapped,
          2'(status.state)};
endfunction

function automatic void cm_empty();
  cm.state = CAP_IDLE;
  cm.wptr = '0;
  cm.trig_ptr = '0;
  cm.post_left = '0;
  cm.wrapped = 1'b0;
  cm.fault = 1'b0;
  for (int s = 0; s < CAP_DEPTH; s++) cm_slot_cycle[s] = -1;
endfunction

function automatic bit cm_slot_valid(input int slot);
  return cm_slot_cycle[slot] >= 0;
endfunction

function automatic void cm_start();
  cm_empty();
  cm_taken = 0;
  cm_dropped = 0;
  cm_triggers = 0;
  cm_trigger_cycle = -1;
  cm_frozen_cycle = -1;
  cw_reads = 0;
  cw_refused = 0;
  cw_waited = 0;
  cw_own_slot = 0;
  cw_bad = 0;
  cw_checked_reset = 0;
  cs_bad = 0;
  cs_reads = 0;
  cm_enable_bad = 0;
  cm_enable_checked = 0;
  cm_on = 1'b1;
endfunction

function automatic bit window_address(input logic [PADDR_W-1:0] addr);
  return addr >= CAP_WINDOW_BASE && addr < CAP_WINDOW_BASE + 14'h1000;
endfunction

always @(negedge clk) begin
  bit decide;
  bit arm;
  bit take;
  bit trigger;
  bit fault_trigger;
  int axis;
  if (cm_on) begin
    // The host decides a transfer in its setup cycle, or in its first access cycle after a host
    // reset that covered the setup cycle, and answers in the next cycle.
    decide = psel && presetn === 1'b1 && (!penable || !tr_held);
    if (presetn !== 1'b1) tr_host_reset = cycle;

    // the values of this cycle, before its events
    cm_parked_at[cycle] = u_dut.pm.parked === 1'b1;
    cm_en_cap_at[cycle] = u_dut.pm.en_cap === 1'b1;
    cm_reset_near[cycle] = rst_n !== 1'b1 || presetn !== 1'b1 || cycle - tr_host_reset <= 4;

    // CAP_STATUS read: the value of its decision cycle
    if (decide && !pwrite && paddr == REG_CAP_STATUS) begin
      cs_expected = cm;
      cs_pending = 1'b1;
    end
    if (cs_pending && psel && penable && pready === 1'b1) begin
      cs_pending = 1'b0;
      if (pslverr !== 1'b1) begin
        cs_reads++;
        if (prdata !== cm_status_word(cs_expected)) begin
          cs_bad++;
          check(1'b0, $sformatf("CAP_STATUS %08h, reference %08h", prdata,
                                cm_status_word(cs_expected)));
        end
      end
    end

    // window read: decision, request, answer; a host reset drops it, and the transfer, if still
    // held, is decided again after the reset
    if (presetn !== 1'b1 && cw_pending) begin
      cw_pending = 1'b0;
      cw_checked_reset++;
    end
    if (decide && !pwrite && window_address(paddr) && paddr[1:0] == 2'b00) begin
      cw_pending = 1'b1;
      cw_setup = cycle;
      cw_issue = -1;
      cw_core_reset = rst_n !== 1'b1 ? cycle : -1;
      cw_slot = int'(paddr[11:4]);
      cw_word = int'(paddr[3:2]);
    end
    if (cw_pending) begin
      cm_valid_at[cycle] = cm_slot_valid(cw_slot) && cm_slot_cycle[cw_slot] < cycle;
      cm_word_at[cycle] = cm_slot[cw_slot][32*cw_word+:32];
      cm_slot_written_at[cycle] = cm_slot_cycle[cw_slot];
    end
    if (cw_pending && cycle > cw_setup && psel && penable && pready === 1'b1) begin
      longint memory_read;
      cw_pending = 1'b0;
      cw_reads++;
      if (cw_core_reset >= 0) begin
        // a core reset from the setup cycle to the answer ends the read in the next cycle
        cw_checked_reset++;
        check(pslverr === 1'b1 && prdata == 32'h0 && cycle == cw_core_reset + 1, $sformatf(
              "window read of slot %0d, core reset at %0d: PSLVERR %0b data %08h at %0d", cw_slot,
              cw_core_reset, pslverr, prdata, cycle));
      end else if (cw_issue < 0) begin
        cw_bad++;
        check(1'b0, $sformatf("window read of slot %0d answered at %0d without a request", cw_slot,
                              cycle));
      end else begin
        int wait_expected;
        memory_read = cycle - 2;
        wait_expected = cm_taken_at.exists(cw_issue) && cm_taken_at[cw_issue] ? 4 : 3;
        if (wait_expected == 4) cw_waited++;
        if (cycle - cw_issue != longint'(wait_expected)) begin
          cw_bad++;
          check(1'b0, $sformatf(
                "window read of slot %0d requested at %0d answered at %0d, expected after %0d cycles",
                cw_slot, cw_issue, cycle, wait_expected));
        end
        if (!cm_valid_at.exists(memory_read) || !cm_valid_at[memory_read]
            || (cm_parked_at.exists(memory_read - 1) && cm_parked_at[memory_read - 1])) begin
          cw_refused++;
          if (pslverr !== 1'b1 || prdata != 32'h0) begin
            cw_bad++;
            check(1'b0, $sformatf("window read of slot %0d word %0d: PSLVERR %0b data %08h, refusal expected",
                                  cw_slot, cw_word, pslverr, prdata));
          end
        end else begin
          cm_access_at[memory_read] = 1'b1;
          if (cm_slot_written_at[memory_read] == cw_issue) cw_own_slot++;
          if (pslverr === 1'b1 || prdata !== cm_word_at[memory_read]) begin
            cw_bad++;
            check(1'b0, $sformatf("window read of slot %0d word %0d: PSLVERR %0b data %08h, reference %08h",
                                  cw_slot, cw_word, pslverr, prdata, cm_word_at[memory_read]));
          end
        end
      end
    end
    if (cw_pending && cw_core_reset < 0 && cycle > cw_setup && rst_n !== 1'b1) begin
      cw_core_reset = cycle;
    end

    // the request: the first cycle from the decision on with the capture buffer free
    if (cw_pending && cw_issue < 0 && cw_core_reset < 0 && rst_n === 1'b1 && presetn === 1'b1
        && u_dut.cap_bus.busy !== 1'b1) begin
      cw_issue = cycle;
    end

    // transfer bookkeeping
    if (decide) tr_held = 1'b1;
    if (presetn !== 1'b1 || !psel || (penable && pready === 1'b1)) tr_held = 1'b0;

    // events of this cycle, in the order of the specification
    // a write acts at the end of its decision cycle, so the ARM pulse is in the next cycle
    arm = cm_arm_next;
    cm_arm_next = 1'b0;
    if (decide && rst_n === 1'b1 && pwrite && paddr == REG_CAP_CTRL && pstrb[0]
        && pwdata[CAP_CTRL_ARM]) begin
      cm_arm_next = 1'b1;
    end
    axis = int'(u_dut.rec.data[97:96]);
    take = rst_n === 1'b1 && u_dut.rec.valid === 1'b1 && u_dut.cfg.capture_select[axis] === 1'b1
        && (cm.state == CAP_RUN || cm.state == CAP_POST) && u_dut.pm.parked !== 1'b1 && !arm;
    if (rst_n === 1'b1 && u_dut.rec.valid === 1'b1 && !take) cm_dropped++;
    fault_trigger = 1'b0;
    for (int n = 0; n < NUM_AXES; n++) begin
      if (u_dut.trip.tripped[n] === 1'b1 && !cm_tripped_q[n] && u_dut.cfg.capture_select[n] === 1'b1
          && u_dut.cfg.cap_ctrl[CAP_CTRL_FAULT_TRIGGER] === 1'b1) begin
        fault_trigger = 1'b1;
      end
    end
    trigger = (u_dut.cfg.cap_trigger_sw === 1'b1 || fault_trigger) && cm.state == CAP_RUN && !arm;
    cm_taken_at[cycle] = take;

    if (rst_n !== 1'b1) begin
      cm_empty();
      cm_tripped_q = '0;
      cm_arm_next = 1'b0;
    end else if (arm) begin
      cm_empty();
      cm.state = CAP_RUN;
      cm_tripped_q = u_dut.trip.tripped;
    end else begin
      if (take) begin
        cm_slot[cm.wptr] = u_dut.rec.data;
        cm_slot_cycle[cm.wptr] = cycle;
        cm_access_at[cycle+1] = 1'b1;
        cm_taken++;
        if (cm.wptr == CAP_SLOT_W'(CAP_DEPTH - 1)) cm.wrapped = 1'b1;
        cm.wptr = cm.wptr + 1'b1;
        if (cm.state == CAP_POST) begin
          cm.post_left = cm.post_left - 1'b1;
          if (cm.post_left == 0) begin
            cm.state = CAP_FROZEN;
            cm_frozen_cycle = cycle;
          end
        end
      end
      if (trigger) begin
        cm_triggers++;
        cm_trigger_cycle = cycle;
        cm.trig_ptr = cm.wptr;
        cm.fault = fault_trigger;
        cm.post_left = CAP_POST_W'(u_dut.cfg.cap_ctrl[CAP_CTRL_POST_LSB+:CAP_POST_W]);
        cm.state = cm.post_left == 0 ? CAP_FROZEN : CAP_POST;
        if (cm.state == CAP_FROZEN) cm_frozen_cycle = cycle;
      end
      cm_tripped_q = u_dut.trip.tripped;
    end

    // capture clock: high in exactly the cycles with a memory access, away from resets
    if (cm_en_cap_at.exists(cycle - 4) && cm_reset_near.exists(cycle - 5)
        && !cm_reset_near[cycle-4] && !cm_reset_near[cycle-5]) begin
      bit access;
      access = cm_access_at.exists(cycle - 4) && cm_access_at[cycle-4];
      cm_enable_checked++;
      if (cm_en_cap_at[cycle-4] != access) begin
        cm_enable_bad++;
        if (cm_enable_bad <= 5) begin
          check(1'b0, $sformatf("cycle %0d: capture clock enable %0b, memory access %0b",
                                cycle - 4, cm_en_cap_at[cycle-4], access));
        end
      end
    end
    if (cm_en_cap_at.exists(cycle - 16)) begin
      cm_en_cap_at.delete(cycle - 16);
      cm_reset_near.delete(cycle - 16);
      cm_parked_at.delete(cycle - 16);
      cm_taken_at.delete(cycle - 16);
    end
    if (cm_access_at.exists(cycle - 16)) cm_access_at.delete(cycle - 16);
    if (cm_valid_at.exists(cycle - 16)) begin
      cm_valid_at.delete(cycle - 16);
      cm_word_at.delete(cycle - 16);
      cm_slot_written_at.delete(cycle - 16);
    end
  end
end

task automatic cap_report(input string label);
  note($sformatf(
       "%s: %0d records taken, %0d dropped, %0d triggers; %0d window reads (%0d refused, %0d waited for a record write, %0d returned the record written while they waited); %0d CAP_STATUS reads; capture enable checked in %0d cycles",
       label, cm_taken, cm_dropped, cm_triggers, cw_reads, cw_refused, cw_waited, cw_own_slot,
       cs_reads, cm_enable_checked));
  check(cw_bad == 0 && cs_bad == 0 && cm_enable_bad == 0, $sformatf(
        "%s: %0d window reads, %0d status reads and %0d enable cycles differ from the reference",
        label, cw_bad, cs_bad, cm_enable_bad));
endtask

// capture set-up: selection bits on top of enable and channels, then ARM
task automatic cap_select(input int axis_mask, input int capture_mask);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!axis_mask[axis]) continue;
    bus_write(axis_addr(axis, AX_CTRL), (32'h1 << AX_CTRL_ENABLE) | (32'hf << AX_CTRL_CH_EN_LSB)
              | (32'(capture_mask[axis]) << AX_CTRL_CAPTURE));
  end
endtask

task automatic cap_arm(input bit fault_trigger, input int post_count);
  bus_write(REG_CAP_CTRL, (32'h1 << CAP_CTRL_ARM) | (32'(fault_trigger) << CAP_CTRL_FAULT_TRIGGER)
            | (32'(post_count) << CAP_CTRL_POST_LSB));
endtask

task automatic cap_status(output logic [31:0] status);
  bus_read(REG_CAP_STATUS, status);
endtask

task automatic cap_wait_state(input sid_cap_state_e state, input int limit);
  logic [31:0] status;
  int waited;
  waited = 0;
  forever begin
    cap_status(status);
    if (status[1:0] == 2'(state)) break;
    wait_cycles(200);
    waited += 200;
    if (waited > limit) begin
      check(1'b0, $sformatf("capture state %0d, not %0d, after %0d cycles", status[1:0], state,
                            limit));
      break;
    end
  end
endtask

// a frozen ring read in age order through the window and scored: every record equal to
// the one the datapath sent (scored there against the model), per axis consecutive loop
// counters, no record of an axis not selected, the trigger position where the trigger was
int ring_records[NUM_AXES];
int ring_before_trigger;
int ring_first[NUM_AXES];
int ring_last[NUM_AXES];

task automatic cap_read_ring(input int capture_mask, input string label, input bit expect_trigger);
  logic [31:0] status;
  logic [CAP_RECORD_W-1:0] record;
  int oldest;
  int count;
  int wptr;
  int trig;
  bit seen[NUM_AXES];
  int before_trigger;
  bit matched;
  bit found;
  sid_record_board_pkg::sid_sent_record_t sent;
  cap_status(status);
  jsb_board.ring_start(cycle);
  check(status[1:0] == 2'(CAP_FROZEN), $sformatf("%s: CAP_STATUS %08h, ring not frozen", label,
                                                 status));
  wptr = int'(status[15:8]);
  trig = int'(status[23:16]);
  oldest = status[2] ? wptr : 0;
  count = status[2] ? CAP_DEPTH : wptr;
  foreach (seen[axis]) begin
    seen[axis] = 1'b0;
    ring_records[axis] = 0;
  end
  before_trigger = 0;
  for (int age = 0; age < count; age++) begin
    int slot;
    int axis;
    int counter;
    logic slverr;
    bit after;
    slot = (oldest + age) % CAP_DEPTH;
    for (int word = 0; word < 4; word++) begin
      logic [31:0] data;
      bus_read_raw(CAP_WINDOW_BASE + PADDR_W'(16 * slot + 4 * word), data, slverr);
      check(!slverr, $sformatf("%s: window read of slot %0d answered PSLVERR", label, slot));
      record[32*word+:32] = data;
    end
    axis = int'(record[97:96]);
    counter = int'(record[127:112]);
    check(capture_mask[axis], $sformatf("%s: slot %0d holds a record of axis %0d, not selected",
                                        label, slot, axis));
    matched = jsb_board.ring_match(record, found, sent);
    check(matched, $sformatf("%s: slot %0d: %s", label, slot, jsb_board.message));
    if (found) begin
      after = status[2] ? ((slot - trig + CAP_DEPTH) % CAP_DEPTH < (wptr - trig + CAP_DEPTH) % CAP_DEPTH)
          : (slot >= trig && slot < wptr);
      if (trig == wptr) after = 1'b0;
      if (expect_trigger && cm_trigger_cycle >= 0) begin
        check(after == (sent.cycle > cm_trigger_cycle), $sformatf(
              "%s: slot %0d: record of cycle %0d on the wrong side of the trigger at %0d", label,
              slot, sent.cycle, cm_trigger_cycle));
      end
      if (!after) before_trigger++;
    end
    if (!seen[axis]) ring_first[axis] = counter;
    seen[axis] = 1'b1;
    ring_last[axis] = counter;
    ring_records[axis]++;
  end
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (!capture_mask[axis]) continue;
    check(seen[axis], $sformatf("%s: no record of axis %0d in the ring", label, axis));
    if (seen[axis]) begin
      note($sformatf("%s: axis %0d: jobs %0d to %0d, %0d records, none missing or repeated",
                     label, axis, ring_first[axis], ring_last[axis], ring_records[axis]));
    end
  end
  note($sformatf("%s: %0d records in the ring, %0d before the trigger", label, count,
                 before_trigger));
  ring_before_trigger = before_trigger;
endtask

task automatic cap_bring_up(input int axis_mask, input int stagger);
  axis_setup_t setups[NUM_AXES];
  foreach (setups[i]) begin
    setups[i] = default_setup();
    setups[i].phase = stagger * i;
  end
  watchdog_limit = 1_500_000;
  cm_start();
  corner_bring_up(axis_mask, setups);
  for (int axis = 0; axis < NUM_AXES; axis++) begin
    if (axis_mask[axis]) set_reference(axis, 0.0, 0.05 * real'(axis + 1));
  end
endtask

// four axes, fault trigger: a driver fault on axis 2 freezes a wrapped ring with 32 records
// after it
task automatic test_cap_pretrigger();
  localparam int POST = 32;
  logic [31:0] data;
  longint pin;
  cap_bring_up(4'b1111, 500);
  cap_select(4'b1111, 4'b1111);
  bus_write(REG_GLB_IRQ_ENABLE, 32'h1 << GLB_IRQ_CAP_TRIGGERED);
  cap_arm(1'b1, POST);
  wait_cycles(2);
  cap_status(data);
  check(data[1:0] == 2'(CAP_RUN), $sformatf("CAP_STATUS %08h after ARM", data));

  // past one wrap of the ring
  do begin
    wait_cycles(5000);
    cap_status(data);
  end while (!data[2]);
  wait_cycles(20000);
  fault_pin(2, 1, 1'b1, pin);
  ts_start(2, pin + TRIP_PIN_CYCLES, 1'b0);
  cap_wait_state(CAP_FROZEN, 40000);
  check(cm_trigger_cycle > pin && cm_trigger_cycle <= pin + TRIP_PIN_CYCLES, $sformatf(
        "fault trigger at cycle %0d, pin at %0d", cm_trigger_cycle, pin));
  cap_status(data);
  check(data[3] && data[31:24] == 0 && data[2], $sformatf("CAP_STATUS %08h after the fault trigger",
                                                          data));
  bus_read(REG_GLB_IRQ_STATUS, data);
  check(data[GLB_IRQ_CAP_TRIGGERED], "CAP_TRIGGERED not raised");
  check(irq[NUM_AXES] === 1'b1, "block interrupt line low with CAP_TRIGGERED enabled");

  // the loop goes on while the ring is frozen; nothing more is taken
  cap_read_ring(4'b1111, "pre-trigger history", 1'b1);
  check(ring_before_trigger >= CAP_DEPTH - POST, $sformatf(
        "%0d records before the trigger in a wrapped ring, POST_COUNT %0d", ring_before_trigger,
        POST));
  check(cm_taken >= CAP_DEPTH + POST, $sformatf("%0d records taken", cm_taken));
  u_driver.set_fault(3 * 2 + 1, 1'b0);
  wait_cycles(10);
  ts_stop(2, pin, "fault trigger");
  jsb_report(4'b1111, "pre-trigger history");
  cap_report("pre-trigger history");
endtask

// software trigger before the ring wraps, two of four axes selected, then a new ARM
task automatic test_cap_sw_trigger();
  localparam int POST = 40;
  logic [31:0] data;
  logic slverr;
  cap_bring_up(4'b1111, 500);
  cap_select(4'b1111, 4'b0101);
  cap_arm(1'b1, POST);
  wait_cycles(30000);
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_CAP_TRIGGER);
  cap_wait_state(CAP_FROZEN, 60000);
  cap_status(data);
  check(!data[3] && !data[2] && data[23:16] + POST == data[15:8], $sformatf(
        "CAP_STATUS %08h after the software trigger", data));
  cap_read_ring(4'b0101, "software trigger", 1'b1);

  // slots above WPTR are refused
  bus_read_raw(CAP_WINDOW_BASE + PADDR_W'(16 * 255), data, slverr);
  check(slverr && data == 0, "unwritten slot read without PSLVERR");

  // a second trigger of a frozen ring changes nothing; a new ARM empties the ring
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_CAP_TRIGGER);
  wait_cycles(2);
  cap_status(data);
  check(data[1:0] == 2'(CAP_FROZEN), "a trigger changed a frozen ring");
  cap_arm(1'b0, 0);
  wait_cycles(2);
  cap_status(data);
  check(data == 32'h1, $sformatf("CAP_STATUS %08h after a new ARM", data));
  bus_read_raw(CAP_WINDOW_BASE, data, slverr);
  check(slverr, "slot 0 readable right after ARM");
  wait_cycles(12000);
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_CAP_TRIGGER);
  cap_wait_state(CAP_FROZEN, 1000);
  cap_read_ring(4'b0101, "software trigger after re-ARM", 1'b1);
  jsb_report(4'b1111, "software trigger");
  cap_report("software trigger");
endtask

// back-to-back window reads while records arrive: each read waits for at most one record
// write, and a read of the slot being written returns the new record
task automatic test_cap_read_race();
  logic [31:0] data;
  logic slverr;
  int reads;
  longint start_total;
  cap_bring_up(4'b1111, 500);
  cap_select(4'b1111, 4'b1111);
  cap_arm(1'b0, 8);
  do begin
    wait_cycles(5000);
    cap_status(data);
  end while (!data[2]);

  // reads aimed at the slot written next and at the newest, back to back
  reads = 0;
  while (cw_waited < 40 || cw_own_slot < 10) begin
    int slot;
    slot = reads % 2 == 0 ? int'(cm.wptr) : int'(cm.wptr) - 1;
    if (slot < 0) slot += CAP_DEPTH;
    bus_read_raw(CAP_WINDOW_BASE + PADDR_W'(16 * slot + 4 * (reads % 4)), data, slverr);
    reads++;
    // Back-to-back reads and the records keep a fixed phase, so a gap of 0 to 6 cycles moves
    // the reads across the cycles in which records are taken.
    wait_cycles(reads % 7);
    if (reads > 60000) begin
      check(1'b0, $sformatf("only %0d reads met a record write after %0d reads", cw_waited,
                            reads));
      break;
    end
  end
  note($sformatf("%0d racing reads: %0d waited for a record write, %0d returned their own new record",
                 reads, cw_waited, cw_own_slot));

  // the design's capture counter against the enable seen
  bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * PM_COUNT_CAP), data);
  check(jsb_en_read_seen[PM_COUNT_CAP] && data == 32'(jsb_en_read[PM_COUNT_CAP]), $sformatf(
        "PM_COUNT CAP %0d, measured %0d", data, jsb_en_read[PM_COUNT_CAP]));
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_CAP_TRIGGER);
  cap_wait_state(CAP_FROZEN, 40000);
  cap_read_ring(4'b1111, "after the racing reads", 1'b1);
  jsb_report(4'b1111, "racing reads");
  cap_report("racing reads");
endtask

// park with a running ring: only the encoder and register domains run, window reads are
// refused, and the ring goes on after park exit with no job lost
task automatic test_cap_park();
  logic [31:0] data;
  logic slverr;
  logic [31:0] counts_before[PM_COUNT_WORDS];
  logic [31:0] counts_after[PM_COUNT_WORDS];
  longint measured_before[PM_COUNT_WORDS];
  longint measured_after[PM_COUNT_WORDS];
  longint encoder;
  cap_bring_up(4'b0011, 1000);
  cap_select(4'b0011, 4'b0011);
  cap_arm(1'b0, 20);
  wait_cycles(30000);
  bus_write(REG_GLB_CTRL, 32'h1 << GLB_CTRL_PARK);
  do begin
    bus_read(REG_GLB_STATUS, data);
  end while (data[3:2] != 2);
  wait_cycles(20);

  // every counter read against the enables measured at the same cycle
  for (int i = 0; i < PM_COUNT_WORDS; i++) begin
    bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * i), counts_before[i]);
    measured_before[i] = jsb_en_read[i];
  end
  plant_set_speed(0, 300.0);
  repeat (20) begin
    bus_read_raw(CAP_WINDOW_BASE + PADDR_W'(16 * $urandom_range(0, 20)), data, slverr);
    check(slverr && data == 0, "window read served while parked");
    wait_cycles(500);
  end
  plant_set_speed(0, 0.0);
  for (int i = 0; i < PM_COUNT_WORDS; i++) begin
    bus_read(REG_PM_COUNT_BASE + PADDR_W'(4 * i), counts_after[i]);
    measured_after[i] = jsb_en_read[i];
  end
  for (int i = 0; i < PM_COUNT_WORDS; i++) begin
    check(counts_before[i] == 32'(measured_before[i]) && counts_after[i] == 32'(measured_after[i]),
          $sformatf("PM_COUNT[%0d] %0d and %0d, measured %0d and %0d", i, counts_before[i],
                    counts_after[i], measured_before[i], measured_after[i]));
    if (i != PM_COUNT_TOTAL) begin
      check(measured_after[i] == measured_before[i], $sformatf(
            "domain %0d enabled in %0d cycles while parked", i,
            measured_after[i] - measured_before[i]));
    end
  end
  note($sformatf("parked for %0d cycles: datapath %0d, CORDIC %0d, filters %0d %0d %0d %0d, capture %0d, modulators %0d %0d %0d %0d, resolvers %0d enabled cycles",
                 measured_after[0] - measured_before[0], measured_after[1] - measured_before[1],
                 measured_after[2] - measured_before[2], measured_after[3] - measured_before[3],
                 measured_after[4] - measured_before[4], measured_after[5] - measured_before[5],
                 measured_after[6] - measured_before[6], measured_after[7] - measured_before[7],
                 measured_after[8] - measured_before[8], measured_after[9] - measured_before[9],
                 measured_after[10] - measured_before[10], measured_after[11] - measured_before[11],
                 measured_after[12] - measured_before[12]));
  bus_read(status_addr(0, ST_ENC_FIRST + 0), data);
  enc_position(0, encoder);
  check(longint'(data[23:0]) == encoder, $sformatf(
        "position %0d while parked, encoder at %0d", data[23:0], encoder));
  cap_status(data);
  check(data[1:0] == 2'(CAP_RUN), $sformatf("CAP_STATUS %08h while parked", data));

  // leave park: the gates come back, the ring takes records again
  bus_write(REG_GLB_CTRL, 32'h0);
  wait_running(0, 30000);
  wait_running(1, 30000);
  jsb_wait_records(1, 10);
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_CAP_TRIGGER);
  cap_wait_state(CAP_FROZEN, 40000);
  cap_read_ring(4'b0011, "across park", 1'b1);
  jsb_report(4'b0011, "across park");
  cap_report("across park");
endtask

// reads in the first cycle after a core reset that falls in the middle of a capture
task automatic test_cap_reset_core();
  logic [31:0] data;
  logic slverr;
  cap_bring_up(4'b0011, 1000);
  cap_select(4'b0011, 4'b0011);
  cap_arm(1'b0, 60);
  wait_cycles(30000);
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_CAP_TRIGGER);
  wait_cycles(10000);
  cap_status(data);
  check(data[1:0] == 2'(CAP_POST), $sformatf("CAP_STATUS %08h before the reset", data));

  // a window read pending when the reset falls
  fork
    bus_read_raw(CAP_WINDOW_BASE + 16, data, slverr);
    begin
      @(posedge clk);
      rst_n <= 1'b0;
    end
  join
  check(slverr, "window read pending at the core reset answered without PSLVERR");
  wait_cycles(6);
  rst_n <= 1'b1;
  bus_read_raw(CAP_WINDOW_BASE, data, slverr);
  check(slverr && data == 0, "window read in the first cycle after a core reset served");
  rst_n <= 1'b0;
  wait_cycles(6);
  rst_n <= 1'b1;
  bus_read_raw(REG_CAP_STATUS, data, slverr);
  check(!slverr && data == 0, $sformatf("CAP_STATUS %08h in the first cycle after a core reset",
                                        data));
  rst_n <= 1'b0;
  wait_cycles(6);
  rst_n <= 1'b1;
  cap_arm(1'b0, 30);
  wait_cycles(2);
  cap_status(data);
  check(data[1:0] == 2'(CAP_RUN), $sformatf("ARM in the first cycle after a core reset: CAP_STATUS %08h",
                                            data));
  bus_read_raw(CAP_WINDOW_BASE, data, slverr);
  check(slverr, "slot 0 readable before a record after the core reset");

  // the axes come back; the ring holds only jobs after the reset, counted from one
  cap_select(4'b0011, 4'b0011);
  rearm_axes(4'b0011);
  wait_running(0, 30000);
  wait_running(1, 30000);
  jsb_wait_records(1, 10);
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_CAP_TRIGGER);
  cap_wait_state(CAP_FROZEN, 40000);
  cap_read_ring(4'b0011, "after a core reset", 1'b1);
  for (int axis = 0; axis < 2; axis++) begin
    check(ring_first[axis] == 1, $sformatf("axis %0d: first job in the ring after the core reset is %0d",
                                           axis, ring_first[axis]));
  end
  jsb_report(4'b0011, "core reset");
  cap_report("core reset");
endtask

// a host reset in the middle of a capture keeps the ring and its state; reads in the first
// cycle after it are served
task automatic test_cap_reset_host();
  logic [31:0] data;
  logic [31:0] status_before;
  logic slverr;
  cap_bring_up(4'b0011, 1000);
  cap_select(4'b0011, 4'b0011);
  cap_arm(1'b0, 200);
  wait_cycles(30000);

  // a window read pending when the host reset falls is served again after it
  fork
    bus_read_raw(CAP_WINDOW_BASE + 16, data, slverr);
    begin
      @(posedge clk);
      presetn <= 1'b0;
      wait_cycles(5);
      presetn <= 1'b1;
    end
  join
  check(!slverr && data == cm_slot[1][31:0], $sformatf(
        "window read across the host reset: PSLVERR %0b data %08h, slot holds %08h", slverr, data,
        cm_slot[1][31:0]));
  cap_status(status_before);
  check(status_before[1:0] == 2'(CAP_RUN), $sformatf("CAP_STATUS %08h after the host reset",
                                                     status_before));
  presetn <= 1'b0;
  wait_cycles(5);
  presetn <= 1'b1;
  bus_read_raw(CAP_WINDOW_BASE + 4, data, slverr);
  check(!slverr && data == cm_slot[0][63:32], $sformatf(
        "window read in the first cycle after a host reset: PSLVERR %0b data %08h", slverr, data));
  presetn <= 1'b0;
  wait_cycles(5);
  presetn <= 1'b1;
  bus_read_raw(REG_CAP_STATUS, data, slverr);
  check(!slverr && data == status_before, $sformatf(
        "CAP_STATUS %08h in the first cycle after a host reset, %08h before", data, status_before));

  // the selection and CAP_CTRL are gone: no record is taken, and a trigger freezes at once
  bus_read(REG_CAP_CTRL, data);
  check(data == 0, $sformatf("CAP_CTRL %08h after a host reset", data));
  wait_cycles(8000);
  cap_status(data);
  check(data == status_before, $sformatf("CAP_STATUS %08h 8000 cycles after the host reset", data));
  bus_write(REG_GLB_CMD, 32'h1 << GLB_CMD_CAP_TRIGGER);
  wait_cycles(2);
  cap_status(data);
  check(data[1:0] == 2'(CAP_FROZEN) && data[23:16] == data[15:8] && data[31:24] == 0, $sformatf(
        "CAP_STATUS %08h after a trigger with POST_COUNT reset", data));
  cap_read_ring(4'b0011, "host reset", 1'b1);
  jsb_report(4'b0011, "host reset");
  cap_report("host reset");
endtask

`SID_TEST("cap_pretrigger", test_cap_pretrigger())
`SID_TEST("cap_sw_trigger", test_cap_sw_trigger())
`SID_TEST("cap_read_race", test_cap_read_race())
`SID_TEST("cap_park", test_cap_park())
`SID_TEST("cap_reset_core", test_cap_reset_core())
`SID_TEST("cap_reset_host", test_cap_reset_host())
