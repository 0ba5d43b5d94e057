-f rtl/common/sid_common.f
rtl/rdc/sid_rdc_atan.sv
rtl/rdc/sid_rdc_cordic.sv
rtl/rdc/sid_rdc_mul.sv
dv/unit/rdc_arith/tb_rdc_arith.sv
