-f rtl/common/sid_common.f
-f rtl/prot/sid_prot.f
-f rtl/prot/sid_prot_sva.f
dv/unit/prot/tb_prot.sv
