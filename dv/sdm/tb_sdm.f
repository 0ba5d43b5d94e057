-f rtl/common/sid_common.f
-f rtl/sdm/sid_sdm.f
-f rtl/sdm/sid_sdm_sva.f
+incdir+dv/sdm
dv/bfm/sid_sdm_mod_bfm.sv
dv/sdm/tb_sdm_model.sv
dv/sdm/tb_sdm_bank.sv
