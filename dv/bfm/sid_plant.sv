module sid_plant #(
    parameter real CLOCK_PERIOD = 2.5e-9
) (
    input logic clk_i,
    input logic [5:0] gate_i,
    output real ch0_o,
    output real ch1_o,
    output real ch2_o,
    output real ch3_o,
    output real angle_o
);
  timeunit 1ns; timeprecision 1ps;


  localparam real PI = 3.14159265358979323846;
  localparam real SQRT3 = 1.73205080756887729353;

  // machine and inverter, SI units, changed by the tests before a run
  real resistance = 0.05;
  real inductance_d = 100.0e-6;
  real inductance_q = 120.0e-6;
  real flux = 5.0e-3;
  int pole_pairs = 4;
  real vdc_source = 48.0;
  real vdc_resistance = 0.0;

  // mechanics: fixed speed, or inertia and friction with a load torque
  bit fixed_speed = 1'b1;
  real inertia = 1.0e-5;
  real friction = 1.0e-5;
  real load_torque = 0.0;

  // channel full scale: the modulator input is the value over full scale
  real current_full_scale = 40.0;
  real vdc_full_scale = 80.0;

  // state
  real i_d = 0.0;
  real i_q = 0.0;
  real speed = 0.0;
  real angle = 0.0;
  real v_d;
  real v_q;
  real v_dc;
  real i_a;
  real i_b;
  real i_c;
  real pole[3];
  bit frozen = 1'b0;

  function automatic real clip(input real value);
    if (value > 1.0) return 1.0;
    if (value < -1.0) return -1.0;
    return value;
  endfunction

  // speed in electrical turns per second
  task automatic set_speed_electrical(input real turns_per_second);
    speed = turns_per_second / real'(pole_pairs);
  endtask

  task automatic set_state(input real d, input real q, input real mech_angle);
    i_d   = d;
    i_q   = q;
    angle = mech_angle;
  endtask

  function automatic real electrical_angle();
    real turns;
    turns = angle * real'(pole_pairs);
    return turns - $floor(turns);
  endfunction

  always @(posedge clk_i) begin
    real theta;
    real cos_t;
    real sin_t;
    real i_alpha;
    real i_beta;
    real current  [3];
    real v_common;
    real v_alpha;
    real v_beta;
    real omega_e;
    real d_dot;
    real q_dot;
    real torque;
    real i_dc;
    bit  all_open;

    theta = 2.0 * PI * electrical_angle();
    cos_t = $cos(theta);
    sin_t = $sin(theta);
    i_alpha = i_d * cos_t - i_q * sin_t;
    i_beta = i_d * sin_t + i_q * cos_t;
    current[0] = i_alpha;
    current[1] = -0.5 * i_alpha + 0.5 * SQRT3 * i_beta;
    current[2] = -0.5 * i_alpha - 0.5 * SQRT3 * i_beta;

    // DC link
    i_dc = 0.0;
    for (int leg = 0; leg < 3; leg++) begin
      if (gate_i[2*leg] === 1'b1) i_dc += current[leg];
    end
    v_dc = vdc_source - vdc_resistance * i_dc;

    // pole voltages; with both switches off the diode of the current sign conducts
    all_open = 1'b1;
    for (int leg = 0; leg < 3; leg++) begin
      if (gate_i[2*leg] === 1'b1 && gate_i[2*leg+1] !== 1'b1) begin
        pole[leg] = v_dc;
        all_open  = 1'b0;
      end else if (gate_i[2*leg+1] === 1'b1 && gate_i[2*leg] !== 1'b1) begin
        pole[leg] = 0.0;
        all_open  = 1'b0;
      end else if (current[leg] > 1.0e-3) begin
        pole[leg] = 0.0;
      end else if (current[leg] < -1.0e-3) begin
        pole[leg] = v_dc;
      end else begin
        pole[leg] = 0.5 * v_dc;
      end
    end

    v_common = (pole[0] + pole[1] + pole[2]) / 3.0;
    v_alpha = pole[0] - v_common;
    v_beta = (pole[1] - pole[2]) / SQRT3;
    v_d = v_alpha * cos_t + v_beta * sin_t;
    v_q = -v_alpha * sin_t + v_beta * cos_t;

    // electrical dynamics, forward Euler at the clock period
    omega_e = 2.0 * PI * speed * real'(pole_pairs);
    if (all_open && i_d * i_d + i_q * i_q < 1.0e-4) begin
      // open inverter with no current: the diodes block the back-EMF
      i_d = 0.0;
      i_q = 0.0;
    end else if (!frozen) begin
      d_dot = (v_d - resistance * i_d + omega_e * inductance_q * i_q) / inductance_d;
      q_dot = (v_q - resistance * i_q - omega_e * inductance_d * i_d - omega_e * flux)
          / inductance_q;
      i_d += d_dot * CLOCK_PERIOD;
      i_q += q_dot * CLOCK_PERIOD;
    end

    // mechanics, speed in mechanical turns per second
    if (!fixed_speed) begin
      torque = 1.5 * real'(pole_pairs) * (flux * i_q + (inductance_d - inductance_q) * i_d * i_q);
      speed += (torque - load_torque - friction * 2.0 * PI * speed) / inertia / (2.0 * PI)
          * CLOCK_PERIOD;
    end
    angle += speed * CLOCK_PERIOD;

    i_a = current[0];
    i_b = current[1];
    i_c = current[2];
    ch0_o = clip(i_a / current_full_scale);
    ch1_o = clip(i_b / current_full_scale);
    ch2_o = clip(i_c / current_full_scale);
    ch3_o = clip(v_dc / vdc_full_scale);
    // the encoder model samples the angle at this edge as well, so it takes the angle of the
    // step before, whichever of the two runs first
    angle_o <= angle;
  end

endmodule
