--timescale 1ns/1ps
+incdir+dv/unit/angle
-f rtl/common/sid_common.f
-f rtl/angle/sid_angle.f
-f rtl/angle/sid_angle_sva.f
dv/unit/angle/tb_angle.sv
