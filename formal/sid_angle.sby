[tasks]
park

[options]
mode prove
depth 8
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/common/sid_common.f -f rtl/angle/sid_angle.f sid_angle_formal.sv --top sid_angle_formal
prep -top sid_angle_formal

[files]
rtl rtl
formal/sid_angle_formal.sv
