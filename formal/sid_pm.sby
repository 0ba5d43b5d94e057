[tasks]
enables

[options]
mode prove
timeout 1500
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -f rtl/common/sid_common.f -f rtl/pm/sid_pm.f sid_pm_formal.sv --top sid_pm_formal
prep -top sid_pm_formal

[files]
rtl rtl
formal/sid_pm_formal.sv
