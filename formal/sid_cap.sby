[tasks]
safety

[options]
mode prove
timeout 1500
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/common/sid_common.f -f rtl/cap/sid_cap.f sid_cap_formal.sv --top sid_cap_formal
prep -top sid_cap_formal
memory_map
opt -fast

[files]
rtl rtl
formal/sid_cap_formal.sv
