[tasks]
service

[options]
mode prove
depth 6
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/common/sid_common.f rtl/rdc/sid_rdc_service.sv sid_rdc_formal.sv --top sid_rdc_formal
prep -top sid_rdc_formal
memory_map
opt -fast

[files]
rtl rtl
formal/sid_rdc_formal.sv
