module sid_resolver_model #(
    parameter real CLOCK_FREQUENCY = 400.0e6
) (
    input logic clk_i,
    input logic exc_i,
    input logic exc_en_i,
    input var real angle_i,
    input logic sd_clk_sin_i,
    input logic sd_clk_cos_i,
    output logic sd_data_sin_o,
    output logic sd_data_cos_o,
    output logic sd_clk_ret_sin_o,
    output logic sd_clk_ret_cos_o
);
  timeunit 1ns; timeprecision 1ps;

  localparam real PI = 3.14159265358979323846;
  localparam int DELAY_LINE = 8192;

  // board and resolver, set by the tests before the resolver is turned on
  bit active = 1'b0;
  real filter_frequency = 150.0e3;
  real filter_damping = 0.7071;
  real ratio = 0.5;
  int phase_cycles = 0;
  int pole_pairs = 1;
  real offset = 0.0;
  real bias = 0.0;
  real open_level = 0.9;

  // faults
  bit open_sin = 1'b0;
  bit open_cos = 1'b0;
  bit exc_lost = 1'b0;

  // reconstruction filter, a bilinear second-order low-pass at the clock rate
  real b0;
  real b1;
  real b2;
  real a1;
  real a2;
  real x1 = 0.0;
  real x2 = 0.0;
  real y1 = 0.0;
  real y2 = 0.0;
  real carrier_line[DELAY_LINE];
  int line_index = 0;

  real carrier = 0.0;
  real sin_level = 0.0;
  real cos_level = 0.0;

  function automatic void design_filter();
    real k;
    real q;
    real norm;
    k = $tan(PI * filter_frequency / CLOCK_FREQUENCY);
    q = 1.0 / (2.0 * filter_damping);
    norm = 1.0 / (1.0 + k / q + k * k);
    b0 = k * k * norm;
    b1 = 2.0 * b0;
    b2 = b0;
    a1 = 2.0 * (k * k - 1.0) * norm;
    a2 = (1.0 - k / q + k * k) * norm;
  endfunction

  // gain and phase lag in cycles of the filter at a frequency, from its coefficients
  function automatic void filter_response(input real frequency, output real gain,
                                          output real lag_cycles);
    real w;
    real num_re;
    real num_im;
    real den_re;
    real den_im;
    real phase;
    w = 2.0 * PI * frequency / CLOCK_FREQUENCY;
    num_re = b0 + b1 * $cos(w) + b2 * $cos(2.0 * w);
    num_im = -b1 * $sin(w) - b2 * $sin(2.0 * w);
    den_re = 1.0 + a1 * $cos(w) + a2 * $cos(2.0 * w);
    den_im = -a1 * $sin(w) - a2 * $sin(2.0 * w);
    gain = $sqrt((num_re * num_re + num_im * num_im) / (den_re * den_re + den_im * den_im));
    phase = $atan2(num_im, num_re) - $atan2(den_im, den_re);
    while (phase > 0.0) phase -= 2.0 * PI;
    while (phase <= -2.0 * PI) phase += 2.0 * PI;
    lag_cycles = -phase / w;
  endfunction

  // resolver angle in turns, unwrapped
  function automatic real turns();
    return angle_i * real'(pole_pairs) + offset;
  endfunction

  task automatic clear();
    x1 = 0.0;
    x2 = 0.0;
    y1 = 0.0;
    y2 = 0.0;
    foreach (carrier_line[i]) carrier_line[i] = 0.0;
    line_index = 0;
    carrier = 0.0;
    sin_level = 0.0;
    cos_level = 0.0;
    open_sin = 1'b0;
    open_cos = 1'b0;
    exc_lost = 1'b0;
    u_sin.set_force(-1);
    u_cos.set_force(-1);
    u_sin.clear_state();
    u_cos.clear_state();
  endtask

  // winding 0 sine, 1 cosine; value -1 releases the bit
  task automatic stick(input int winding, input int value);
    if (winding == 0) u_sin.set_force(value);
    else u_cos.set_force(value);
  endtask

  task automatic open(input int winding, input bit state);
    if (winding == 0) open_sin = state;
    else open_cos = state;
  endtask

  initial design_filter();

  // The excitation pin and the rotor angle change at the rising edge, and the modulators
  // read the levels at a rising edge, so the levels are formed at the falling edge.
  always @(negedge clk_i) begin
    real drive;
    real filtered;
    real theta;
    if (active) begin
      drive = 0.0;
      if (exc_en_i === 1'b1 && !exc_lost) drive = exc_i === 1'b1 ? 1.0 : -1.0;
      filtered = b0 * drive + b1 * x1 + b2 * x2 - a1 * y1 - a2 * y2;
      x2 = x1;
      x1 = drive;
      y2 = y1;
      y1 = filtered;
      carrier_line[line_index] = filtered;
      carrier = carrier_line[(line_index-phase_cycles+DELAY_LINE)%DELAY_LINE];
      line_index = (line_index + 1) % DELAY_LINE;

      theta = 2.0 * PI * turns();
      sin_level = open_sin ? open_level : bias + ratio * carrier * $sin(theta);
      cos_level = open_cos ? open_level : bias + ratio * carrier * $cos(theta);
    end
  end

  sid_sdm_mod_bfm #(
      .RETURN_ENABLE  (1'b1),
      .LEVEL_FROM_PORT(1'b1)
  ) u_sin (
      .sd_clk_i(sd_clk_sin_i),
      .level_i(sin_level),
      .sd_data_o(sd_data_sin_o),
      .sd_clk_ret_o(sd_clk_ret_sin_o)
  );

  sid_sdm_mod_bfm #(
      .RETURN_ENABLE  (1'b1),
      .LEVEL_FROM_PORT(1'b1)
  ) u_cos (
      .sd_clk_i(sd_clk_cos_i),
      .level_i(cos_level),
      .sd_data_o(sd_data_cos_o),
      .sd_clk_ret_o(sd_clk_ret_cos_o)
  );

endmodule
