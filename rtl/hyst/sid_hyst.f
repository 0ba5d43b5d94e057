rtl/hyst/sid_hyst_limit.sv
rtl/hyst/sid_hyst.sv
