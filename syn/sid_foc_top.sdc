# 400 MHz core clock
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets are taken from a virtual clock of the same period, so that they count from the
# registers' clock and the inputs gain nothing from the depth of the clock tree.
create_clock -name clk_io -period $clock_period
set_clock_uncertainty 50 [get_clocks clk_io]

# port groups
set host_inputs [get_ports {rst_ni presetn_i paddr_i* psel_i penable_i pwrite_i pwdata_i* pstrb_i* pprot_i*}]
set pin_inputs [get_ports {sd_clk_ret_i* sd_data_i* enc_a_i* enc_b_i* enc_z_i* hall_i* drv_fault_ni*}]

# the resets and the APB bus come from registers of the same clock in the surrounding chip
set_input_delay -clock clk_io -max 1000 $host_inputs
set_input_delay -clock clk_io -min 100 $host_inputs

# modulator, encoder, Hall and driver fault pins go through two-flop synchronizers, so only the
# first flop sees them and the budget is the same as for the bus
set_input_delay -clock clk_io -max 1000 $pin_inputs
set_input_delay -clock clk_io -min 100 $pin_inputs

# outputs: registered at the block boundary or one level of logic after a register
set_output_delay -clock clk_io -max 1000 [all_outputs]
set_output_delay -clock clk_io -min 100 [all_outputs]

# port drive and load (fF)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2 [all_outputs]

# the synchronous resets and the job fields fan out widely, so they are buffered from synthesis on
set_max_fanout 20 [current_design]
