module tb_rdc_arith;
  import sid_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int CORDIC_CYCLES = 22;
  localparam int MUL_LATENCY = 2;
  localparam real TURN = 4294967296.0;
  localparam real PSI_LIMIT = TURN / 524288.0;
  localparam real MAG_FLOOR = 4096.0;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
    @(negedge clk);
  endtask

  // units under test, inputs driven on the falling edge
  logic load;
  sid_sample_t sin_in;
  sid_sample_t cos_in;
  logic negate;
  sid_angle_t psi;
  logic [SAMPLE_W+1:0] length;
  logic [15:0] inv_gain;

  sid_rdc_cordic u_cordic (
      .clk_i(clk),
      .rst_ni(rst_n),
      .load_i(load),
      .sin_i(sin_in),
      .cos_i(cos_in),
      .negate_i(negate),
      .psi_o(psi),
      .length_o(length),
      .inv_gain_o(inv_gain)
  );

  logic signed [31:0] mul_a;
  logic [15:0] mul_b;
  logic signed [47:0] product;

  sid_rdc_mul u_mul (
      .clk_i(clk),
      .rst_ni(rst_n),
      .a_i(mul_a),
      .b_i(mul_b),
      .product_o(product)
  );

  // multiplier: a new pair every cycle against the exact product two clock edges later
  longint mul_checks;

  function automatic logic signed [31:0] pick_a();
    case ($urandom_range(
        0, 7
    ))
      0: return 32'sh8000_0000;
      1: return 32'sh7FFF_FFFF;
      2: return -32'sd1;
      3: return 32'sd0;
      4: return 32'($urandom_range(0, 65535));
      default: return $urandom;
    endcase
  endfunction

  function automatic logic [15:0] pick_b();
    case ($urandom_range(
        0, 7
    ))
      0: return 16'hFFFF;
      1: return 16'h0000;
      2: return 16'h8000;
      3: return 16'h0001;
      default: return 16'($urandom);
    endcase
  endfunction

  task automatic test_mul(input int count);
    longint expected[$];
    for (int n = 0; n < count + MUL_LATENCY - 1; n++) begin
      if (n < count) begin
        mul_a = pick_a();
        mul_b = pick_b();
        expected.push_back(longint'(mul_a) * longint'({1'b0, mul_b}));
      end
      @(posedge clk);
      @(negedge clk);
      if (n >= MUL_LATENCY - 1) begin
        longint want;
        want = expected.pop_front();
        mul_checks++;
        if (longint'(product) != want) begin
          fail($sformatf("product %0d, expected %0d", longint'(product), want));
        end
      end
    end
  endtask

  // vectoring: psi = atan2(S, C) within 2^-19 turn for M >= 2^12 and the gain-corrected length
  // within 2^-12 of M plus 4, S and C being the samples negated at a negative peak
  longint cordic_checks;
  real psi_err_max;
  real mag_err_max;

  task automatic vector(input sid_sample_t sin_value, input sid_sample_t cos_value,
                        input logic negative);
    real s;
    real c;
    real m;
    real want;
    real err;
    real mag;
    sin_in = sin_value;
    cos_in = cos_value;
    negate = negative;
    load   = 1'b1;
    wait_cycles(1);
    load   = 1'b0;
    sin_in = '0;
    cos_in = '0;
    wait_cycles(CORDIC_CYCLES);

    s = negative ? -real'(sin_value) : real'(sin_value);
    c = negative ? -real'(cos_value) : real'(cos_value);
    m = $sqrt(s * s + c * c);
    cordic_checks++;

    if (m >= MAG_FLOOR) begin
      want = $atan2(s, c) / (2.0 * 3.14159265358979323846) * TURN;
      if (want < 0.0) want += TURN;
      err = real'(psi) - want;
      if (err > TURN / 2.0) err -= TURN;
      if (err < -TURN / 2.0) err += TURN;
      if (err < 0.0) err = -err;
      if (err > psi_err_max) psi_err_max = err;
      if (err > PSI_LIMIT) begin
        fail(
            $sformatf(
            "S %0.0f C %0.0f: psi 0x%08h, off by %0.1f LSB (limit %0.1f)", s, c, psi, err, PSI_LIMIT
            ));
      end
    end

    mag = real'((longint'(length) * longint'(inv_gain)) >>> 16);
    err = mag - m;
    if (err < 0.0) err = -err;
    if (err > mag_err_max) mag_err_max = err;
    if (err > m / 4096.0 + 4.0) begin
      fail($sformatf("S %0.0f C %0.0f: magnitude %0.0f, expected %0.1f", s, c, mag, m));
    end
  endtask

  function automatic sid_sample_t pick_sample();
    case ($urandom_range(
        0, 9
    ))
      0: return '0;
      1: return sid_sample_t'(1 <<< (SAMPLE_W - 1));
      2: return sid_sample_t'((1 <<< (SAMPLE_W - 1)) - 1);
      3: return sid_sample_t'(int'($urandom_range(0, 8192)) - 4096);
      default: return sid_sample_t'($urandom);
    endcase
  endfunction

  task automatic test_cordic(input int count);
    sid_sample_t corner[5];
    corner = '{
        '0,
        sid_sample_t'(1 <<< (SAMPLE_W - 1)),
        sid_sample_t'((1 <<< (SAMPLE_W - 1)) - 1),
        sid_sample_t'(4096),
        sid_sample_t'(-4096)
    };

    // axes, diagonals and full scale in both peak signs
    foreach (corner[i]) begin
      foreach (corner[j]) begin
        vector(corner[i], corner[j], 1'b0);
        vector(corner[i], corner[j], 1'b1);
      end
    end

    for (int n = 0; n < count; n++) begin
      vector(pick_sample(), pick_sample(), 1'($urandom_range(0, 1)));
    end

    // a load in the middle of a run starts over
    sin_in = sid_sample_t'(100000);
    cos_in = sid_sample_t'(-300000);
    load   = 1'b1;
    wait_cycles(1);
    load = 1'b0;
    wait_cycles(7);
    vector(sid_sample_t'(-250000), sid_sample_t'(50000), 1'b0);
  endtask

  initial begin
    string test;
    int seed;
    errors = 0;
    cycle = 0;
    mul_checks = 0;
    cordic_checks = 0;
    psi_err_max = 0.0;
    mag_err_max = 0.0;
    if (!$value$plusargs("test=%s", test)) test = "rdc_arith_mul";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n  = 1'b0;
    load   = 1'b0;
    sin_in = '0;
    cos_in = '0;
    negate = 1'b0;
    mul_a  = '0;
    mul_b  = '0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(1);

    case (test)
      "rdc_arith_mul": begin
        test_mul(200000);
        $display("%s: %0d products checked", test, mul_checks);
      end
      "rdc_arith_cordic": begin
        test_cordic(20000);
        $display("%s: %0d vectors, largest psi error %0.1f LSB of 2^-32 turn (limit %0.1f)", test,
                 cordic_checks, psi_err_max, PSI_LIMIT);
        $display("%s: largest magnitude error %0.2f", test, mag_err_max);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (errors == 0) begin
      $display("TEST PASSED tb_rdc_arith %s", test);
    end else begin
      $display("TEST FAILED tb_rdc_arith %s (%0d errors)", test, errors);
      $error("tb_rdc_arith failed");
    end
    $finish;
  end

  initial begin
    wait (cycle >= WATCHDOG_CYCLES);
    $display("TEST FAILED tb_rdc_arith (watchdog at cycle %0d)", cycle);
    $error("watchdog");
    $finish;
  end

endmodule
