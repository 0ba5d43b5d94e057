+incdir+dv/unit/common
-f rtl/common/sid_common.f
-f rtl/cap/sid_cap.f
-f rtl/cap/sid_cap_sva.f
dv/unit/common/sid_cap_bench.sv
dv/unit/cap/tb_cap.sv
