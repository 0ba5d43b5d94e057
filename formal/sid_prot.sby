[tasks]
gates

[options]
mode prove
timeout 1500
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/common/sid_common.f -f rtl/prot/sid_prot.f sid_prot_formal.sv --top sid_prot_formal
prep -top sid_prot_formal
memory_map
opt -fast

[files]
rtl rtl
formal/sid_prot_formal.sv
