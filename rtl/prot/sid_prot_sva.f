rtl/prot/sid_prot_checker.sv
rtl/prot/sid_prot_bind.sv
