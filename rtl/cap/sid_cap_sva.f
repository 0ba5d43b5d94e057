rtl/cap/sid_cap_checker.sv
rtl/cap/sid_cap_bind.sv
