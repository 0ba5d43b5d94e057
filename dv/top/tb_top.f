--timescale 1ns/1ps
+incdir+dv/top
-f rtl/sid_foc.f
-f rtl/sid_foc_sva.f
dv/bfm/sid_apb_master.sv
dv/bfm/sid_apb_checker.sv
dv/bfm/sid_enc_model.sv
dv/bfm/sid_gate_driver_model.sv
dv/bfm/sid_plant.sv
dv/bfm/sid_sdm_mod_bfm.sv
dv/bfm/sid_resolver_model.sv
dv/bfm/sid_loop_monitor.sv
dv/bfm/sid_cover_control.sv
dv/bfm/sid_cover_system.sv
dv/bfm/sid_cover_resolver.sv
dv/bfm/sid_cover_sensorless.sv
dv/model/sid_ref_pkg.sv
dv/model/sid_record_board_pkg.sv
dv/model/sid_obs_ref_pkg.sv
dv/model/sid_sl_model_pkg.sv
dv/top/tb_top.sv
