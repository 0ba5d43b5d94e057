--timescale 1ns/1ps
-f rtl/common/sid_common.f
-f rtl/host/sid_host.f
dv/bfm/sid_apb_master.sv
dv/unit/host/tb_host.sv
