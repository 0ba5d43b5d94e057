rtl/dp/sid_dp_pkg.sv
rtl/dp/sid_dp_adder.sv
rtl/dp/sid_dp_seed.sv
rtl/dp/sid_dp_norm.sv
rtl/dp/sid_dp_rom.sv
rtl/dp/sid_dp_obs_rom.sv
rtl/dp/sid_dp_mul.sv
rtl/dp/sid_dp_alu.sv
rtl/dp/sid_dp_bank.sv
rtl/dp/sid_dp_obs.sv
rtl/dp/sid_dp.sv
