[tasks]
queue

[options]
mode prove
depth 32
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/common/sid_common.f -f rtl/angle/sid_angle.f sid_cordic_formal.sv --top sid_cordic_formal
prep -top sid_cordic_formal
memory_map
opt -fast

[files]
rtl rtl
formal/sid_cordic_formal.sv
