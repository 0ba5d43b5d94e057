-f rtl/common/sid_common.f
-f rtl/host/sid_host.f
-f rtl/pm/sid_pm.f
-f rtl/sdm/sid_sdm.f
-f rtl/angle/sid_angle.f
-f rtl/sched/sid_sched.f
-f rtl/dp/sid_dp.f
-f rtl/pwm/sid_pwm.f
-f rtl/hyst/sid_hyst.f
-f rtl/prot/sid_prot.f
-f rtl/cap/sid_cap.f
-f rtl/rdc/sid_rdc.f
rtl/top/sid_foc_top.sv
