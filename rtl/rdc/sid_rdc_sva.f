rtl/rdc/sid_rdc_checker.sv
rtl/rdc/sid_rdc_bind.sv
