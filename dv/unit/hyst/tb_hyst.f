--timescale 1ns/1ps
+incdir+dv/unit/hyst
-f rtl/common/sid_common.f
-f rtl/hyst/sid_hyst.f
-f rtl/hyst/sid_hyst_sva.f
dv/model/sid_hyst_model_pkg.sv
dv/unit/hyst/tb_hyst.sv
