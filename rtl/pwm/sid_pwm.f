rtl/pwm/sid_pwm_ref.sv
rtl/pwm/sid_pwm_out.sv
rtl/pwm/sid_pwm_obs.sv
rtl/pwm/sid_pwm.sv
