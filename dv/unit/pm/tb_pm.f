-f rtl/common/sid_common.f
-f rtl/pm/sid_pm.f
-f rtl/pm/sid_pm_sva.f
dv/unit/pm/tb_pm.sv
