-f rtl/common/sid_common.f
dv/unit/host/tb_regs_header.sv
