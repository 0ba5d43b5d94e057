-f rtl/common/sid_common.f
-f rtl/pwm/sid_pwm.f
-f rtl/pwm/sid_pwm_sva.f
dv/unit/pwm/tb_pwm.sv
