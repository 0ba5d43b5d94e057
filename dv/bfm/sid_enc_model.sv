module sid_enc_model (
    input logic clk_i,
    input var real angle_i,
    output logic a_o,
    output logic b_o,
    output logic z_o,
    output logic [2:0] hall_o
);
  timeunit 1ns; timeprecision 1ps;


  // settings, changed by the tests between runs
  int counts_per_rev = 4096;
  int pole_pairs = 4;
  real hall_offset = 0.0;
  bit index_enable = 1'b1;

  // Hall code per 60 degree sector of the electrical turn, bit 0 = hall A
  logic [2:0] hall_table[6] = '{3'b001, 3'b011, 3'b010, 3'b110, 3'b100, 3'b101};

  // injected faults
  longint count_offset = 0;
  logic [5:0] glitch_mask = '0;
  logic hall_forced = 1'b0;
  logic [2:0] hall_force_code = 3'b000;

  longint count;
  longint position;
  int sector;
  real electrical;

  function automatic longint floor_to_long(input real value);
    longint truncated;
    truncated = longint'(value);
    if (real'(truncated) > value) begin
      truncated = truncated - 1;
    end
    return truncated;
  endfunction

  function automatic longint wrap(input longint value, input longint modulus);
    longint rest;
    rest = value % modulus;
    if (rest < 0) begin
      rest = rest + modulus;
    end
    return rest;
  endfunction

  always @(posedge clk_i) begin
    logic a;
    logic b;
    logic z;
    logic [2:0] hall;

    // quadrature state from the count, A leads B for a rising angle
    count = floor_to_long(angle_i * real'(counts_per_rev)) + count_offset;
    position = wrap(count, longint'(counts_per_rev));
    case (wrap(
        count, 4
    ))
      0: {a, b} = 2'b00;
      1: {a, b} = 2'b10;
      2: {a, b} = 2'b11;
      default: {a, b} = 2'b01;
    endcase
    z = index_enable && (position == 0);

    // Hall sector from the electrical angle
    electrical = angle_i * real'(pole_pairs) + hall_offset;
    electrical = electrical - real'(floor_to_long(electrical));
    sector = int'(floor_to_long(electrical * 6.0));
    if (sector > 5) begin
      sector = 5;
    end
    hall = hall_forced ? hall_force_code : hall_table[sector];

    a_o <= a ^ glitch_mask[0];
    b_o <= b ^ glitch_mask[1];
    z_o <= z ^ glitch_mask[2];
    hall_o <= hall ^ glitch_mask[5:3];
  end

  // invert one line (0 A, 1 B, 2 Z, 3..5 Hall) for a number of cycles
  // Changes move 1 ps past a rising edge, where the sampling above would race them.
  task automatic settle();
    if (clk_i !== 1'b0) #(1ps);
  endtask

  task automatic glitch(input int line, input int cycles);
    settle();
    glitch_mask[line] = 1'b1;
    repeat (cycles) @(posedge clk_i);
    settle();
    glitch_mask[line] = 1'b0;
  endtask

  // shift the count; two counts at once is an illegal A and B transition
  task automatic jump(input int counts);
    settle();
    count_offset = count_offset + longint'(counts);
  endtask

  task automatic hall_force(input logic [2:0] code, input int cycles);
    settle();
    hall_force_code = code;
    hall_forced = 1'b1;
    repeat (cycles) @(posedge clk_i);
    settle();
    hall_forced = 1'b0;
  endtask

endmodule
