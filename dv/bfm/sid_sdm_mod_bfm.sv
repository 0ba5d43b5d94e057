//   sd_clk_i      modulator clock from the bank (sd_clk_o)
//   level_i       input level, -1.0 to +1.0 (bit density (1 + level) / 2)
//   sd_data_o     bit stream, changes data_delay_ns after each rising edge
//   driven_count  bits driven on sd_data_o so far (the pin holds bit driven_count - 1)
//   sd_clk_ret_o  sd_clk_i delayed by return_delay_ns while return_on is set
//   LEVEL_FROM_PORT = 0 takes the level from set_level() instead of level_i
module sid_sdm_mod_bfm #(
    parameter real DATA_DELAY_NS   = 4.0,
    parameter real RETURN_DELAY_NS = 3.0,
    parameter bit  RETURN_ENABLE   = 1'b0,
    parameter bit  LEVEL_FROM_PORT = 1'b0
) (
    input logic sd_clk_i,
    input var real level_i,
    output logic sd_data_o,
    output logic sd_clk_ret_o
);
  timeunit 1ns; timeprecision 1ps;

  real level = 0.0;
  real data_delay_ns = DATA_DELAY_NS;
  real return_delay_ns = RETURN_DELAY_NS;
  bit return_on = RETURN_ENABLE;

  // forced output: -1 modulates, 0 or 1 holds the bit
  int forced = -1;

  // loop state
  real integ1 = 0.0;
  real integ2 = 0.0;
  bit bit_q = 1'b0;

  // bits produced, and the recording
  longint unsigned bit_count = 0;
  longint unsigned driven_count = 0;
  int record_fd = 0;

  task automatic set_level(input real value);
    level = value;
  endtask

  task automatic set_force(input int value);
    forced = value;
  endtask

  task automatic set_data_delay(input real delay_ns);
    data_delay_ns = delay_ns;
  endtask

  task automatic set_return(input bit on, input real delay_ns);
    return_on = on;
    return_delay_ns = delay_ns;
  endtask

  task automatic clear_state();
    integ1 = 0.0;
    integ2 = 0.0;
    bit_q  = 1'b0;
  endtask

  // one bit, as 0 or 1, per line; opened before the first edge, line k holds bit k
  task automatic record_open(input string path);
    if (record_fd != 0) $fclose(record_fd);
    record_fd = $fopen(path, "w");
    if (record_fd == 0) $error("sid_sdm_mod_bfm: cannot open %s", path);
  endtask

  task automatic record_close();
    if (record_fd != 0) $fclose(record_fd);
    record_fd = 0;
  endtask

  // Boser-Wooley loop: delaying integrators with gains of one half
  function automatic bit modulate(input real input_level);
    real feedback;
    real clipped;
    bit  result;
    clipped  = input_level > 1.0 ? 1.0 : input_level < -1.0 ? -1.0 : input_level;
    result   = integ2 >= 0.0;
    feedback = result ? 1.0 : -1.0;
    integ2   = integ2 + 0.5 * (integ1 - feedback);
    integ1   = integ1 + 0.5 * (clipped - feedback);
    return result;
  endfunction

  // bit stream
  initial begin
    sd_data_o = 1'b0;
    forever begin
      @(posedge sd_clk_i);
      if (LEVEL_FROM_PORT) level = level_i;
      if (forced >= 0) bit_q = forced[0];
      else bit_q = modulate(level);
      if (record_fd != 0) $fdisplay(record_fd, "%0d", bit_q);
      bit_count++;
      sd_data_o <= #(data_delay_ns) bit_q;
      driven_count <= #(data_delay_ns) bit_count;
    end
  end

  // returned clock, transport delay
  initial begin
    sd_clk_ret_o = 1'b0;
    forever begin
      @(sd_clk_i or return_on);
      sd_clk_ret_o <= #(return_delay_ns) sd_clk_i & return_on;
    end
  end

endmodule
