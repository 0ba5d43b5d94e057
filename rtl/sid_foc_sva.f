-f rtl/sdm/sid_sdm_sva.f
-f rtl/angle/sid_angle_sva.f
-f rtl/sched/sid_sched_sva.f
-f rtl/dp/sid_dp_sva.f
-f rtl/pwm/sid_pwm_sva.f
-f rtl/hyst/sid_hyst_sva.f
-f rtl/prot/sid_prot_sva.f
-f rtl/pm/sid_pm_sva.f
-f rtl/cap/sid_cap_sva.f
-f rtl/host/sid_host_sva.f
-f rtl/rdc/sid_rdc_sva.f
