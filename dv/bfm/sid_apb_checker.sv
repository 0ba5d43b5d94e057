module sid_apb_checker #(
    parameter int ADDR_W   = 14,
    parameter int MAX_WAIT = 64
) (
    input logic clk_i,
    input logic presetn_i,
    input logic [ADDR_W-1:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    input logic [31:0] prdata_i,
    input logic pready_i,
    input logic pslverr_i
);
  timeunit 1ns; timeprecision 1ps;


  logic setup;
  logic access;
  logic stalled;
  logic done;
  int   wait_count;
  int   failures = 0;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign stalled = access && !pready_i;
  assign done = access && pready_i;

  always_ff @(posedge clk_i) begin
    if (!presetn_i || !stalled) begin
      wait_count <= 0;
    end else begin
      wait_count <= wait_count + 1;
    end
  end

  // requester rules
  enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!presetn_i) penable_i |-> psel_i)
  else begin
    failures++;
    $error("apb protocol: enable_needs_select");
  end

  setup_one_cycle :
  assert property (@(posedge clk_i) disable iff (!presetn_i) setup |=> access)
  else begin
    failures++;
    $error("apb protocol: setup_one_cycle");
  end

  stable_while_waiting :
  assert property (@(posedge clk_i) disable iff (!presetn_i) stalled |=> access && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ) && $stable(
      pprot_i
  ))
  else begin
    failures++;
    $error("apb protocol: stable_while_waiting");
  end

  enable_drops_after_done :
  assert property (@(posedge clk_i) disable iff (!presetn_i) done |=> !penable_i)
  else begin
    failures++;
    $error("apb protocol: enable_drops_after_done");
  end

  no_strobe_on_read :
  assert property (@(posedge clk_i) disable iff (!presetn_i) psel_i && !pwrite_i |-> pstrb_i == 4'h0)
  else begin
    failures++;
    $error("apb protocol: no_strobe_on_read");
  end

  select_known :
  assert property (@(posedge clk_i) disable iff (!presetn_i) !$isunknown({psel_i, penable_i}))
  else begin
    failures++;
    $error("apb protocol: select_known");
  end

  request_known :
  assert property (@(posedge clk_i) disable iff (!presetn_i) psel_i |-> !$isunknown(
      {paddr_i, pwrite_i, pstrb_i, pprot_i}
  ))
  else begin
    failures++;
    $error("apb protocol: request_known");
  end

  // completer rules
  ready_known :
  assert property (@(posedge clk_i) disable iff (!presetn_i) access |-> !$isunknown(pready_i))
  else begin
    failures++;
    $error("apb protocol: ready_known");
  end

  response_known :
  assert property (@(posedge clk_i) disable iff (!presetn_i) done |-> !$isunknown(pslverr_i))
  else begin
    failures++;
    $error("apb protocol: response_known");
  end

  read_data_known :
  assert property (@(posedge clk_i) disable iff (!presetn_i)
      done && !pwrite_i && !pslverr_i |-> !$isunknown(
      prdata_i
  ))
  else begin
    failures++;
    $error("apb protocol: read_data_known");
  end

  bounded_wait :
  assert property (@(posedge clk_i) disable iff (!presetn_i) wait_count < MAX_WAIT)
  else begin
    failures++;
    $error("apb protocol: bounded_wait");
  end

  // coverage of the sequences the tests must reach
  cover_wait_state :
  cover property (@(posedge clk_i) disable iff (!presetn_i) stalled ##1 done);

  cover_back_to_back :
  cover property (@(posedge clk_i) disable iff (!presetn_i) done ##1 setup);

  cover_error :
  cover property (@(posedge clk_i) disable iff (!presetn_i) done && pslverr_i);

endmodule
