rtl/angle/sid_angle_multiplier.sv
rtl/angle/sid_angle_filter.sv
rtl/angle/sid_angle_divider.sv
rtl/angle/sid_angle_index.sv
rtl/angle/sid_angle_axis.sv
rtl/angle/sid_angle_resolver.sv
rtl/angle/sid_angle_limit.sv
rtl/angle/sid_angle_sensorless.sv
rtl/angle/sid_angle_request.sv
rtl/angle/sid_angle.sv
rtl/angle/sid_cordic.sv
