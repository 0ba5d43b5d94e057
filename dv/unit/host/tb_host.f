--timescale 1ns/1ps
+incdir+dv/unit/host
-f rtl/common/sid_common.f
-f rtl/host/sid_host.f
-f rtl/host/sid_host_sva.f
dv/bfm/sid_apb_master.sv
dv/unit/host/tb_host.sv
