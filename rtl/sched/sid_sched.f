rtl/sched/sid_sched.sv
