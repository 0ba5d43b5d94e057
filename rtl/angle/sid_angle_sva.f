rtl/angle/sid_angle_checker.sv
rtl/angle/sid_angle_axis_checker.sv
rtl/angle/sid_angle_resolver_checker.sv
rtl/angle/sid_angle_sensorless_checker.sv
rtl/angle/sid_cordic_checker.sv
rtl/angle/sid_angle_bind.sv
