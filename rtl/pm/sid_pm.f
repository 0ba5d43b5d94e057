rtl/pm/sid_pm.sv
