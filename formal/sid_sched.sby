[tasks]
safety
progress
pick

[options]
safety: mode prove
safety: depth 12
progress: mode prove
progress: depth 6
pick: mode prove
pick: depth 12
timeout 4800

[engines]
smtbmc bitwuzla

[script]
safety: read_slang -f rtl/common/sid_common.f -f rtl/sched/sid_sched.f sid_sched_formal.sv --top sid_sched_formal
pick: read_slang -D FORMAL_PICK -f rtl/common/sid_common.f -f rtl/sched/sid_sched.f sid_sched_formal.sv --top sid_sched_formal
progress: read_slang -D FORMAL_PROGRESS -f rtl/common/sid_common.f -f rtl/sched/sid_sched.f sid_sched_formal.sv --top sid_sched_formal
prep -top sid_sched_formal
memory_map
opt -fast

[files]
rtl rtl
formal/sid_sched_formal.sv
