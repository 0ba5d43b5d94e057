--timescale 1ns/1ps
-f rtl/common/sid_common.f
-f rtl/rdc/sid_rdc.f
-f rtl/rdc/sid_rdc_sva.f
dv/model/sid_res_model_pkg.sv
dv/bfm/sid_cover_resolver.sv
dv/unit/rdc/tb_rdc.sv
