-f rtl/common/sid_common.f
-f rtl/dp/sid_dp.f
-f rtl/dp/sid_dp_sva.f
dv/model/sid_ref_pkg.sv
dv/model/sid_obs_ref_pkg.sv
+incdir+dv/dp
dv/dp/tb_dp_pkg.sv
dv/dp/tb_dp.sv
