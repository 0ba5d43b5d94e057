rtl/pwm/sid_pwm_checker.sv
rtl/pwm/sid_pwm_bind.sv
