rtl/dp/sid_dp_checker.sv
rtl/dp/sid_dp_bind.sv
