rtl/sdm/sid_sdm_checker.sv
rtl/sdm/sid_sdm_bind.sv
