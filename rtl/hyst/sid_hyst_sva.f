rtl/hyst/sid_hyst_checker.sv
rtl/hyst/sid_hyst_bind.sv
