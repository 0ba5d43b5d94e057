rtl/sdm/sid_sdm_pkg.sv
rtl/sdm/sid_sdm_divider.sv
rtl/sdm/sid_sdm_frontend.sv
rtl/sdm/sid_sdm_cic.sv
rtl/sdm/sid_sdm_decimation.sv
rtl/sdm/sid_sdm_control.sv
rtl/sdm/sid_sdm_axis.sv
rtl/sdm/sid_sdm_bank.sv
