rtl/prot/sid_prot.sv
