-f rtl/common/sid_common.f
rtl/rdc/sid_rdc_sine.sv
rtl/rdc/sid_rdc_exc.sv
dv/unit/rdc_exc/tb_rdc_exc.sv
