rtl/pm/sid_pm_checker.sv
rtl/pm/sid_pm_bind.sv
