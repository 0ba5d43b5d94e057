module sid_cap_checker
  import sid_pkg::*;
#(
    parameter int SLOT_W = CAP_SLOT_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic arm,
    input logic rec_valid,
    input logic [CAP_RECORD_W-1:0] rec_data,
    input logic accept,
    input logic parked,
    input sid_cap_state_e state,
    input logic [SLOT_W-1:0] wptr,
    input logic write,
    input logic [SLOT_W-1:0] write_slot,
    input logic ram_ce,
    input logic ram_we,
    input logic [SLOT_W-1:0] ram_addr,
    input logic [CAP_RECORD_W-1:0] ram_wdata,
    input logic ram_read,
    input logic bus_read,
    input logic bus_busy,
    input logic read_pending,
    input logic [SLOT_W-1:0] read_slot,
    input logic read_ok,
    input logic done,
    input logic cap_busy,
    input logic en_cap
);

  // records and host requests
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid |=> !rec_valid)
  else $error("records in consecutive cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni) parked |-> !rec_valid)
  else $error("record while parked");

  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_read |-> !bus_busy)
  else $error("window read requested while one is in flight");

  // write priority
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write |-> ram_ce && ram_we && ram_addr == write_slot && !ram_read)
  else $error("record write not performed in its cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_read |-> !ram_we)
  else $error("host read in a write cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_ce && ram_we |-> write)
  else $error("memory written without a record");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_read |-> ram_addr == read_slot)
  else $error("host read from another slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_pending && !write && !read_ok |-> !ram_ce)
  else $error("refused window read accessed the memory");

  // bounded wait: served in the next cycle, or one later after a record write
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_read |=> read_pending)
  else $error("window read not taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending && !write |=> done)
  else $error("window read not served");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_pending && write |=> read_pending && !write)
  else $error("window read delayed by more than one record write");

  // ring pointer
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> write && write_slot == $past(
      wptr
  ) && wptr == $past(
      wptr
  ) + 1'b1)
  else $error("ring pointer does not follow the record");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !accept && !arm |=> wptr == $past(wptr))
  else $error("ring pointer moved without a record");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !accept |=> !write)
  else $error("record written twice or without being taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> ram_wdata == $past(rec_data))
  else $error("record changed before its write");

  // frozen and idle rings take no record
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state == CAP_FROZEN || state == CAP_IDLE |-> !accept)
  else $error("record taken by a stopped ring");

  assert property (@(posedge clk_i) disable iff (!rst_ni) state == CAP_FROZEN && !arm |=> state == CAP_FROZEN)
  else $error("frozen ring left without arm");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state == CAP_FROZEN |=> state != CAP_FROZEN || !(ram_ce && ram_we))
  else $error("frozen ring written");

  // the gated clock is requested for, and runs in, every cycle with a memory access
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_busy && !parked |=> !ram_ce || en_cap)
  else $error("capture clock request not followed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !cap_busy || parked |=> !ram_ce)
  else $error("memory access without a clock request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_ce |-> en_cap)
  else $error("memory access without capture clock");

endmodule
