module sid_apb_master #(
    parameter int ADDR_W   = 14,
    parameter int MAX_WAIT = 64
) (
    input logic clk_i,
    output logic [ADDR_W-1:0] paddr_o,
    output logic psel_o,
    output logic penable_o,
    output logic pwrite_o,
    output logic [31:0] pwdata_o,
    output logic [3:0] pstrb_o,
    output logic [2:0] pprot_o,
    input logic [31:0] prdata_i,
    input logic pready_i,
    input logic pslverr_i
);
  timeunit 1ns; timeprecision 1ps;

  // protection attribute of the following transfers
  logic [2:0] prot = 3'b000;

  // results of the last transfer
  int last_wait;
  int transfers;
  int errors;
  logic last_slverr;
  logic verbose = 1'b0;

  // the bus goes idle at the falling edge after a transfer unless another one starts
  bit idle_pending = 1'b1;

  initial begin
    last_wait = 0;
    transfers = 0;
    errors = 0;
    last_slverr = 1'b0;
  end

  always @(negedge clk_i) begin
    if (idle_pending) begin
      paddr_o = '0;
      psel_o = 1'b0;
      penable_o = 1'b0;
      pwrite_o = 1'b0;
      pwdata_o = '0;
      pstrb_o = 4'h0;
      pprot_o = 3'b000;
      idle_pending = 1'b0;
    end
  end

  // call right after a rising edge. The request is driven at the falling edge, so it
  // never races the completer's flops, and control returns right after the edge that
  // completes the access; a transfer called at once then follows back to back.
  task automatic transfer(input logic write, input logic [ADDR_W-1:0] addr,
                          input logic [31:0] wdata, input logic [3:0] strb,
                          output logic [31:0] rdata, output logic slverr);
    int waits;
    idle_pending = 1'b0;

    // setup phase
    @(negedge clk_i);
    paddr_o = addr;
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = write;
    pwdata_o = write ? wdata : 32'h0;
    pstrb_o = write ? strb : 4'h0;
    pprot_o = prot;
    @(posedge clk_i);

    // access phase
    @(negedge clk_i);
    penable_o = 1'b1;
    waits = 0;
    @(posedge clk_i);
    while (pready_i !== 1'b1) begin
      waits++;
      if (waits > MAX_WAIT) begin
        errors++;
        $error("apb: no PREADY within %0d cycles at 0x%04h", MAX_WAIT, addr);
        break;
      end
      @(posedge clk_i);
    end
    rdata = prdata_i;
    slverr = pslverr_i;
    last_wait = waits;
    last_slverr = slverr;
    transfers++;
    if (verbose) begin
      $display("%t apb %s 0x%04h %08h err %0b waits %0d", $realtime, write ? "wr" : "rd", addr,
               write ? wdata : rdata, slverr, waits);
    end
    idle_pending = 1'b1;
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic slverr;
    transfer(1'b1, addr, data, 4'hf, unused, slverr);
    if (slverr) begin
      errors++;
      $error("apb: write 0x%04h = %08h answered PSLVERR", addr, data);
    end
  endtask

  task automatic write_strb(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb);
    logic [31:0] unused;
    logic slverr;
    transfer(1'b1, addr, data, strb, unused, slverr);
    if (slverr) begin
      errors++;
      $error("apb: write 0x%04h = %08h strobe %b answered PSLVERR", addr, data, strb);
    end
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    logic slverr;
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr) begin
      errors++;
      $error("apb: read 0x%04h answered PSLVERR", addr);
    end
  endtask

  // raw variants return the error flag and never complain
  task automatic write_raw(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                           output logic slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, 4'hf, unused, slverr);
  endtask

  task automatic read_raw(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic slverr);
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  task automatic write_expect_error(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic slverr;
    transfer(1'b1, addr, data, 4'hf, unused, slverr);
    if (slverr !== 1'b1) begin
      errors++;
      $error("apb: write 0x%04h = %08h expected PSLVERR", addr, data);
    end
  endtask

  task automatic read_expect_error(input logic [ADDR_W-1:0] addr);
    logic [31:0] unused;
    logic slverr;
    transfer(1'b0, addr, 32'h0, 4'h0, unused, slverr);
    if (slverr !== 1'b1) begin
      errors++;
      $error("apb: read 0x%04h expected PSLVERR", addr);
    end
  endtask

  task automatic read_check(input logic [ADDR_W-1:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      errors++;
      $error("apb: read 0x%04h = %08h, expected %08h under mask %08h", addr, data, expected, mask);
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

endmodule
