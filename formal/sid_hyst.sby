[tasks]
limits

[options]
mode prove
timeout 1500
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/common/sid_common.f -f rtl/hyst/sid_hyst.f sid_hyst_formal.sv --top sid_hyst_formal
prep -top sid_hyst_formal
memory_map
opt -fast

[files]
rtl rtl
formal/sid_hyst_formal.sv
