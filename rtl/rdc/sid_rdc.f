rtl/rdc/sid_rdc_sine.sv
rtl/rdc/sid_rdc_exc.sv
rtl/rdc/sid_rdc_atan.sv
rtl/rdc/sid_rdc_cordic.sv
rtl/rdc/sid_rdc_mul.sv
rtl/rdc/sid_rdc_engine.sv
rtl/rdc/sid_rdc_service.sv
rtl/rdc/sid_rdc_slot.sv
rtl/rdc/sid_rdc.sv
