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

  initial begin
    paddr_o = '0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    pwdata_o = '0;
    pstrb_o = 4'h0;
    pprot_o = 3'b000;
  end

  // The response is taken at the falling edge. The completer's outputs leave from flops that
  // change at the rising edge, and a read right at that edge would see either value depending on
  // the simulator's order.
  logic [31:0] prdata_seen;
  logic pready_seen;
  logic pslverr_seen;

  always @(negedge clk_i) begin
    prdata_seen <= prdata_i;
    pready_seen <= pready_i;
    pslverr_seen <= pslverr_i;
  end

  // The request changes a picosecond after a rising edge, when the completer has taken the
  // last one and before any monitor samples. Driven at the edge itself, two requests of one
  // edge (the idle bus and a back-to-back setup) were seen to land in either order.
  localparam realtime DRIVE_DELAY = 0.001;
  bit active = 1'b0;

  task automatic drive(input logic select, input logic enable, input logic write,
                       input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                       input logic [3:0] strb);
    paddr_o = addr;
    psel_o = select;
    penable_o = enable;
    pwrite_o = write;
    pwdata_o = write ? wdata : 32'h0;
    pstrb_o = write ? strb : 4'h0;
    pprot_o = select ? prot : 3'b000;
  endtask

  // the bus goes idle after a transfer unless another one starts at the same edge
  task automatic release_bus();
    active = 1'b0;
    fork
      begin
        #(DRIVE_DELAY);
        if (!active) drive(1'b0, 1'b0, 1'b0, '0, 32'h0, 4'h0);
      end
    join_none
  endtask

  // Call at a rising edge or in the high phase after it; from the low phase the request waits
  // for the next rising edge. Control returns at the edge that completes the access, and a
  // transfer called then follows back to back, its request overriding the idle bus.
  task automatic transfer(input logic write, input logic [ADDR_W-1:0] addr,
                          input logic [31:0] wdata, input logic [3:0] strb,
                          output logic [31:0] rdata, output logic slverr);
    int waits;
    if (clk_i !== 1'b1) @(posedge clk_i);
    active = 1'b1;

    // setup phase
    #(DRIVE_DELAY);
    drive(1'b1, 1'b0, write, addr, wdata, strb);
    @(posedge clk_i);

    // access phase
    #(DRIVE_DELAY);
    drive(1'b1, 1'b1, write, addr, wdata, strb);
    waits = 0;
    @(posedge clk_i);
    while (pready_seen !== 1'b1) begin
      waits++;
      if (waits > MAX_WAIT) begin
        errors++;
        $error("apb: no PREADY within %0d cycles at 0x%04h", MAX_WAIT, addr);
        break;
      end
      @(posedge clk_i);
    end
    rdata = prdata_seen;
    slverr = pslverr_seen;
    last_wait = waits;
    last_slverr = slverr;
    transfers++;
    if (verbose) begin
      $display("%t apb %s 0x%04h %08h err %0b waits %0d", $realtime, write ? "wr" : "rd", addr,
               write ? wdata : rdata, slverr, waits);
    end
    release_bus();
  endtask

  // a requester reset: the transfer is left after its setup and the given access cycles
  task automatic abandon(input logic write, input logic [ADDR_W-1:0] addr, input int access_cycles);
    if (clk_i !== 1'b1) @(posedge clk_i);
    active = 1'b1;
    #(DRIVE_DELAY);
    drive(1'b1, 1'b0, write, addr, 32'h0, 4'h0);
    @(posedge clk_i);
    #(DRIVE_DELAY);
    drive(1'b1, 1'b1, write, addr, 32'h0, 4'h0);
    repeat (access_cycles) @(posedge clk_i);
    release_bus();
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
