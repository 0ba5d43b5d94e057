rtl/sched/sid_sched_checker.sv
rtl/sched/sid_sched_bind.sv
